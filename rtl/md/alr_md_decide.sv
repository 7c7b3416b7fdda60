// Costs and decision of the S2 sequencer. We gather the distortion and rate
// of the merge, intra and searched-vector evaluations as their statistics
// come back, put the four candidates of the CU through one shared cost unit,
// and pick the cheapest. The same pick gives the frame-bit guard the rate of
// the choice the costs make.
`include "alr_assert.svh"

module alr_md_decide
  import alr_pkg::*;
  import alr_md_pkg::*;
  import alr_mrg_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             clear_i,
    input md_state_e        state_i,
    input logic      [23:0] md_lambda_i,
    input cu_desc_t         cu_i,
    input logic             amp_en_i,
    input logic             no_intra_check_i,
    input logic             no_merge_res_i,
    input logic      [ 2:0] num_luma_tus_i,

    // Skip check
    input  logic            skip_done_i,
    input  skip_res_t       skip_res_i,
    output logic            skip_ok_o,
    output logic      [2:0] skip_idx_o,
    output logic            azb_o,

    // Searched vectors
    input logic             pu_next_i,
    input logic             pu_first_i,
    input logic [RateW-1:0] pu_rate_i,
    input logic             inter_end_i,
    input logic             pred_stat_valid_i,
    input logic             in_window_i,

    // Intra mode rate
    input logic             mode_rate_valid_i,
    input logic [RateW-1:0] mode_rate_i,

    // Evaluation statistics
    input logic            job_fire_i,
    input logic            stat_valid_i,
    input tu_job_t         stat_job_i,
    input tq_stat_t        stat_i,
    input logic     [31:0] stat_sse_i,

    // Decision
    output logic             eval_done_o,
    output logic             early_skip_o,
    output logic             cost_last_o,
    output logic             decide_skip_o,
    output logic             decide_merge_o,
    output logic             decide_inter_o,
    output logic             fg_final_o,
    output logic [RateW-1:0] fg_rate_o
);
  // Decision state of the CU
  logic             skip_ok_q;
  logic [      2:0] skip_idx_q;
  logic             azb_q;
  logic [CostW-1:0] j_skip_q;
  logic [CostW-1:0] j_merge_q;
  logic [CostW-1:0] j_inter_q;
  logic [CostW-1:0] j_intra_q;
  logic             inter_ok_q;
  logic [RateW-1:0] rate_q;
  logic [DistW-1:0] dist_q;

  // A searched PU out of the window clears the inter choice
  logic             inter_ok_now;

  assign inter_ok_now = inter_ok_q && !(pred_stat_valid_i && !in_window_i);

  function automatic logic [2:0] part_bits(input part_mode_e part, input logic [2:0] log2_size,
                                           input logic amp);
    if (part == Part2Nx2N) begin
      return 3'd1;
    end else if (log2_size == 3'd3 || !amp) begin
      return 3'd2;
    end else if (part == Part2NxN || part == PartNx2N) begin
      return 3'd3;
    end
    return 3'd4;
  endfunction

  // Cost unit: J = (D << 6) + md_lambda * R, three cycles
  // The 48-bit sum is split at its middle over two cycles, because as one
  // adder after the product register it did not meet the clock.
  localparam int unsigned CostHalfW = CostW / 2;
  localparam int unsigned DistHalfW = DistW / 2;
  localparam logic [3:0] CostStepLast = 4'd8;

  logic [CostW-1:0] prod_q;
  logic [DistW-1:0] cost_dist_q;
  logic [CostW-1:0] cost_shifted;
  logic [CostHalfW:0] cost_low_q;
  logic [CostHalfW-1:0] cost_high_dist_q;
  logic [CostHalfW-1:0] cost_high_prod_q;
  logic [CostW-1:0] cost_q;
  logic [3:0] cost_step_q;

  assign cost_shifted = CostW'(cost_dist_q) << 6;

  always_ff @(posedge clk_i) begin
    prod_q <= CostW'(md_lambda_i) * CostW'(rate_q);
    cost_dist_q <= dist_q;
    cost_low_q <= (CostHalfW + 1)'(cost_shifted[CostHalfW-1:0]) +
        (CostHalfW + 1)'(prod_q[CostHalfW-1:0]);
    cost_high_dist_q <= cost_shifted[CostW-1:CostHalfW];
    cost_high_prod_q <= prod_q[CostW-1:CostHalfW];
    cost_q <= {
      cost_high_dist_q + cost_high_prod_q + CostHalfW'(cost_low_q[CostHalfW]),
      cost_low_q[CostHalfW-1:0]
    };
  end

  // Evaluation results, gathered as the statistics come back
  logic                           merge_pend_q;
  logic                           intra_pend_q;
  logic     [                2:0] inter_left_q;
  logic                           merge_zero_q;
  logic     [          DistW-1:0] skip_d_q;
  logic     [          DistW-1:0] merge_d_q;
  logic     [          RateW-1:0] merge_r_q;
  // The sum of the searched vectors' distortion is kept in two halves, and
  // the low half's carry reaches the high half with the next add or in the
  // cycle after the last one, because one 40-bit accumulator missed the clock
  logic     [        DistHalfW:0] inter_low_q;
  logic     [DistW-DistHalfW-1:0] inter_high_q;
  logic     [          DistW-1:0] inter_d;
  logic                           inter_add;
  logic     [          RateW-1:0] inter_r_q;
  logic     [          DistW-1:0] intra_d_q;
  logic     [          RateW-1:0] intra_r_q;

  // Statistics are taken into the sums a cycle after they arrive, so that
  // the adders start from registers. The counts that end the evaluation
  // follow at once, and the cost states read the sums two cycles after the
  // evaluation is done at the earliest.
  logic                           late_valid_q;
  tu_job_t                        late_job_q;
  tq_stat_t                       late_stat_q;
  logic     [               31:0] late_sse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_valid_q <= 1'b0;
    end else begin
      late_valid_q <= stat_valid_i && !stat_job_i.final_pass && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stat_valid_i) begin
      late_job_q  <= stat_job_i;
      late_stat_q <= stat_i;
      late_sse_q  <= stat_sse_i;
    end
  end

  // Bit estimate of one luma TU
  function automatic logic [RateW-1:0] coef_bits(input logic cbf, input logic [10:0] num_nz,
                                                 input logic [19:0] abs_sum);
    return cbf ? RateW'(5) + (RateW'(num_nz) << 1) + RateW'(abs_sum) : RateW'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_ok_q <= 1'b0;
      skip_idx_q <= '0;
      azb_q <= 1'b0;
      j_skip_q <= CostMax;
      j_merge_q <= CostMax;
      j_inter_q <= CostMax;
      j_intra_q <= CostMax;
      inter_ok_q <= 1'b0;
      rate_q <= '0;
      dist_q <= '0;
      cost_step_q <= '0;
      merge_pend_q <= 1'b0;
      intra_pend_q <= 1'b0;
      inter_left_q <= '0;
      merge_zero_q <= 1'b0;
      skip_d_q <= '0;
      merge_d_q <= '0;
      merge_r_q <= '0;
      inter_low_q <= '0;
      inter_high_q <= '0;
      inter_r_q <= '0;
      intra_d_q <= '0;
      intra_r_q <= '0;
    end else if (!clear_i) begin
      unique case (state_i)
        SCuStart: begin
          skip_ok_q <= 1'b0;
          j_skip_q <= CostMax;
          j_merge_q <= CostMax;
          j_inter_q <= CostMax;
          j_intra_q <= CostMax;
          inter_ok_q <= 1'b0;
          merge_pend_q <= 1'b0;
          intra_pend_q <= 1'b0;
          inter_left_q <= '0;
          merge_zero_q <= 1'b0;
          skip_d_q <= '0;
          merge_d_q <= '0;
          merge_r_q <= '0;
          inter_low_q <= '0;
          inter_high_q <= '0;
          intra_d_q <= '0;
          azb_q <= 1'b0;
        end
        SSkipWait: begin
          if (skip_done_i) begin
            skip_ok_q  <= skip_res_i.usable;
            skip_idx_q <= skip_res_i.best;
            if (skip_res_i.azb) begin
              azb_q <= 1'b1;
            end
          end
        end
        SMergeTq: begin
          if (job_fire_i) begin
            merge_pend_q <= 1'b1;
          end
        end
        SPuFix: begin
          inter_r_q <= (pu_first_i ? RateW'(3) + RateW'(part_bits(
              cu_i.part, cu_i.log2_size, amp_en_i
          )) : inter_r_q) + pu_rate_i;
          if (!pu_next_i) begin
            inter_ok_q <= 1'b1;
          end
        end
        SInterPred: begin
          if (pred_stat_valid_i && !in_window_i) begin
            inter_ok_q <= 1'b0;
          end
          if (inter_end_i) begin
            inter_left_q <= num_luma_tus_i;
            // Without the merge residual there is no cost to compare, so the
            // level-6 rule sets the costs directly
            if (no_merge_res_i) begin
              j_skip_q <= (skip_ok_q && !inter_ok_now) ? '0 : CostMax;
              j_merge_q <= CostMax;
              j_inter_q <= inter_ok_now ? '0 : CostMax;
              j_intra_q <= CostMax;
              // One cycle in the cost states, so the frame-bit guard has
              // registered the rate of this choice before SDecide reads it
              cost_step_q <= CostStepLast;
            end
          end
        end
        SEvalWait: begin
          if (eval_done_o && !early_skip_o) begin
            cost_step_q <= '0;
          end
        end
        SDecideCost: begin
          // Four pairs through the cost unit, each result four cycles later
          cost_step_q <= cost_step_q + 4'd1;
          unique case (cost_step_q)
            4'd0: begin
              dist_q <= skip_d_q;
              rate_q <= RateW'(merge_idx_bits(skip_idx_q)) + RateW'(1);
            end
            4'd1: begin
              dist_q <= merge_d_q;
              rate_q <= merge_r_q;
            end
            4'd2: begin
              dist_q <= inter_d;
              rate_q <= inter_r_q;
            end
            4'd3: begin
              dist_q <= intra_d_q;
              rate_q <= intra_r_q;
            end
            4'd4: j_skip_q <= skip_ok_q ? cost_q : CostMax;
            4'd5: j_merge_q <= skip_ok_q ? cost_q : CostMax;
            4'd6: j_inter_q <= inter_ok_q ? cost_q : CostMax;
            4'd7: j_intra_q <= no_intra_check_i ? CostMax : cost_q;
            default: ;
          endcase
        end
        SIntraTq: begin
          if (job_fire_i) begin
            intra_pend_q <= 1'b1;
          end
        end
        default: ;
      endcase

      // Intra rate without the residual, once the mode is fixed
      if (mode_rate_valid_i) begin
        intra_r_q <= mode_rate_i;
      end

      // Results that arrive while other states run
      if (stat_valid_i && !stat_job_i.final_pass) begin
        if (stat_job_i.tag == TagMerge) begin
          merge_pend_q <= 1'b0;
          merge_zero_q <= !stat_i.cbf || stat_i.pzb;
        end else if (stat_job_i.tag == TagIntra) begin
          intra_pend_q <= 1'b0;
        end else begin
          inter_left_q <= inter_left_q - 3'd1;
        end
      end

      // Carry of the low half into the high half
      if (!inter_add && inter_low_q[DistHalfW]) begin
        inter_low_q[DistHalfW] <= 1'b0;
        inter_high_q <= inter_high_q + (DistW - DistHalfW)'(1);
      end

      // Their sums, a cycle later
      if (late_valid_q) begin
        if (late_job_q.tag == TagMerge) begin
          skip_d_q <= DistW'(late_sse_q);
          merge_d_q <= late_stat_q.distortion;
          merge_r_q <= RateW'(5) + RateW'(merge_idx_bits(
              skip_idx_q
          )) + coef_bits(
              late_stat_q.cbf, late_stat_q.num_nz, late_stat_q.abs_sum
          );
        end else if (late_job_q.tag == TagIntra) begin
          intra_d_q <= late_stat_q.distortion;
          intra_r_q <= intra_r_q + coef_bits(
              late_stat_q.cbf, late_stat_q.num_nz, late_stat_q.abs_sum
          );
        end else begin
          inter_low_q <= (DistHalfW + 1)'(inter_low_q[DistHalfW-1:0]) +
              (DistHalfW + 1)'(late_stat_q.distortion[DistHalfW-1:0]);
          inter_high_q <= inter_high_q + late_stat_q.distortion[DistW-1:DistHalfW] +
              (DistW - DistHalfW)'(inter_low_q[DistHalfW]);
          inter_r_q <= inter_r_q + coef_bits(
              late_stat_q.cbf, late_stat_q.num_nz, late_stat_q.abs_sum
          );
        end
      end
    end
  end

  assign inter_add = late_valid_q && late_job_q.tag != TagMerge && late_job_q.tag != TagIntra;
  assign inter_d = {inter_high_q, inter_low_q[DistHalfW-1:0]};

  // Every evaluation is back; a zero merge residual makes the CU a skip
  assign eval_done_o = !merge_pend_q && !intra_pend_q && (inter_left_q == '0);
  assign early_skip_o = skip_ok_q && !merge_pend_q && merge_zero_q;
  assign cost_last_o = (cost_step_q == CostStepLast);

  // Cheapest choice, ties to skip, then merge, then the searched vectors
  always_comb begin
    decide_skip_o = skip_ok_q && j_skip_q <= j_merge_q && j_skip_q <= j_inter_q &&
        j_skip_q <= j_intra_q;
    decide_merge_o = !decide_skip_o && skip_ok_q && j_merge_q <= j_inter_q &&
        j_merge_q <= j_intra_q;
    decide_inter_o = !decide_skip_o && !decide_merge_o && j_inter_q <= j_intra_q &&
        j_inter_q != CostMax;
  end

  // Rate of the choice that the costs make, for the frame-bit guard
  always_comb begin
    if (decide_skip_o) begin
      fg_rate_o = RateW'(merge_idx_bits(skip_idx_q)) + RateW'(1);
    end else if (decide_merge_o) begin
      fg_rate_o = merge_r_q;
    end else if (decide_inter_o) begin
      fg_rate_o = inter_r_q;
    end else begin
      fg_rate_o = intra_r_q;
    end
  end

  assign fg_final_o = (state_i == SFinPred) || (state_i == SFinIpNbr);
  assign skip_ok_o = skip_ok_q;
  assign skip_idx_o = skip_idx_q;
  assign azb_o = azb_q;

  logic unused_stat;
  logic unused_cu;
  assign unused_stat = ^{stat_job_i, late_job_q, late_stat_q.pzb};
  assign unused_cu   = ^{cu_i.node, cu_i.x, cu_i.y, cu_i.intra_only, cu_i.nxn};

  // Nothing else writes the sums in the cycle a late statistic lands, and
  // the cost states start after it
  `ALR_ASSERT(decide_inter_settled,
              state_i inside {SCuStart, SDecideCost} |-> !inter_low_q[DistHalfW])
  `ALR_ASSERT(decide_late_alone, late_valid_q |-> state_i != SCuStart && state_i != SDecideCost)
  `ALR_ASSERT(
      decide_late_inter_rate,
      late_valid_q && late_job_q.tag != TagMerge && late_job_q.tag != TagIntra |-> state_i != SPuFix)
  `ALR_ASSERT(decide_late_intra_rate,
              late_valid_q && late_job_q.tag == TagIntra |-> !mode_rate_valid_i)

endmodule
