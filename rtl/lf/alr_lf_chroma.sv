// Chroma edge filter for two lines across an edge of the 8x8 chroma grid. It
// modifies p0 and q0 of each line when bS is 2, with tC from the QpC table,
// and returns the samples three cycles later. One segment can enter every
// cycle.
`include "alr_assert.svh"

module alr_lf_chroma
  import alr_pkg::*;
  import alr_lf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic ten_bit_i,

    input logic              in_valid_i,
    input edge_op_t          in_op_i,
    input chroma_blk_t       in_blk_i,
    input logic        [1:0] in_bs_i,
    input qp_t               in_qp_p_i,
    input qp_t               in_qp_q_i,

    output logic        out_valid_o,
    output edge_op_t    out_op_o,
    output chroma_blk_t out_blk_o
);

  localparam int unsigned Stages = 4;

  typedef logic signed [13:0] wide_t;

  function automatic wide_t s(input pix_t value);
    return wide_t'({4'd0, value});
  endfunction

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
  chroma_blk_t blk0_q;
  logic        on0_q;
  qp_t         qp_p0_q;
  qp_t         qp_q0_q;

  always_ff @(posedge clk_i) begin
    blk0_q  <= in_blk_i;
    on0_q   <= (in_bs_i == 2'd2);
    qp_p0_q <= in_qp_p_i;
    qp_q0_q <= in_qp_q_i;
  end

  // Stage 1: tC from QpC, raw delta
  logic signed [7:0] qpi;
  logic signed [7:0] qpc;
  logic        [5:0] q_tc;
  logic        [6:0] tc;

  assign qpi  = 8'((9'(qp_p0_q) + 9'(qp_q0_q) + 9'sd1) >>> 1);
  assign qpc  = chroma_qp(qpi);
  assign q_tc = clip_q(9'(qpc) + 9'sd2, 6'd53);
  assign tc   = ten_bit_i ? {tc_prime(q_tc), 2'b00} : 7'(tc_prime(q_tc));

  chroma_blk_t       blk1_q;
  logic              on1_q;
  logic        [6:0] tc1_q;
  wide_t             delta1_q[2];

  always_ff @(posedge clk_i) begin
    blk1_q <= blk0_q;
    on1_q  <= on0_q;
    tc1_q  <= tc;
    for (int l = 0; l < 2; l++) begin
      delta1_q[l] <= (((s(blk0_q[l][2]) - s(blk0_q[l][1])) <<< 2) + s(blk0_q[l][0]) -
                      s(blk0_q[l][3]) + 14'sd4) >>> 3;
    end
  end

  // Stage 2: clip the delta
  wide_t       tc_w;
  chroma_blk_t blk2_q;
  logic        on2_q;
  wide_t       delta2_q[2];

  assign tc_w = wide_t'({7'd0, tc1_q});

  always_ff @(posedge clk_i) begin
    blk2_q <= blk1_q;
    on2_q  <= on1_q;
    for (int l = 0; l < 2; l++) begin
      delta2_q[l] <= clip3(-tc_w, tc_w, delta1_q[l]);
    end
  end

  // Stage 3: apply
  chroma_blk_t blk3_q;

  always_ff @(posedge clk_i) begin
    blk3_q <= blk2_q;
    if (on2_q) begin
      for (int l = 0; l < 2; l++) begin
        blk3_q[l][1] <= clip_pix(s(blk2_q[l][1]) + delta2_q[l], ten_bit_i);
        blk3_q[l][2] <= clip_pix(s(blk2_q[l][2]) - delta2_q[l], ten_bit_i);
      end
    end
  end

  assign out_valid_o = valid_q[Stages-1];
  assign out_op_o = op_q[Stages-1];
  assign out_blk_o = blk3_q;

  `ALR_ASSERT_KNOWN(chroma_valid_known, out_valid_o)
  `ALR_COVER(chroma_filtered, valid_q[1] && on1_q)

endmodule
