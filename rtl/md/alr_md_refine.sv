// Choice of one fractional refinement step. It takes the nine SATDs of an
// FmeOpRefine result, adds three times the bit cost of each point against the
// PU's merge and AMVP lists, and returns the cheapest point. The centre is ranked first
// and the other points follow in index order, so an earlier rank wins a tie.
// Rates, costs and a three-level ordered minimum tree take one stage each.
`include "alr_assert.svh"

module alr_md_refine
  import alr_pkg::*;
  import alr_md_pkg::*;
  import alr_mrg_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  logic        [            15:0] ime_lambda_i,
    input  mv_t         [NumMergeCand-1:0] merge_i,
    input  mv_t         [             1:0] amvp_i,
    input  logic        [NumMergeCand-1:0] merge_block_i,
    input  logic        [             1:0] amvp_block_i,
    input  logic                           quarter_step_i,
    input  logic                           refine_valid_i,
    input  fme_refine_t                    refine_i,
    output logic                           best_valid_o,
    output mv_t                            best_mv_o
);
  localparam int unsigned PointRateW = 9;
  localparam int unsigned LambdaW = 18;
  localparam int unsigned PointCostW = 26;
  localparam int unsigned Ranks = RefinePoints;
  localparam int unsigned CenterPoint = 4;

  typedef struct packed {
    logic                  valid;
    logic [PointCostW-1:0] cost;
    mv_t                   mv;
  } point_t;

  // The later rank replaces the earlier one only when strictly cheaper
  function automatic point_t pick(input point_t early, input point_t late);
    if (late.valid && (!early.valid || late.cost < early.cost)) begin
      return late;
    end
    return early;
  endfunction

  // Stage 1: the result
  logic                      stage1_q;
  fme_refine_t               result_q;
  logic                      quarter_q;
  logic        [LambdaW-1:0] lambda3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q  <= 1'b0;
      result_q  <= '0;
      quarter_q <= 1'b0;
      lambda3_q <= '0;
    end else if (clear_i) begin
      stage1_q <= 1'b0;
    end else begin
      stage1_q <= refine_valid_i;
      if (refine_valid_i) begin
        result_q  <= refine_i;
        quarter_q <= quarter_step_i;
        lambda3_q <= LambdaW'(ime_lambda_i) + (LambdaW'(ime_lambda_i) << 1);
      end
    end
  end

  // Stage 2: vector and rate of each point, in rank order
  mv_t      [Ranks-1:0] rank_mv;
  pu_code_t [Ranks-1:0] rank_code;

  // Point of each rank, a constant, so the reads below stay inside the nine points
  function automatic int unsigned rank_point(input int unsigned r);
    return (r == 0) ? CenterPoint : (r <= CenterPoint) ? r - 1 : r;
  endfunction

  always_comb begin
    for (int r = 0; r < Ranks; r++) begin
      logic signed [15:0] dx;
      logic signed [15:0] dy;
      dx = 16'(rank_point(r) % 3) - 16'sd1;
      dy = 16'(rank_point(r) / 3) - 16'sd1;
      if (!quarter_q) begin
        dx = dx <<< 1;
        dy = dy <<< 1;
      end
      rank_mv[r].x = result_q.center.x + dx;
      rank_mv[r].y = result_q.center.y + dy;
      rank_code[r] = pu_code(rank_mv[r], merge_i, amvp_i, merge_block_i, amvp_block_i);
    end
  end

  logic                             stage2_q;
  mv_t  [Ranks-1:0]                 mv2_q;
  logic [Ranks-1:0][PointRateW-1:0] rate2_q;
  logic [Ranks-1:0][          23:0] satd2_q;
  logic [Ranks-1:0]                 valid2_q;
  mv_t                              center2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_q  <= 1'b0;
      mv2_q     <= '0;
      rate2_q   <= '0;
      satd2_q   <= '0;
      valid2_q  <= '0;
      center2_q <= '0;
    end else if (clear_i) begin
      stage2_q <= 1'b0;
    end else begin
      stage2_q <= stage1_q;
      if (stage1_q) begin
        center2_q <= result_q.center;
        for (int r = 0; r < Ranks; r++) begin
          mv2_q[r]    <= rank_mv[r];
          rate2_q[r]  <= rank_code[r].rate;
          satd2_q[r]  <= result_q.satd[rank_point(r)];
          valid2_q[r] <= result_q.in_window[rank_point(r)];
        end
      end
    end
  end

  // Stage 3: costs
  logic               stage3_q;
  point_t [Ranks-1:0] point3_q;
  mv_t                center3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage3_q  <= 1'b0;
      point3_q  <= '0;
      center3_q <= '0;
    end else if (clear_i) begin
      stage3_q <= 1'b0;
    end else begin
      stage3_q <= stage2_q;
      if (stage2_q) begin
        center3_q <= center2_q;
        for (int r = 0; r < Ranks; r++) begin
          point3_q[r].valid <= valid2_q[r];
          point3_q[r].mv <= mv2_q[r];
          point3_q[r].cost <= PointCostW'(satd2_q[r]) +
              PointCostW'((32'(lambda3_q) * 32'(rate2_q[r])) >> 4);
        end
      end
    end
  end

  // Stages 4 and 5: ordered minimum over ranks 0-7, rank 8 carried along
  logic         stage4_q;
  point_t [4:0] point4_q;
  mv_t          center4_q;
  logic         stage5_q;
  point_t [2:0] point5_q;
  mv_t          center5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage4_q  <= 1'b0;
      point4_q  <= '0;
      center4_q <= '0;
      stage5_q  <= 1'b0;
      point5_q  <= '0;
      center5_q <= '0;
    end else if (clear_i) begin
      stage4_q <= 1'b0;
      stage5_q <= 1'b0;
    end else begin
      stage4_q <= stage3_q;
      stage5_q <= stage4_q;
      if (stage3_q) begin
        center4_q <= center3_q;
        for (int i = 0; i < 4; i++) begin
          point4_q[i] <= pick(point3_q[2*i], point3_q[2*i+1]);
        end
        point4_q[4] <= point3_q[8];
      end
      if (stage4_q) begin
        center5_q   <= center4_q;
        point5_q[0] <= pick(point4_q[0], point4_q[1]);
        point5_q[1] <= pick(point4_q[2], point4_q[3]);
        point5_q[2] <= point4_q[4];
      end
    end
  end

  // Stage 6: the last two levels and the result
  point_t best;

  assign best = pick(pick(point5_q[0], point5_q[1]), point5_q[2]);

  logic unused_cost;
  assign unused_cost = ^best.cost;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_valid_o <= 1'b0;
      best_mv_o    <= '0;
    end else if (clear_i) begin
      best_valid_o <= 1'b0;
    end else begin
      best_valid_o <= stage5_q;
      if (stage5_q) begin
        // With no point in the window the step keeps its centre
        best_mv_o <= best.valid ? best.mv : center5_q;
      end
    end
  end

  `ALR_ASSERT(refine_no_overlap,
              refine_valid_i |-> !(stage1_q || stage2_q || stage3_q || stage4_q || stage5_q))

endmodule
