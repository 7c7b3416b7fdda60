// Separable interpolation filter of alr_fme, one 8x8 block per cycle. The
// block's 15x15 reference samples are cut from sixteen area rows, two pairs
// of row groups held here, and go through the horizontal taps (fifteen rows
// of eight) and the vertical taps in two stages each. The pipeline has no stall, because the walker only issues
// blocks that the output can take.
`include "alr_assert.svh"

module alr_fme_filter
  import alr_pkg::*;
  import alr_fme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic     in_valid_i,
    input blk_tag_t in_tag_i,
    input logic     pair_read_i,
    input logic     pair_shift_i,
    input pair_t    pair_i,

    // Block entering the last stage, for the source read
    output logic     next_valid_o,
    output blk_tag_t next_tag_o,

    output logic     out_valid_o,
    output blk_tag_t out_tag_o,
    output blk_pix_t out_o
);

  localparam int unsigned Depth = 6;
  localparam int unsigned PartW = 20;
  localparam int unsigned VertW = 26;

  // One digit's share of a product. A negative digit gives the ones'
  // complement here, and its one is added with the sum.
  function automatic logic [VertW-1:0] product(input tap_digit_t digit,
                                               input logic [VertW-1:0] value);
    return ({VertW{digit.plus_one}} & value) | ({VertW{digit.plus_two}} & (value << 1))
        | ({VertW{digit.minus_one}} & ~value) | ({VertW{digit.minus_two}} & ~(value << 1));
  endfunction

  logic [Depth-1:0] valid_q;
  blk_tag_t [Depth-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Depth-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q <= {tag_q[Depth-2:0], in_tag_i};
  end

  // Pairs of area rows. The RAM's read data is only good in the cycle after
  // the read, so the newer pair is taken from the RAM in that cycle and from
  // its register after it.
  pair_t older_q;
  pair_t newer_q;
  pair_t newer;
  logic  fresh_q;

  assign newer = fresh_q ? pair_i : newer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= pair_read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fresh_q) begin
      newer_q <= pair_i;
    end
    if (pair_shift_i) begin
      older_q <= newer;
    end
  end

  // Stage 1: the block's reference samples
  logic [SelSize-1:0][SelSize-1:0][PixW-1:0] sel_q;
  tap_codes_t hori_code_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      hori_code_q <= tap_codes(tag_q[0].chroma, tag_q[0].frac.fx);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      logic [WindowRows-1:0][SegW-1:0][PixW-1:0] window;
      int row_base;
      int col_base;
      window   = {newer, older_q};
      row_base = int'(tag_q[0].frac.oy);
      col_base = 8 * int'(tag_q[0].bx[0]) + int'(tag_q[0].frac.ox);
      // Samples past the area are zero. They meet only zero taps or outputs
      // outside the block, and the rows past the last group were never written.
      for (int r = 0; r < int'(SelSize); r++) begin
        for (int c = 0; c < int'(SelSize); c++) begin
          if (6'({tag_q[0].by, 3'b000}) + 6'(row_base + r) < tag_q[0].area_h
              && 6'({tag_q[0].bx, 3'b000}) + 6'(col_base - 8 * int'(tag_q[0].bx[0]) + c)
              < tag_q[0].area_w) begin
            sel_q[r][c] <= window[r+row_base][c+col_base];
          end else begin
            sel_q[r][c] <= '0;
          end
        end
      end
    end
  end

  // Stage 2: horizontal taps in two halves
  logic signed [SelSize-1:0][BlkSize-1:0][1:0][PartW-1:0] hpart_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      for (int r = 0; r < int'(SelSize); r++) begin
        for (int c = 0; c < int'(BlkSize); c++) begin
          for (int half = 0; half < 2; half++) begin
            logic signed [PartW-1:0] sum;
            sum = '0;
            for (int t = 4 * half; t < 4 * half + 4; t++) begin
              for (int d = 0; d < int'(TapDigits); d++) begin
                tap_digit_t digit;
                digit = hori_code_q[t][d];
                sum = sum + (PartW'(product(digit, VertW'(sel_q[r][c+t]))) << (2 * d)) +
                    (PartW'(digit.minus_one || digit.minus_two) << (2 * d));
              end
            end
            hpart_q[r][c][half] <= sum;
          end
        end
      end
    end
  end

  // Stage 3: intermediate values, shifted by bit depth minus 8
  logic signed [SelSize-1:0][BlkSize-1:0][HoriW-1:0] hori_q;
  tap_codes_t vert_code_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      vert_code_q <= tap_codes(tag_q[2].chroma, tag_q[2].frac.fy);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      for (int r = 0; r < int'(SelSize); r++) begin
        for (int c = 0; c < int'(BlkSize); c++) begin
          logic signed [PartW-1:0] sum;
          sum = $signed(hpart_q[r][c][0]) + $signed(hpart_q[r][c][1]);
          hori_q[r][c] <= HoriW'(sum >>> (tag_q[2].bit_depth - 4'd8));
        end
      end
    end
  end

  // Stage 4: vertical taps in two halves
  logic signed [BlkSize-1:0][BlkSize-1:0][1:0][VertW-1:0] vpart_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      for (int r = 0; r < int'(BlkSize); r++) begin
        for (int c = 0; c < int'(BlkSize); c++) begin
          for (int half = 0; half < 2; half++) begin
            logic signed [VertW-1:0] sum;
            sum = '0;
            for (int t = 4 * half; t < 4 * half + 4; t++) begin
              for (int d = 0; d < int'(TapDigits); d++) begin
                tap_digit_t digit;
                digit = vert_code_q[t][d];
                sum = sum + (product(digit, VertW'($signed(hori_q[r+t][c]))) << (2 * d)) +
                    (VertW'(digit.minus_one || digit.minus_two) << (2 * d));
              end
            end
            vpart_q[r][c][half] <= sum;
          end
        end
      end
    end
  end

  // Stage 5: 14-bit prediction, rounded to the sample depth and clipped
  blk_pix_t pix_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      logic [3:0] shift;
      logic signed [VertW-1:0] max_value;
      shift = 4'd14 - tag_q[4].bit_depth;
      max_value = (VertW'(1) <<< tag_q[4].bit_depth) - 1;
      for (int r = 0; r < int'(BlkSize); r++) begin
        for (int c = 0; c < int'(BlkSize); c++) begin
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

  assign next_valid_o = valid_q[Depth-2];
  assign next_tag_o = tag_q[Depth-2];
  assign out_valid_o = valid_q[Depth-1];
  assign out_tag_o = tag_q[Depth-1];
  assign out_o = pix_q;

  `ALR_ASSERT_KNOWN(filter_valid_known, in_valid_i)
  `ALR_ASSERT_KNOWN(filter_shift_known, pair_shift_i)

endmodule
