// Luma edge filter for one segment of four lines across an 8x8 grid edge. It
// takes p3..q3 of every line with bS and the QpY of both sides, derives beta
// and tC, makes the strong, weak or no-filter decision from lines 0 and 3, and
// returns the filtered samples six cycles later. Segments are independent, so
// one can enter every cycle.
`include "alr_assert.svh"

module alr_lf_luma
  import alr_pkg::*;
  import alr_lf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic ten_bit_i,

    input logic            in_valid_i,
    input edge_op_t        in_op_i,
    input luma_blk_t       in_blk_i,
    input logic      [1:0] in_bs_i,
    input qp_t             in_qp_p_i,
    input qp_t             in_qp_q_i,

    output logic      out_valid_o,
    output edge_op_t  out_op_o,
    output luma_blk_t out_blk_o
);

  localparam int unsigned Stages = 6;

  typedef logic signed [13:0] wide_t;

  function automatic wide_t s(input pix_t value);
    return wide_t'({4'd0, value});
  endfunction

  function automatic wide_t abs_w(input wide_t value);
    return (value < 0) ? -value : value;
  endfunction

  // Valid and tag pipeline
  logic     [Stages-1:0] valid_q;
  edge_op_t [Stages-1:0] op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    op_q <= {op_q[Stages-2:0], in_op_i};
  end

  // Stage 0: operands
  luma_blk_t       blk0_q;
  logic      [1:0] bs0_q;
  qp_t             qp_p0_q;
  qp_t             qp_q0_q;

  always_ff @(posedge clk_i) begin
    blk0_q  <= in_blk_i;
    bs0_q   <= in_bs_i;
    qp_p0_q <= in_qp_p_i;
    qp_q0_q <= in_qp_q_i;
  end

  // Stage 1: thresholds and second differences
  logic signed [8:0] qp_avg;
  logic        [5:0] q_beta;
  logic        [5:0] q_tc;
  logic        [8:0] beta;
  logic        [6:0] tc;

  assign qp_avg = (9'(qp_p0_q) + 9'(qp_q0_q) + 9'sd1) >>> 1;
  assign q_beta = clip_q(qp_avg, 6'd51);
  assign q_tc = clip_q(qp_avg + ((bs0_q == 2'd2) ? 9'sd2 : 9'sd0), 6'd53);
  assign beta = ten_bit_i ? {beta_prime(q_beta), 2'b00} : 9'(beta_prime(q_beta));
  assign tc = ten_bit_i ? {tc_prime(q_tc), 2'b00} : 7'(tc_prime(q_tc));

  luma_blk_t       blk1_q;
  logic            on1_q;
  logic      [8:0] beta1_q;
  logic      [6:0] tc1_q;
  wide_t           dp1_q   [2];
  wide_t           dq1_q   [2];
  wide_t           side1_q [2];
  wide_t           step1_q [2];

  always_ff @(posedge clk_i) begin
    blk1_q  <= blk0_q;
    on1_q   <= (bs0_q != 2'd0);
    beta1_q <= beta;
    tc1_q   <= tc;
    for (int i = 0; i < 2; i++) begin
      int line;
      line = (i == 0) ? 0 : 3;
      dp1_q[i] <= abs_w(s(blk0_q[line][1]) - (s(blk0_q[line][2]) <<< 1) + s(blk0_q[line][3]));
      dq1_q[i] <= abs_w(s(blk0_q[line][6]) - (s(blk0_q[line][5]) <<< 1) + s(blk0_q[line][4]));
      side1_q[i] <= abs_w(
          s(blk0_q[line][0]) - s(blk0_q[line][3])
      ) + abs_w(
          s(blk0_q[line][4]) - s(blk0_q[line][7])
      );
      step1_q[i] <= abs_w(s(blk0_q[line][3]) - s(blk0_q[line][4]));
    end
  end

  // Stage 2: decisions, raw weak delta and strong values
  wide_t dpq[2];
  wide_t d_sum;
  wide_t beta_w;
  wide_t tc_w;
  logic strong_line[2];
  logic filter_on;

  always_comb begin
    beta_w = wide_t'({5'd0, beta1_q});
    tc_w   = wide_t'({7'd0, tc1_q});
    for (int i = 0; i < 2; i++) begin
      dpq[i] = dp1_q[i] + dq1_q[i];
      strong_line[i] = ((dpq[i] <<< 1) < (beta_w >>> 2)) && (side1_q[i] < (beta_w >>> 3)) &&
                       (step1_q[i] < (((tc_w <<< 2) + tc_w + 14'sd1) >>> 1));
    end
    d_sum = dpq[0] + dpq[1];
    filter_on = on1_q && (d_sum < beta_w);
  end

  luma_blk_t       blk2_q;
  logic      [1:0] mode2_q;
  logic            dep2_q;
  logic            deq2_q;
  logic      [6:0] tc2_q;
  wide_t           tc10_2_q;
  wide_t           delta2_q [4];
  wide_t           half_p2_q[4];
  wide_t           half_q2_q[4];
  wide_t           strong2_q[4] [6];

  always_ff @(posedge clk_i) begin
    blk2_q <= blk1_q;
    mode2_q <= !filter_on ? 2'd0 : (strong_line[0] && strong_line[1]) ? 2'd2 : 2'd1;
    dep2_q <= (dp1_q[0] + dp1_q[1]) < ((beta_w + (beta_w >>> 1)) >>> 3);
    deq2_q <= (dq1_q[0] + dq1_q[1]) < ((beta_w + (beta_w >>> 1)) >>> 3);
    tc2_q <= tc1_q;
    tc10_2_q <= (tc_w <<< 3) + (tc_w <<< 1);
    for (int l = 0; l < 4; l++) begin
      wide_t p3;
      wide_t p2;
      wide_t p1;
      wide_t p0;
      wide_t q0;
      wide_t q1;
      wide_t q2;
      wide_t q3;
      p3 = s(blk1_q[l][0]);
      p2 = s(blk1_q[l][1]);
      p1 = s(blk1_q[l][2]);
      p0 = s(blk1_q[l][3]);
      q0 = s(blk1_q[l][4]);
      q1 = s(blk1_q[l][5]);
      q2 = s(blk1_q[l][6]);
      q3 = s(blk1_q[l][7]);
      delta2_q[l] <= (((q0 - p0) <<< 3) + (q0 - p0) - (((q1 - p1) <<< 1) + (q1 - p1)) + 14'sd8) >>> 4;
      half_p2_q[l] <= ((p2 + p0 + 14'sd1) >>> 1) - p1;
      half_q2_q[l] <= ((q2 + q0 + 14'sd1) >>> 1) - q1;
      strong2_q[l][0] <= (p3 + p3 + p2 + p2 + p2 + p1 + p0 + q0 + 14'sd4) >>> 3;
      strong2_q[l][1] <= (p2 + p1 + p0 + q0 + 14'sd2) >>> 2;
      strong2_q[l][2] <= (p2 + (p1 <<< 1) + (p0 <<< 1) + (q0 <<< 1) + q1 + 14'sd4) >>> 3;
      strong2_q[l][3] <= (p1 + (p0 <<< 1) + (q0 <<< 1) + (q1 <<< 1) + q2 + 14'sd4) >>> 3;
      strong2_q[l][4] <= (p0 + q0 + q1 + q2 + 14'sd2) >>> 2;
      strong2_q[l][5] <= (p0 + q0 + q1 + q2 + q2 + q2 + q3 + q3 + 14'sd4) >>> 3;
    end
  end

  // Stage 3: clip the weak delta and the strong values
  wide_t tc2_w;

  assign tc2_w = wide_t'({7'd0, tc2_q});

  luma_blk_t       blk3_q;
  logic      [1:0] mode3_q;
  logic            dep3_q;
  logic            deq3_q;
  logic      [6:0] tc3_q;
  logic            weak3_q  [4];
  wide_t           delta3_q [4];
  wide_t           half_p3_q[4];
  wide_t           half_q3_q[4];
  pix_t            strong3_q[4] [6];

  always_ff @(posedge clk_i) begin
    blk3_q  <= blk2_q;
    mode3_q <= mode2_q;
    dep3_q  <= dep2_q;
    deq3_q  <= deq2_q;
    tc3_q   <= tc2_q;
    for (int l = 0; l < 4; l++) begin
      weak3_q[l]   <= abs_w(delta2_q[l]) < tc10_2_q;
      delta3_q[l]  <= clip3(-tc2_w, tc2_w, delta2_q[l]);
      half_p3_q[l] <= half_p2_q[l];
      half_q3_q[l] <= half_q2_q[l];
      for (int k = 0; k < 6; k++) begin
        wide_t orig;
        orig = s(blk2_q[l][k+1]);
        strong3_q[l][k] <= pix_t'(clip3(
            orig - (tc2_w <<< 1), orig + (tc2_w <<< 1), strong2_q[l][k]
        ));
      end
    end
  end

  // Stage 4: weak p0, q0 and the second-sample deltas
  wide_t tc_half;

  assign tc_half = wide_t'({7'd0, tc3_q}) >>> 1;

  luma_blk_t       blk4_q;
  logic      [1:0] mode4_q;
  logic            dep4_q;
  logic            deq4_q;
  logic            weak4_q  [4];
  pix_t            p0w4_q   [4];
  pix_t            q0w4_q   [4];
  wide_t           dp4_q    [4];
  wide_t           dq4_q    [4];
  pix_t            strong4_q[4] [6];

  always_ff @(posedge clk_i) begin
    blk4_q <= blk3_q;
    mode4_q <= mode3_q;
    dep4_q <= dep3_q;
    deq4_q <= deq3_q;
    strong4_q <= strong3_q;
    for (int l = 0; l < 4; l++) begin
      weak4_q[l] <= weak3_q[l];
      p0w4_q[l]  <= clip_pix(s(blk3_q[l][3]) + delta3_q[l], ten_bit_i);
      q0w4_q[l]  <= clip_pix(s(blk3_q[l][4]) - delta3_q[l], ten_bit_i);
      dp4_q[l]   <= clip3(-tc_half, tc_half, (half_p3_q[l] + delta3_q[l]) >>> 1);
      dq4_q[l]   <= clip3(-tc_half, tc_half, (half_q3_q[l] - delta3_q[l]) >>> 1);
    end
  end

  // Stage 5: select per line
  luma_blk_t blk5_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < 4; l++) begin
      blk5_q[l] <= blk4_q[l];
      if (mode4_q == 2'd2) begin
        for (int k = 0; k < 6; k++) begin
          blk5_q[l][k+1] <= strong4_q[l][k];
        end
      end else if (mode4_q == 2'd1 && weak4_q[l]) begin
        blk5_q[l][3] <= p0w4_q[l];
        blk5_q[l][4] <= q0w4_q[l];
        if (dep4_q) begin
          blk5_q[l][2] <= clip_pix(s(blk4_q[l][2]) + dp4_q[l], ten_bit_i);
        end
        if (deq4_q) begin
          blk5_q[l][5] <= clip_pix(s(blk4_q[l][5]) + dq4_q[l], ten_bit_i);
        end
      end
    end
  end

  assign out_valid_o = valid_q[Stages-1];
  assign out_op_o = op_q[Stages-1];
  assign out_blk_o = blk5_q;

  `ALR_ASSERT(luma_bs_range, in_valid_i |-> in_bs_i != 2'd3)
  `ALR_ASSERT_KNOWN(luma_valid_known, out_valid_o)
  `ALR_COVER(luma_strong, valid_q[2] && mode2_q == 2'd2)
  `ALR_COVER(luma_weak_both, valid_q[2] && mode2_q == 2'd1 && dep2_q && deq2_q)

endmodule
