// CU syntax records and CTU records of the three syntax banks
`include "alr_assert.svh"

module alr_md_syn
  import alr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic     [1:0] wr_bank_i,
    input logic           wr_i,
    input logic     [3:0] wr_idx_i,
    input cu_syn_t        wr_cu_i,
    input logic           ctu_wr_i,
    input ctu_syn_t       ctu_i,

    input  logic                    rd_valid_i,
    input  logic     [         1:0] rd_bank_i,
    input  logic     [         3:0] rd_idx_i,
    output cu_syn_t                 rd_cu_o,
    output ctu_syn_t [SynBanks-1:0] ctu_o
);

  cu_syn_t [SynBanks-1:0] ram_rdata;
  logic [1:0] rd_bank_q;

  // The address is one bit wider than the depth needs, because the range
  // assertion of alr_ram_sp wraps for a power-of-two depth
  for (genvar b = 0; b < SynBanks; b++) begin : g_bank
    logic writing;
    assign writing = wr_i && (wr_bank_i == 2'(b));

    alr_ram_sp #(
        .Width($bits(cu_syn_t)),
        .Depth(MaxCusPerCtu),
        .AddrW(5)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (writing || (rd_valid_i && rd_bank_i == 2'(b))),
        .we_i   (writing),
        .addr_i ({1'b0, writing ? wr_idx_i : rd_idx_i}),
        .wdata_i(wr_cu_i),
        .rdata_o(ram_rdata[b])
    );

    `ALR_ASSERT(syn_no_port_clash, !(writing && rd_valid_i && rd_bank_i == 2'(b)))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= '0;
      ctu_o <= '0;
    end else if (clear_i) begin
      ctu_o <= '0;
    end else begin
      if (rd_valid_i) begin
        rd_bank_q <= rd_bank_i;
      end
      for (int b = 0; b < SynBanks; b++) begin
        if (ctu_wr_i && wr_bank_i == 2'(b)) begin
          ctu_o[b] <= ctu_i;
        end
      end
    end
  end

  always_comb begin
    unique case (rd_bank_q)
      2'd0: rd_cu_o = ram_rdata[0];
      2'd1: rd_cu_o = ram_rdata[1];
      default: rd_cu_o = ram_rdata[2];
    endcase
  end

  `ALR_ASSERT(syn_rd_bank_range, rd_valid_i |-> rd_bank_i < 2'(SynBanks))

endmodule
