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

  localparam int unsigned SynAddrW = $clog2(SynBanks * MaxCusPerCtu);

  // The three banks share one register file, each bank a run of 16 words.
  // Apart, a bank is just under the wrapper's macro threshold.
  logic [SynAddrW-1:0] wr_addr;
  logic [SynAddrW-1:0] rd_addr;

  assign wr_addr = SynAddrW'(wr_bank_i) * SynAddrW'(MaxCusPerCtu) + SynAddrW'(wr_idx_i);
  assign rd_addr = SynAddrW'(rd_bank_i) * SynAddrW'(MaxCusPerCtu) + SynAddrW'(rd_idx_i);

  alr_ram_1r1w #(
      .Width($bits(cu_syn_t)),
      .Depth(SynBanks * MaxCusPerCtu)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_i),
      .waddr_i(wr_addr),
      .wdata_i(wr_cu_i),
      .re_i   (rd_valid_i),
      .raddr_i(rd_addr),
      .rdata_o(rd_cu_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctu_o <= '0;
    end else if (clear_i) begin
      ctu_o <= '0;
    end else begin
      for (int b = 0; b < SynBanks; b++) begin
        if (ctu_wr_i && wr_bank_i == 2'(b)) begin
          ctu_o[b] <= ctu_i;
        end
      end
    end
  end

  `ALR_ASSERT(syn_no_port_clash, !(wr_i && rd_valid_i && rd_bank_i == wr_bank_i))
  `ALR_ASSERT(syn_wr_bank_range, wr_i |-> wr_bank_i < 2'(SynBanks))
  `ALR_ASSERT(syn_rd_bank_range, rd_valid_i |-> rd_bank_i < 2'(SynBanks))

endmodule
