// Two-dimensional 4x4 DCT or DST for the short path, forward or inverse.
// The whole block sits in one beat, so both passes work from registers and
// no transpose buffer is needed. Each pass takes one stage for the products
// and one for rounding and clipping.
`include "alr_assert.svh"

module alr_tq_tr4
  import alr_pkg::*;
  import alr_tq_pkg::*;
#(
    parameter bit Inverse = 1'b0
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      clear_i,
    input  logic      in_valid_i,
    input  lane_vec_t in_i,
    input  tq_meta_t  in_meta_i,
    output logic      out_valid_o,
    output lane_vec_t out_o,
    output tq_meta_t  out_meta_o
);

  localparam int unsigned SumW = 28;

  logic [3:0] valid_q;
  tq_meta_t [3:0] meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    meta_q <= {meta_q[2:0], in_meta_i};
  end

  function automatic logic signed [7:0] basis(input logic dst, input int k, input int n);
    return dst ? dst_coef(k, n) : dct_coef(4, k, n);
  endfunction

  // Sample (x, y) of the block sits in lane 4y + x. The first pass runs
  // along rows for the forward transform and along columns for the inverse.
  function automatic logic signed [SumW-1:0] pass_sum(input lane_vec_t data, input logic dst,
                                                      input bit first, input int x, input int y);
    logic signed [SumW-1:0] total;
    total = '0;
    for (int j = 0; j < 4; j++) begin
      logic signed [SumW-1:0] coef;
      logic signed [SumW-1:0] value;
      if (Inverse) begin
        coef  = SumW'(first ? basis(dst, j, y) : basis(dst, j, x));
        value = SumW'($signed(first ? data[4*j+x] : data[4*y+j]));
      end else begin
        coef  = SumW'(first ? basis(dst, x, j) : basis(dst, y, j));
        value = SumW'($signed(first ? data[4*y+j] : data[4*j+x]));
      end
      total = total + coef * value;
    end
    return total;
  endfunction

  function automatic logic [4:0] pass_shift(input logic [3:0] bit_depth, input bit first);
    if (Inverse) begin
      return first ? 5'd7 : 5'd20 - 5'(bit_depth);
    end
    return first ? 5'(bit_depth) - 5'd7 : 5'd8;
  endfunction

  function automatic logic signed [CoefW-1:0] round_clip(input logic signed [SumW-1:0] sum,
                                                         input logic [4:0] shift);
    logic signed [47:0] rounded;
    rounded = (48'(sum) + (48'sd1 <<< (shift - 1'b1))) >>> shift;
    return clip16(rounded);
  endfunction

  // First pass
  logic signed [15:0][SumW-1:0] first_q;
  lane_vec_t mid_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      for (int y = 0; y < 4; y++) begin
        for (int x = 0; x < 4; x++) begin
          first_q[4*y+x] <= pass_sum(in_i, in_meta_i.dst, 1'b1, x, y);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      mid_q <= '0;
      for (int i = 0; i < 16; i++) begin
        mid_q[i] <= round_clip(first_q[i], pass_shift(meta_q[0].bit_depth, 1'b1));
      end
    end
  end

  // Second pass
  logic signed [15:0][SumW-1:0] second_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      for (int y = 0; y < 4; y++) begin
        for (int x = 0; x < 4; x++) begin
          second_q[4*y+x] <= pass_sum(mid_q, meta_q[1].dst, 1'b0, x, y);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      out_o <= '0;
      for (int i = 0; i < 16; i++) begin
        out_o[i] <= round_clip(second_q[i], pass_shift(meta_q[2].bit_depth, 1'b0));
      end
    end
  end

  assign out_valid_o = valid_q[3];
  assign out_meta_o  = meta_q[3];

  `ALR_ASSERT_KNOWN(tr4_valid_known, in_valid_i)
  `ALR_ASSERT(tr4_size_legal, in_valid_i |-> in_meta_i.log2_size == 3'd2)

endmodule
