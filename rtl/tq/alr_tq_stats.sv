// Block statistics of the forward path. Each level is scaled back as the
// decoder would, its error against the coefficient is squared and summed,
// and the sums of a block are turned into one tq_stat_t after its last beat.
// The pipeline never stalls: it sees each level beat once, when it leaves
// the quantizer.
`include "alr_assert.svh"

module alr_tq_stats
  import alr_pkg::*;
  import alr_tq_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      clear_i,
    input  logic      in_valid_i,
    input  lane_vec_t level_i,
    input  lane_vec_t coef_i,
    input  tq_meta_t  meta_i,
    output logic      stat_valid_o,
    output tq_stat_t  stat_o
);

  localparam int unsigned Depth = 6;
  localparam int unsigned ErrW = CoefW + 1;
  localparam int unsigned SquareW = 2 * CoefW;
  localparam int unsigned QuadW = SquareW + 2;
  localparam int unsigned HalfW = SquareW + 4;
  localparam int unsigned AccW = DistW + 2;

  logic [Depth-1:0] valid_q;
  tq_meta_t [Depth-1:0] meta_q;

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
    meta_q <= {meta_q[Depth-2:0], meta_i};
  end

  // Stage 1: scale the levels back, count them
  logic signed [Lanes-1:0][39:0] scaled_q;
  lane_vec_t coef1_q;
  logic [5:0] nz_q;
  logic [AbsSumW-1:0] abs_q;
  logic any_big_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      logic signed [39:0] scale;
      logic [5:0] nonzero;
      logic [AbsSumW-1:0] magnitude_sum;
      logic big;
      scale = 40'({level_scale(meta_i.qp_rem), 4'd0}) <<< meta_i.qp_per;
      nonzero = '0;
      magnitude_sum = '0;
      big = 1'b0;
      for (int l = 0; l < Lanes; l++) begin
        logic signed [CoefW:0] level;
        logic [CoefW-1:0] magnitude;
        level = (CoefW + 1)'($signed(level_i[l]));
        magnitude = CoefW'(level < 0 ? -level : level);
        scaled_q[l] <= 40'($signed(level_i[l])) * scale;
        nonzero = nonzero + 6'(magnitude != '0);
        magnitude_sum = magnitude_sum + AbsSumW'(magnitude);
        big = big || (magnitude > 16'd1);
      end
      coef1_q   <= coef_i;
      nz_q      <= nonzero;
      abs_q     <= magnitude_sum;
      any_big_q <= big;
    end
  end

  // Stage 2: round like the decoder and take the error
  logic signed [Lanes-1:0][ErrW-1:0] err_q;
  logic [5:0] nz2_q;
  logic [AbsSumW-1:0] abs2_q;
  logic any_big2_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      logic [3:0] shift;
      shift = 4'(meta_q[0].bit_depth) + 4'(meta_q[0].log2_size) - 4'd5;
      for (int l = 0; l < Lanes; l++) begin
        logic signed [39:0] rounded;
        logic signed [CoefW-1:0] dequant;
        rounded = ($signed(scaled_q[l]) + (40'sd1 <<< (shift - 1'b1))) >>> shift;
        dequant = clip16(48'(rounded));
        err_q[l] <= ErrW'($signed(coef1_q[l])) - ErrW'(dequant);
      end
      nz2_q      <= nz_q;
      abs2_q     <= abs_q;
      any_big2_q <= any_big_q;
    end
  end

  // Stage 3: squares
  logic [Lanes-1:0][SquareW-1:0] square_q;
  logic [5:0] nz3_q;
  logic [AbsSumW-1:0] abs3_q;
  logic any_big3_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      for (int l = 0; l < Lanes; l++) begin
        logic signed [ErrW-1:0] err;
        logic [CoefW:0] magnitude;
        err = err_q[l];
        magnitude = (CoefW + 1)'(err < 0 ? -err : err);
        square_q[l] <= SquareW'(magnitude) * SquareW'(magnitude);
      end
      nz3_q      <= nz2_q;
      abs3_q     <= abs2_q;
      any_big3_q <= any_big2_q;
    end
  end

  // Stage 4: sums of four squares
  logic [7:0][QuadW-1:0] quad_q;
  logic [5:0] nz4_q;
  logic [AbsSumW-1:0] abs4_q;
  logic any_big4_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      for (int q = 0; q < 8; q++) begin
        quad_q[q] <= QuadW'(square_q[4*q]) + QuadW'(square_q[4*q+1]) + QuadW'(square_q[4*q+2])
            + QuadW'(square_q[4*q+3]);
      end
      nz4_q      <= nz3_q;
      abs4_q     <= abs3_q;
      any_big4_q <= any_big3_q;
    end
  end

  // Stage 5: sums of sixteen squares
  logic [1:0][HalfW-1:0] half_q;
  logic [5:0] nz5_q;
  logic [AbsSumW-1:0] abs5_q;
  logic any_big5_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      for (int h = 0; h < 2; h++) begin
        half_q[h] <= HalfW'(quad_q[4*h]) + HalfW'(quad_q[4*h+1]) + HalfW'(quad_q[4*h+2])
            + HalfW'(quad_q[4*h+3]);
      end
      nz5_q      <= nz4_q;
      abs5_q     <= abs4_q;
      any_big5_q <= any_big4_q;
    end
  end

  // Stage 6: block accumulators
  logic [AccW-1:0] dist_acc_q;
  logic [NumNzW-1:0] nz_acc_q;
  logic [AbsSumW:0] abs_acc_q;
  logic any_big_acc_q;
  logic [AccW-1:0] dist_sum;
  logic [NumNzW-1:0] nz_sum;
  logic [AbsSumW:0] abs_sum;
  logic any_big_sum;

  always_comb begin
    dist_sum = dist_acc_q + AccW'(half_q[0]) + AccW'(half_q[1]);
    nz_sum   = nz_acc_q + NumNzW'(nz5_q);
    abs_sum  = abs_acc_q + (AbsSumW + 1)'(abs5_q);
    if (abs_sum[AbsSumW]) begin
      abs_sum = {1'b0, {AbsSumW{1'b1}}};
    end
    any_big_sum = any_big_acc_q || any_big5_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_acc_q    <= '0;
      nz_acc_q      <= '0;
      abs_acc_q     <= '0;
      any_big_acc_q <= 1'b0;
    end else if (clear_i || (valid_q[4] && meta_q[4].last)) begin
      dist_acc_q    <= '0;
      nz_acc_q      <= '0;
      abs_acc_q     <= '0;
      any_big_acc_q <= 1'b0;
    end else if (valid_q[4]) begin
      dist_acc_q    <= dist_sum;
      nz_acc_q      <= nz_sum;
      abs_acc_q     <= abs_sum;
      any_big_acc_q <= any_big_sum;
    end
  end

  // Result of the block
  always_ff @(posedge clk_i) begin
    if (valid_q[4] && meta_q[4].last) begin
      logic [5:0] gain;
      logic [AccW-1:0] scaled;
      gain   = 6'd2 * (6'd15 - 6'(meta_q[4].bit_depth) - 6'(meta_q[4].log2_size));
      scaled = dist_sum >> gain;
      stat_o.distortion <= (scaled > AccW'({DistW{1'b1}})) ? {DistW{1'b1}} : scaled[DistW-1:0];
      stat_o.num_nz     <= nz_sum;
      stat_o.cbf        <= nz_sum != '0;
      stat_o.pzb        <= (nz_sum <= NumNzW'(2)) && !any_big_sum;
      stat_o.abs_sum    <= abs_sum[AbsSumW-1:0];
    end
  end

  assign stat_valid_o = valid_q[Depth-1] && meta_q[Depth-1].last;

  `ALR_ASSERT_KNOWN(stats_valid_known, in_valid_i)

endmodule
