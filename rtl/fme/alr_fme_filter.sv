// Separable interpolation filter of alr_fme. Each ring B segment is filtered
// horizontally into four rows of sixteen intermediate values, which are kept
// per strip for the next two segments, so that every segment after the first
// two (one for chroma) completes four output rows of the vertical filter.
// The whole pipeline stalls as one when its output is not taken.
`include "alr_assert.svh"

module alr_fme_filter
  import alr_pkg::*;
  import alr_fme_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clear_i,
    input  logic       in_valid_i,
    output logic       in_ready_o,
    input  ringb_seg_t in_i,
    input  seg_tag_t   in_tag_i,
    output logic       out_valid_o,
    input  logic       out_ready_i,
    output logic       out_rows_o,
    output group_pix_t out_o,
    output seg_tag_t   out_tag_o
);

  localparam int unsigned Depth = 4;
  localparam int unsigned PartW = 20;
  localparam int unsigned VertW = 26;

  logic en;
  logic [Depth-1:0] valid_q;
  seg_tag_t [Depth-1:0] tag_q;

  assign en = !valid_q[Depth-1] || out_ready_i;
  assign in_ready_o = en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else if (en) begin
      valid_q <= {valid_q[Depth-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      tag_q <= {tag_q[Depth-2:0], in_tag_i};
    end
  end

  // Stage 1: horizontal taps in two halves
  logic signed [GroupRows-1:0][StripW-1:0][1:0][PartW-1:0] hpart_q;

  always_ff @(posedge clk_i) begin
    if (en && in_valid_i) begin
      for (int r = 0; r < int'(GroupRows); r++) begin
        for (int c = 0; c < int'(StripW); c++) begin
          for (int half = 0; half < 2; half++) begin
            logic signed [PartW-1:0] sum;
            sum = '0;
            for (int t = 4 * half; t < 4 * half + 4; t++) begin
              sum = sum + PartW'(tap(in_tag_i.chroma, in_tag_i.frac_x, t)) *
                  PartW'($signed({1'b0, in_i[r][c+t]}));
            end
            hpart_q[r][c][half] <= sum;
          end
        end
      end
    end
  end

  // Stage 2: intermediate values, shifted by bit depth minus 8
  group_hori_t hori_q;

  always_ff @(posedge clk_i) begin
    if (en && valid_q[0]) begin
      for (int r = 0; r < int'(GroupRows); r++) begin
        for (int c = 0; c < int'(StripW); c++) begin
          logic signed [PartW-1:0] sum;
          sum = $signed(hpart_q[r][c][0]) + $signed(hpart_q[r][c][1]);
          hori_q[r][c] <= HoriW'(sum >>> (tag_q[0].bit_depth - 4'd8));
        end
      end
    end
  end

  // Rows of the two previous segments of each strip
  group_hori_t [1:0][1:0] history_q;
  logic hori_move;

  assign hori_move = en && valid_q[1] && (tag_q[1].kind != KindNull);

  always_ff @(posedge clk_i) begin
    if (hori_move) begin
      history_q[tag_q[1].strip] <= {hori_q, history_q[tag_q[1].strip][1]};
    end
  end

  // Stage 3: vertical taps in two halves
  logic signed [GroupRows-1:0][StripW-1:0][1:0][VertW-1:0] vpart_q;

  always_ff @(posedge clk_i) begin
    if (en && valid_q[1]) begin
      logic signed [11:0][StripW-1:0][HoriW-1:0] column;
      column = {hori_q, history_q[tag_q[1].strip][1], history_q[tag_q[1].strip][0]};
      for (int r = 0; r < int'(GroupRows); r++) begin
        for (int c = 0; c < int'(StripW); c++) begin
          for (int half = 0; half < 2; half++) begin
            logic signed [VertW-1:0] sum;
            sum = '0;
            for (int t = 4 * half; t < 4 * half + 4; t++) begin
              int row;
              // Chroma rows past the newest segment meet zero taps
              row = (tag_q[1].lag_two ? 0 : 4) + r + t;
              row = (row > 11) ? 11 : row;
              sum = sum + VertW'(tap(tag_q[1].chroma, tag_q[1].frac_y, t)) *
                  VertW'($signed(column[row][c]));
            end
            vpart_q[r][c][half] <= sum;
          end
        end
      end
    end
  end

  // Stage 4: 14-bit prediction, rounded to the sample depth and clipped
  group_pix_t pix_q;

  always_ff @(posedge clk_i) begin
    if (en && valid_q[2]) begin
      logic [3:0] shift;
      logic signed [VertW-1:0] max_value;
      shift = 4'd14 - tag_q[2].bit_depth;
      max_value = (VertW'(1) <<< tag_q[2].bit_depth) - 1;
      for (int r = 0; r < int'(GroupRows); r++) begin
        for (int c = 0; c < int'(StripW); c++) begin
          logic signed [VertW-1:0] value;
          value = ($signed(vpart_q[r][c][0]) + $signed(vpart_q[r][c][1])) >>> 6;
          value = (value + (VertW'(1) <<< (shift - 4'd1))) >>> shift;
          if (value < 0) begin
            pix_q[r][c] <= '0;
          end else if (value > max_value) begin
            pix_q[r][c] <= PixW'(max_value);
          end else begin
            pix_q[r][c] <= PixW'(value);
          end
        end
      end
    end
  end

  assign out_valid_o = valid_q[Depth-1];
  assign out_tag_o = tag_q[Depth-1];
  assign out_o = pix_q;
  assign out_rows_o = (tag_q[Depth-1].kind != KindNull)
      && (tag_q[Depth-1].group >= (tag_q[Depth-1].lag_two ? 4'd2 : 4'd1));

  `ALR_ASSERT_KNOWN(filter_valid_known, in_valid_i)

endmodule
