// alr_md_decide as the sequencer drives it. From reset, alr_md_fsm passes SCuStart before any
// state of a CU, so until the first SCuStart only the states around the CTU are seen here. A
// soft reset sends the sequencer to SIdle, so an SCuStart in the cycle of a clear does not
// count.
module alr_md_decide_started
  import alr_pkg::*;
  import alr_md_pkg::*;
  import alr_mrg_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic [                   5:0] state_i,
    input  logic [                  23:0] md_lambda_i,
    input  logic [ $bits(cu_desc_t)-1:0]  cu_i,
    input  logic                          amp_en_i,
    input  logic                          no_intra_check_i,
    input  logic                          no_merge_res_i,
    input  logic [                   2:0] num_luma_tus_i,
    input  logic                          skip_done_i,
    input  logic [$bits(skip_res_t)-1:0]  skip_res_i,
    output logic                          skip_ok_o,
    output logic [                   2:0] skip_idx_o,
    output logic                          azb_o,
    input  logic                          pu_next_i,
    input  logic                          pu_first_i,
    input  logic [             RateW-1:0] pu_rate_i,
    input  logic                          inter_end_i,
    input  logic                          pred_stat_valid_i,
    input  logic                          in_window_i,
    input  logic                          mode_rate_valid_i,
    input  logic [             RateW-1:0] mode_rate_i,
    input  logic                          job_fire_i,
    input  logic                          stat_valid_i,
    input  logic [  $bits(tu_job_t)-1:0]  stat_job_i,
    input  logic [ $bits(tq_stat_t)-1:0]  stat_i,
    input  logic [                  31:0] stat_sse_i,
    output logic                          eval_done_o,
    output logic                          early_skip_o,
    output logic                          cost_last_o,
    output logic                          decide_skip_o,
    output logic                          decide_merge_o,
    output logic                          decide_inter_o,
    output logic                          fg_final_o,
    output logic [             RateW-1:0] fg_rate_o
);

  logic      started_q;
  md_state_e state;
  logic      around_ctu;

  assign around_ctu = md_state_e'(state_i) inside {SIdle, SPrep, SWalk, SCtuEnd, SCtuWait};
  assign state = (started_q || around_ctu || md_state_e'(state_i) == SCuStart) ?
      md_state_e'(state_i) : SIdle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) started_q <= 1'b0;
    else if (state == SCuStart && !clear_i) started_q <= 1'b1;
  end

  alr_md_decide u_decide (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .state_i          (state),
      .md_lambda_i      (md_lambda_i),
      .cu_i             (cu_desc_t'(cu_i)),
      .amp_en_i         (amp_en_i),
      .no_intra_check_i (no_intra_check_i),
      .no_merge_res_i   (no_merge_res_i),
      .num_luma_tus_i   (num_luma_tus_i),
      .skip_done_i      (skip_done_i),
      .skip_res_i       (skip_res_t'(skip_res_i)),
      .skip_ok_o        (skip_ok_o),
      .skip_idx_o       (skip_idx_o),
      .azb_o            (azb_o),
      .pu_next_i        (pu_next_i),
      .pu_first_i       (pu_first_i),
      .pu_rate_i        (pu_rate_i),
      .inter_end_i      (inter_end_i),
      .pred_stat_valid_i(pred_stat_valid_i),
      .in_window_i      (in_window_i),
      .mode_rate_valid_i(mode_rate_valid_i),
      .mode_rate_i      (mode_rate_i),
      .job_fire_i       (job_fire_i),
      .stat_valid_i     (stat_valid_i),
      .stat_job_i       (tu_job_t'(stat_job_i)),
      .stat_i           (tq_stat_t'(stat_i)),
      .stat_sse_i       (stat_sse_i),
      .eval_done_o      (eval_done_o),
      .early_skip_o     (early_skip_o),
      .cost_last_o      (cost_last_o),
      .decide_skip_o    (decide_skip_o),
      .decide_merge_o   (decide_merge_o),
      .decide_inter_o   (decide_inter_o),
      .fg_final_o       (fg_final_o),
      .fg_rate_o        (fg_rate_o)
  );

endmodule
