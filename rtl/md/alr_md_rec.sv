// Reconstruction banks for alr_lf, filled from the working store one row a
// cycle, together with the deblocking edge data. The top half of the CTU
// (luma rows 0 to 15 and chroma rows 0 to 7) can be copied as soon as the
// CUs of the bottom half start, and the rest goes at the end of the CTU.
`include "alr_assert.svh"

module alr_md_rec
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic copy_top_i,

    input  logic           copy_start_i,
    input  logic           copy_bank_i,
    output logic     [5:0] row_idx_o,
    input  pix_row_t       row_i,
    output logic           copy_busy_o,

    input  logic                     edge_wr_i,
    input  dbk_edge_t                edge_i,
    output dbk_edge_t [RecBanks-1:0] edge_o,

    input  logic     rd_valid_i,
    input  rec_rd_t  rd_i,
    output pix_row_t rd_data_o
);

  typedef enum logic [1:0] {
    CopyAll,
    CopyTop,
    CopyBottom
  } copy_part_e;

  logic             busy_q;
  logic             bank_q;
  logic       [5:0] count_q;
  logic             top_done_q;
  copy_part_e       part_q;
  logic       [5:0] row_q;

  // Row of the count in each part: luma rows first, then Cb, then Cr
  always_comb begin
    unique case (part_q)
      CopyTop:
      row_q = (count_q < 6'd16) ? count_q : (count_q < 6'd24) ? 6'd16 + count_q : 6'd24 + count_q;
      CopyBottom:
      row_q = (count_q < 6'd16) ? 6'd16 + count_q :
          (count_q < 6'd24) ? 6'd24 + count_q : 6'd32 + count_q;
      default: row_q = count_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      bank_q <= 1'b0;
      count_q <= '0;
      top_done_q <= 1'b0;
      part_q <= CopyAll;
    end else if (clear_i) begin
      busy_q <= 1'b0;
      bank_q <= 1'b0;
      count_q <= '0;
      top_done_q <= 1'b0;
      part_q <= CopyAll;
    end else if (copy_top_i && !top_done_q) begin
      busy_q <= 1'b1;
      bank_q <= copy_bank_i;
      count_q <= '0;
      top_done_q <= 1'b1;
      part_q <= CopyTop;
    end else if (copy_start_i) begin
      busy_q <= 1'b1;
      bank_q <= copy_bank_i;
      count_q <= '0;
      top_done_q <= 1'b0;
      part_q <= top_done_q ? CopyBottom : CopyAll;
    end else if (busy_q) begin
      count_q <= count_q + 6'd1;
      if (count_q == ((part_q == CopyAll) ? 6'(StoreRows - 1) : 6'(StoreRows / 2 - 1))) begin
        busy_q <= 1'b0;
      end
    end
  end


  assign row_idx_o   = row_q;
  assign copy_busy_o = busy_q;

  // Edge data of the bank being filled
  always_ff @(posedge clk_i) begin
    if (edge_wr_i) begin
      edge_o[bank_q] <= edge_i;
    end
  end

  // Row storage: luma rows 0..31, Cb 32..47, Cr 48..63
  logic [RecBanks-1:0][CtuSize*PixW-1:0] ram_rdata;
  logic [         5:0]                   rd_row;
  logic                                  rd_bank_q;
  logic                                  rd_chroma_q;

  assign rd_row = (rd_i.comp == CompY) ? {1'b0, rd_i.row} :
      (rd_i.comp == CompCb) ? {2'b10, rd_i.row[3:0]} : {2'b11, rd_i.row[3:0]};

  // The address is one bit wider than the depth needs, because the range
  // assertion of alr_ram_sp wraps for a power-of-two depth
  for (genvar b = 0; b < RecBanks; b++) begin : g_bank
    logic writing;
    assign writing = busy_q && (bank_q == 1'(b));

    alr_ram_sp #(
        .Width(CtuSize * PixW),
        .Depth(StoreRows),
        .AddrW(7)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (writing || (rd_valid_i && rd_i.bank == 1'(b))),
        .we_i   (writing),
        .addr_i ({1'b0, writing ? row_q : rd_row}),
        .wdata_i(row_i),
        .rdata_o(ram_rdata[b])
    );

    `ALR_ASSERT(rec_no_port_clash, !(writing && rd_valid_i && rd_i.bank == 1'(b)))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q   <= 1'b0;
      rd_chroma_q <= 1'b0;
    end else if (rd_valid_i) begin
      rd_bank_q   <= rd_i.bank;
      rd_chroma_q <= (rd_i.comp != CompY);
    end
  end

  // Chroma rows carry 16 samples; the upper half is returned as zero
  always_ff @(posedge clk_i) begin
    rd_data_o <= ram_rdata[rd_bank_q];
    if (rd_chroma_q) begin
      rd_data_o[CtuSize-1:16] <= '0;
    end
  end

  `ALR_ASSERT(rec_start_when_idle, (copy_start_i || (copy_top_i && !top_done_q)) |-> !busy_q)

endmodule
