// Luma activity of the S1 source CTU, per 8x8 block and as 16x16 and CTU means.
// Each luma row of the broadcast gives the horizontal differences inside every
// block and the vertical differences to the row above it in the same block,
// and four accumulators per block row collect them. The means follow three
// cycles after the last row has been accumulated.
`include "alr_assert.svh"

module alr_rc_activity
  import alr_pkg::*;
#(
    parameter int unsigned ActW = 15
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    clear_i,
    input  logic              [      3:0]           bit_depth_i,
    input  logic                                    src_valid_i,
    // Padding flags and the samples past the CTU width are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  alr_pkg::src_row_t                       src_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                    valid_o,
    output logic              [NumQg-1:0][ActW-1:0] mean8_o,
    output logic              [      3:0][ActW-1:0] mean16_o,
    output logic              [ ActW-1:0]           mean32_o
);

  localparam int unsigned BlockCols = CtuSize / 8;
  localparam int unsigned ColSumW = PixW + 4;
  localparam int unsigned AccW = ColSumW + 3;
  localparam int unsigned QuadW = ActW + 2;
  localparam int unsigned TotalW = ActW + 4;

  function automatic logic [PixW-1:0] abs_diff(input logic [PixW-1:0] a, input logic [PixW-1:0] b);
    return (a > b) ? a - b : b - a;
  endfunction

  // Differences of one row
  logic luma_row;
  assign luma_row = src_valid_i && (src_i.kind == SrcRowY);

  logic [CtuSize-1:0][PixW-1:0] above_q;
  logic [BlockCols-1:0][6:0][PixW-1:0] hdiff_q;
  logic [BlockCols-1:0][7:0][PixW-1:0] vdiff_q;
  logic diff_valid_q;
  logic diff_vert_q;
  logic [4:0] diff_row_q;

  always_ff @(posedge clk_i) begin
    if (luma_row) begin
      for (int bx = 0; bx < BlockCols; bx++) begin
        for (int i = 0; i < 7; i++) begin
          hdiff_q[bx][i] <= abs_diff(src_i.pix[8*bx+i+1], src_i.pix[8*bx+i]);
        end
        for (int i = 0; i < 8; i++) begin
          vdiff_q[bx][i] <= abs_diff(src_i.pix[8*bx+i], above_q[8*bx+i]);
        end
      end
      for (int x = 0; x < CtuSize; x++) begin
        above_q[x] <= src_i.pix[x];
      end
      diff_vert_q <= (src_i.row[2:0] != 3'd0);
      diff_row_q  <= src_i.row;
    end
  end

  // Block column sums
  logic [BlockCols-1:0][ColSumW-1:0] col_sum_q;
  logic sum_valid_q;
  logic [4:0] sum_row_q;

  always_ff @(posedge clk_i) begin
    if (diff_valid_q) begin
      for (int bx = 0; bx < BlockCols; bx++) begin
        logic [ColSumW-1:0] sum;
        sum = '0;
        for (int i = 0; i < 7; i++) begin
          sum = sum + ColSumW'(hdiff_q[bx][i]);
        end
        if (diff_vert_q) begin
          for (int i = 0; i < 8; i++) begin
            sum = sum + ColSumW'(vdiff_q[bx][i]);
          end
        end
        col_sum_q[bx] <= sum;
      end
      sum_row_q <= diff_row_q;
    end
  end

  // Block accumulators in z-order
  logic [NumQg-1:0][AccW-1:0] acc_q;
  logic acc_last_q;

  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      for (int bx = 0; bx < BlockCols; bx++) begin
        logic [3:0] block;
        block = {sum_row_q[4], 1'(bx >> 1), sum_row_q[3], 1'(bx)};
        acc_q[block] <= ((sum_row_q[2:0] == 3'd0) ? '0 : acc_q[block]) + AccW'(col_sum_q[bx]);
      end
    end
  end

  // Means: blocks, then 16x16, then the CTU
  logic mean8_valid_q;
  logic [NumQg-1:0][ActW-1:0] mean8_q;
  logic quad_valid_q;
  logic [3:0][QuadW-1:0] quad_q;
  logic total_valid_q;
  logic [TotalW-1:0] total_q;

  always_ff @(posedge clk_i) begin
    if (acc_last_q) begin
      for (int g = 0; g < NumQg; g++) begin
        mean8_q[g] <= ActW'((bit_depth_i == 4'd10) ? (acc_q[g] >> 2) : acc_q[g]);
      end
    end
    if (mean8_valid_q) begin
      for (int q = 0; q < 4; q++) begin
        quad_q[q] <= QuadW'(mean8_q[4*q]) + QuadW'(mean8_q[4*q+1]) +
                     QuadW'(mean8_q[4*q+2]) + QuadW'(mean8_q[4*q+3]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (quad_valid_q) begin
      total_q <= TotalW'(quad_q[0]) + TotalW'(quad_q[1]) + TotalW'(quad_q[2]) + TotalW'(quad_q[3]);
    end
  end

  // Valid chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_valid_q <= 1'b0;
      sum_valid_q <= 1'b0;
      acc_last_q <= 1'b0;
      mean8_valid_q <= 1'b0;
      quad_valid_q <= 1'b0;
      total_valid_q <= 1'b0;
    end else if (clear_i) begin
      diff_valid_q <= 1'b0;
      sum_valid_q <= 1'b0;
      acc_last_q <= 1'b0;
      mean8_valid_q <= 1'b0;
      quad_valid_q <= 1'b0;
      total_valid_q <= 1'b0;
    end else begin
      diff_valid_q <= luma_row;
      sum_valid_q <= diff_valid_q;
      acc_last_q <= sum_valid_q && (sum_row_q == 5'd31);
      mean8_valid_q <= acc_last_q;
      quad_valid_q <= mean8_valid_q;
      total_valid_q <= quad_valid_q;
    end
  end

  assign valid_o = total_valid_q;
  assign mean8_o = mean8_q;
  for (genvar q = 0; q < 4; q++) begin : g_mean16
    assign mean16_o[q] = ActW'(quad_q[q] >> 2);
  end
  assign mean32_o = ActW'(total_q >> 4);

  `ALR_ASSERT(act_depth_supported, luma_row |-> bit_depth_i inside {4'd8, 4'd10})
  `ALR_ASSERT(act_rows_in_order, luma_row && (src_i.row != 5'd0) |-> src_i.row == diff_row_q + 5'd1)
  `ALR_ASSERT_KNOWN(act_valid_known, valid_o)

endmodule
