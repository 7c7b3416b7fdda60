// Row-above line of the picture for S2: the bottom reconstructed line of each
// CTU (luma, Cb, Cr) and per 4 luma columns the motion, inter bit and luma cbf.
// A CTU reads its own entry and its above-right neighbour's when it starts and
// writes its own entry when it ends. The last column of the entry it reads is
// the next CTU's above-left corner, which this CTU is about to overwrite, so
// that column is kept in a corner register.
`include "alr_assert.svh"

module alr_md_line
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic                                         rd_start_i,
    input  logic       [CtuColW-1:0]                     ctu_x_i,
    input  logic                                         right_exists_i,
    output logic                                         rd_done_o,
    output logic       [       64:0][PixW-1:0]           above_y_o,
    output logic       [        1:0][    32:0][PixW-1:0] above_c_o,
    output line_info_t [        9:0]                     above_info_o,

    input logic                             wr_i,
    input pix_row_t                         bottom_y_i,
    input logic       [1:0][15:0][PixW-1:0] bottom_c_i,
    input line_info_t [7:0]                 bottom_info_i
);

  localparam int unsigned EntryW = 64 * PixW + 8 * $bits(line_info_t);

  typedef struct packed {
    line_info_t [7:0]           info;
    logic [1:0][15:0][PixW-1:0] chroma;
    pix_row_t                   luma;
  } entry_t;

  logic   [        1:0] phase_q;
  logic                 ram_en;
  logic                 ram_we;
  logic   [CtuColW-1:0] ram_addr;
  entry_t               ram_wdata;
  entry_t               ram_rdata;

  // Read own entry, then the above-right one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (clear_i) begin
      phase_q <= '0;
    end else if (rd_start_i) begin
      phase_q <= 2'd1;
    end else if (phase_q != '0) begin
      phase_q <= (phase_q == 2'd3) ? 2'd0 : phase_q + 2'd1;
    end
  end

  assign ram_en = wr_i || (phase_q == 2'd1) || ((phase_q == 2'd2) && right_exists_i);
  assign ram_we = wr_i;
  assign ram_addr = (phase_q == 2'd2) ? ctu_x_i + 1'b1 : ctu_x_i;
  assign ram_wdata = '{info: bottom_info_i, chroma: bottom_c_i, luma: bottom_y_i};
  assign rd_done_o = (phase_q == '0);

  alr_ram_sp #(
      .Width(EntryW),
      .Depth(MaxCtuCols)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Capture the two entries and roll the corner forward
  logic       [PixW-1:0]                     corner_y_q;
  logic       [     1:0][PixW-1:0]           corner_c_q;
  line_info_t                                corner_info_q;
  pix_row_t                                  own_y_q;
  logic       [     1:0][    15:0][PixW-1:0] own_c_q;
  line_info_t [     7:0]                     own_info_q;
  pix_row_t                                  right_y_q;
  logic       [     1:0][    15:0][PixW-1:0] right_c_q;
  line_info_t                                right_info_q;
  logic       [PixW-1:0]                     prev_corner_y_q;
  logic       [     1:0][PixW-1:0]           prev_corner_c_q;
  line_info_t                                prev_corner_info_q;

  always_ff @(posedge clk_i) begin
    if (rd_start_i) begin
      prev_corner_y_q <= corner_y_q;
      prev_corner_c_q <= corner_c_q;
      prev_corner_info_q <= corner_info_q;
    end
    if (phase_q == 2'd2) begin
      own_y_q <= ram_rdata.luma;
      own_c_q <= ram_rdata.chroma;
      own_info_q <= ram_rdata.info;
      corner_y_q <= ram_rdata.luma[CtuSize-1];
      corner_c_q[0] <= ram_rdata.chroma[0][15];
      corner_c_q[1] <= ram_rdata.chroma[1][15];
      corner_info_q <= ram_rdata.info[7];
    end
    if (phase_q == 2'd3) begin
      right_y_q <= right_exists_i ? ram_rdata.luma : '0;
      right_c_q <= right_exists_i ? ram_rdata.chroma : '0;
      right_info_q <= right_exists_i ? ram_rdata.info[0] : '0;
    end
  end

  assign above_y_o = {right_y_q, own_y_q, prev_corner_y_q};
  assign above_c_o[0] = {right_c_q[0], own_c_q[0], prev_corner_c_q[0]};
  assign above_c_o[1] = {right_c_q[1], own_c_q[1], prev_corner_c_q[1]};
  assign above_info_o = {right_info_q, own_info_q, prev_corner_info_q};

  `ALR_ASSERT(line_no_write_during_read, wr_i |-> phase_q == '0)

endmodule
