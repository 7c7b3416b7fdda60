// S2 sequencer. It walks the CUs of the CTU in z-order and, for each one,
// runs the skip check, the searched vectors and the intra candidates through
// the shared engines, compares their RD costs, and then predicts and
// reconstructs the chosen mode, TU by TU, before it writes the CU's syntax
// record and neighbour facts. An inter CU hands its last transforms to
// alr_md_tail, and the next CU starts while they run. The CTU ends with the
// edge data, the copy into the reconstruction bank, the row-above line and
// the motion field. The state machine is alr_md_fsm, and each block below it
// keeps the data of one step.
`include "alr_assert.svh"

module alr_md_seq
  import alr_pkg::*;
  import alr_md_pkg::*;
  import alr_mrg_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clear_i,
    input  frame_cfg_t cfg_i,
    input  logic       slot_start_i,
    input  ctu_token_t token_i,
    input  ctu_info_t  info_i,
    input  ime_res_t   ime_i,
    input  intra_res_t intra_i,
    input  rc_res_t    rc_i,
    output logic       done_o,
    output logic       ringb_release_o,

    // CTU facts and the start of the slot
    output logic [PicDimW-1:0] pic_x_o,
    output logic [PicDimW-1:0] pic_y_o,
    output logic               left_avail_o,
    output logic               above_avail_o,
    output logic               right_exists_o,
    output logic               load_start_o,
    input  logic               load_done_i,
    input  logic [        5:0] luma_rows_i,
    input  logic               line_done_i,

    // CU list
    output logic                        walk_start_o,
    output logic                        intra_only_o,
    input  cu_desc_t [MaxCusPerCtu-1:0] cu_list_i,
    input  logic     [             4:0] num_cu_i,
    input  logic                        split32_i,
    input  logic     [             3:0] split16_i,

    // Neighbour look-ups
    output logic    [4:0]      cu_x_o,
    output logic    [4:0]      cu_y_o,
    output logic    [2:0]      cu_log2_o,
    output logic               pu0_valid_o,
    output rect_t              pu0_rect_o,
    output mv_t                pu0_mv_o,
    output logic    [3:0][5:0] cur_modes_o,
    output rect_t              pu_rect_o,
    input  nbr_mv_t [4:0]      pu_nbr_i,
    output logic    [4:0]      ip_x_o,
    output logic    [4:0]      ip_y_o,
    input  logic    [5:0]      mode_a_i,
    input  logic    [5:0]      mode_b_i,

    // Merge lists and skip check
    output logic      mrg_req_valid_o,
    output mrg_req_t  mrg_req_o,
    input  logic      mrg_res_valid_i,
    input  mrg_res_t  mrg_res_i,
    output logic      skip_start_o,
    output skip_cfg_t skip_cfg_o,
    input  logic      skip_done_i,
    input  skip_res_t skip_res_i,

    // Fractional refinement
    output mv_t  [NumMergeCand-1:0] ref_merge_o,
    output mv_t  [             1:0] ref_amvp_o,
    output logic [NumMergeCand-1:0] ref_merge_block_o,
    output logic [             1:0] ref_amvp_block_o,
    output logic                    ref_quarter_o,
    input  logic                    ref_best_valid_i,
    input  mv_t                     ref_best_mv_i,

    // Interpolation engine and result router
    output logic       fme_cmd_valid_o,
    input  logic       fme_cmd_ready_i,
    output fme_cmd_t   fme_cmd_o,
    input  logic       fme_room_i,
    output logic       fme_push_o,
    output blk_place_t fme_place_o,
    input  logic       pred_idle_i,
    input  logic       pred_stat_valid_i,
    input  fme_stat_t  pred_stat_i,

    // Intra prediction engine
    output logic             ipred_cmd_valid_o,
    input  logic             ipred_cmd_ready_i,
    output comp_e            ipred_comp_o,
    output logic       [2:0] ipred_log2_o,
    output logic       [5:0] ipred_mode_o,
    output logic             ip_push_o,
    output blk_place_t       ip_place_o,
    output comp_e            nb_comp_o,
    output logic       [4:0] nb_x_o,
    output logic       [4:0] nb_y_o,
    output logic       [2:0] nb_log2_o,

    // Intra candidate refinement
    output logic            cand_start_o,
    output logic [2:0][5:0] cand_modes_o,
    output logic [2:0][5:0] cand_mpm_o,
    output logic [2:0]      cand_log2_o,
    input  logic            cand_done_i,
    input  logic [5:0]      cand_best_i,

    // Copy of a kept candidate prediction into the store
    output logic             copy_valid_o,
    output blk_place_t       copy_place_o,
    output logic       [4:0] copy_beat_o,

    // Transform passes
    output logic            job_valid_o,
    input  logic            job_ready_i,
    output tu_job_t         job_o,
    input  logic            tu_idle_i,
    input  logic            tu_gen_idle_i,
    input  logic            stat_valid_i,
    input  tu_job_t         stat_job_i,
    input  tq_stat_t        stat_i,
    input  logic     [31:0] stat_sse_i,
    input  logic            done_valid_i,
    input  logic     [ 3:0] done_tag_i,
    input  logic            done_keep_i,

    // QP and bin guard
    output logic                     qp_frame_start_o,
    output logic                     qp_cu_start_o,
    output logic        [       4:0] qp_x_o,
    output logic        [       4:0] qp_y_o,
    output logic        [       2:0] qp_log2_o,
    output logic signed [       6:0] qp_target_o,
    input  logic signed [       6:0] qp_cu_i,
    output logic                     qp_cu_end_o,
    output logic                     has_residual_o,
    input  logic                     qp_delta_coded_i,
    input  logic signed [       6:0] qp_delta_i,
    input  logic signed [       6:0] qp_y_i,
    output logic                     guard_ctu_start_o,
    output logic                     guard_cu_start_o,
    output logic        [       4:0] cus_after_o,
    input  logic        [GuardW-1:0] guard_bound_i,
    output logic                     fg_final_o,
    output logic        [ RateW-1:0] fg_rate_o,
    output logic                     fg_intra_o,
    input  logic                     fg_force_i,
    input  logic                     fg_ready_i,
    input  logic                     fg_cu_forced_i,
    input  logic                     fg_rewalk_i,

    // Syntax, neighbour facts and the end of the CTU
    output logic             syn_wr_o,
    output logic      [ 3:0] syn_idx_o,
    output cu_syn_t          syn_o,
    output logic             ctu_syn_wr_o,
    output ctu_syn_t         ctu_syn_o,
    output logic             info_wr_o,
    output blk_info_t [63:0] info_o,
    output logic      [63:0] info_mask_o,
    output logic             copy_top_o,
    input  logic             copy_busy_i,
    output logic             ctu_end_o,
    input  logic             end_busy_i,
    input  logic             end_port_wait_i
);
  md_state_e               state_q;
  logic      [PicDimW-1:0] pic_x;
  logic      [PicDimW-1:0] pic_y;

  // CTU facts
  logic      [        5:0] qbd;
  logic      [       15:0] ime_lambda;
  logic      [       23:0] md_lambda;

  assign qbd = 6'(6 * (32'(cfg_i.bit_depth) - 8));
  assign ime_lambda = rc_i.ime_lambda;
  assign md_lambda = rc_i.md_lambda;

  // Current CU, with N×N dropped by its cycle guard level
  logic        [4:0] cu_idx;
  cu_desc_t          cu;
  logic        [5:0] cu_size;
  logic        [5:0] q_index;
  logic signed [7:0] qp_prime;
  logic signed [7:0] qpc_prime;
  logic              cu_done;

  // Tail of the previous CU's final pass
  logic              handover;
  logic              handover_ok;
  logic              tail_busy;
  logic              tail_pending;
  logic              tail_retire;
  cu_snap_t          tail_snap;
  logic        [3:0] tail_cbf_luma;
  logic        [3:0] tail_cbf_cb;
  logic        [3:0] tail_cbf_cr;

  assign cu_size   = 6'd1 << cu.log2_size;
  assign q_index   = 6'(qp_cu_i) + qbd;
  assign qp_prime  = 8'(qp_cu_i) + 8'(qbd);
  assign qpc_prime = 8'(chroma_qp(qp_cu_i)) + 8'(qbd);

  // Choice and final pass state of the CU
  pred_e          choice;
  logic           choice_merge;
  logic     [1:0] ipu;
  logic     [2:0] fin_cmd;
  logic     [3:0] fin_issued;
  logic     [1:0] fin_comp;
  logic     [3:0] fin_keep;
  logic     [3:0] fin_cb;
  logic     [3:0] fin_cr;

  // Cycle guard level and what it drops
  logic           cg_ready;
  logic           cg_level_valid;
  logic     [2:0] cg_level;
  logic           one_cand;
  logic           one_cand_level;
  cu_desc_t       cu_level;
  logic           force_dc;
  logic           no_intra_check;
  logic           no_merge_res;
  logic           ref_half_en;
  logic           ref_quarter_en;
  logic           azb;

  alr_md_budget u_budget (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .walk_start_i    (walk_start_o),
      .cu_list_i       (cu_list_i),
      .num_cu_i        (num_cu_i),
      .state_i         (state_q),
      .ctu_start_i     ((state_q == SIdle) && slot_start_i && token_i.valid),
      .cu_idx_i        (cu_idx[3:0]),
      .eval_end_i      (cu_done || handover),
      .cu_done_i       (cu_done || tail_retire),
      .done_idx_i      (tail_retire ? tail_snap.idx : cu_idx[3:0]),
      .cu_azb_i        (azb),
      .choice_i        (choice),
      .ctu_idx_i       (token_i.ctu_idx),
      .done_i          (done_o),
      .port_wait_i     (end_port_wait_i),
      .cu_o            (cu_level),
      .ready_o         (cg_ready),
      .level_valid_o   (cg_level_valid),
      .level_o         (cg_level),
      .one_cand_o      (one_cand_level),
      .no_intra_check_o(no_intra_check),
      .no_merge_res_o  (no_merge_res),
      .ref_half_en_o   (ref_half_en),
      .ref_quarter_en_o(ref_quarter_en)
  );

  // Geometry of the CU
  logic       two_pus;
  logic       luma_split;
  logic [2:0] luma_tu_log2;
  logic [2:0] chroma_tu_log2;
  logic [2:0] num_luma_tus;
  logic [2:0] num_chroma_tus;
  logic [2:0] intra_pu_log2;

  assign two_pus = (choice == PredInter) && !choice_merge && (cu.part != Part2Nx2N);
  assign luma_split = (choice == PredIntra) ? cu.nxn : two_pus;
  assign luma_tu_log2 = luma_split ? cu.log2_size - 3'd1 : cu.log2_size;
  assign num_luma_tus = luma_split ? 3'd4 : 3'd1;
  // Split 16x16 and 32x32 CUs have four chroma TUs; 8x8 CUs share one at the parent
  assign num_chroma_tus = (luma_split && cu.log2_size > 3'd3) ? 3'd4 : 3'd1;
  assign chroma_tu_log2 = (cu.log2_size == 3'd3) ? 3'd2 :
      (num_chroma_tus == 3'd4) ? cu.log2_size - 3'd2 : cu.log2_size - 3'd1;
  assign intra_pu_log2 = cu.nxn ? 3'd2 : cu.log2_size;

  // PU rectangles in the CTU
  rect_t [1:0] pu_box;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      pu_box[p]   = pu_rect(two_pus ? cu.part : Part2Nx2N, cu_size, 1'(p));
      pu_box[p].x = pu_box[p].x + cu.x;
      pu_box[p].y = pu_box[p].y + cu.y;
    end
  end

  // Intra TUs that do not depend on each other are predicted in one batch
  logic ip_batch;

  assign ip_batch = !cu.nxn || (fin_comp != 2'd0);

  // Engine handshakes
  logic fme_fire;
  logic job_fire;
  logic cmd_exists;

  assign fme_push_o = fme_cmd_valid_o && fme_cmd_ready_i;
  assign fme_fire   = fme_push_o;
  assign job_fire   = job_valid_o && job_ready_i;

  // Inter PUs: merge lists, skip check, refinement and vector coding
  mv_t  [      4:0]      merge_list;
  logic                  pu_idx;
  logic                  pu_next;
  logic                  pu_first;
  logic [RateW-1:0]      pu_rate;
  logic                  ref_done;
  mv_t                   ref_mv;
  logic [      1:0]      merge_flag;
  logic [      1:0][2:0] merge_idx;
  logic [      1:0]      mvp_flag;
  mv_t  [      1:0]      mvd;
  mv_t  [      1:0]      mv;

  alr_md_pu u_pu (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .state_i          (state_q),
      .cfg_i            (cfg_i),
      .col_i            (info_i.col),
      .pic_x_i          (pic_x),
      .pic_y_i          (pic_y),
      .cu_i             (cu),
      .two_pus_i        (two_pus),
      .pu_box_i         (pu_box),
      .ime_mv_i         (ime_i.pu_mv),
      .ime_lambda_i     (ime_lambda),
      .q_index_i        (q_index),
      .pred_idle_i      (pred_idle_i),
      .ref_half_en_i    (ref_half_en),
      .ref_quarter_en_i (ref_quarter_en),
      .mrg_req_valid_o  (mrg_req_valid_o),
      .mrg_req_o        (mrg_req_o),
      .mrg_res_valid_i  (mrg_res_valid_i),
      .mrg_res_i        (mrg_res_i),
      .skip_start_o     (skip_start_o),
      .skip_cfg_o       (skip_cfg_o),
      .pu_rect_o        (pu_rect_o),
      .pu_nbr_i         (pu_nbr_i),
      .merge_list_o     (merge_list),
      .ref_merge_o      (ref_merge_o),
      .ref_amvp_o       (ref_amvp_o),
      .ref_merge_block_o(ref_merge_block_o),
      .ref_amvp_block_o (ref_amvp_block_o),
      .ref_quarter_o    (ref_quarter_o),
      .ref_done_o       (ref_done),
      .ref_mv_o         (ref_mv),
      .ref_best_valid_i (ref_best_valid_i),
      .ref_best_mv_i    (ref_best_mv_i),
      .pu_idx_o         (pu_idx),
      .pu_next_o        (pu_next),
      .pu_first_o       (pu_first),
      .pu_rate_o        (pu_rate),
      .pu0_valid_o      (pu0_valid_o),
      .pu0_rect_o       (pu0_rect_o),
      .pu0_mv_o         (pu0_mv_o),
      .merge_flag_o     (merge_flag),
      .merge_idx_o      (merge_idx),
      .mvp_flag_o       (mvp_flag),
      .mvd_o            (mvd),
      .mv_o             (mv)
  );

  // Intra PUs: candidates, modes and the intra engine
  logic                  cand_rows_ok;
  logic                  cand_taken;
  logic                  luma_copy;
  logic                  copy_end;
  logic                  mode_rate_valid;
  logic [RateW-1:0]      mode_rate;
  logic [      3:0][5:0] best_mode;
  logic [      3:0]      prev_flag;
  logic [      3:0][1:0] mpm_idx;
  logic [      3:0][4:0] rem;

  alr_md_ipu u_ipu (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .state_i          (state_q),
      .intra_i          (intra_i),
      .cu_i             (cu),
      .ipu_i            (ipu),
      .fin_comp_i       (fin_comp),
      .ip_batch_i       (ip_batch),
      .intra_pu_log2_i  (intra_pu_log2),
      .chroma_tu_log2_i (chroma_tu_log2),
      .one_cand_i       (one_cand),
      .force_dc_i       (force_dc),
      .no_intra_check_i (no_intra_check),
      .luma_rows_i      (luma_rows_i),
      .store_free_i     (!tail_busy),
      .ip_x_o           (ip_x_o),
      .ip_y_o           (ip_y_o),
      .mode_a_i         (mode_a_i),
      .mode_b_i         (mode_b_i),
      .cand_start_o     (cand_start_o),
      .cand_modes_o     (cand_modes_o),
      .cand_mpm_o       (cand_mpm_o),
      .cand_log2_o      (cand_log2_o),
      .cand_done_i      (cand_done_i),
      .cand_best_i      (cand_best_i),
      .cand_rows_ok_o   (cand_rows_ok),
      .cand_taken_o     (cand_taken),
      .ipred_cmd_valid_o(ipred_cmd_valid_o),
      .ipred_cmd_ready_i(ipred_cmd_ready_i),
      .ipred_comp_o     (ipred_comp_o),
      .ipred_log2_o     (ipred_log2_o),
      .ipred_mode_o     (ipred_mode_o),
      .ip_push_o        (ip_push_o),
      .ip_place_o       (ip_place_o),
      .nb_comp_o        (nb_comp_o),
      .nb_x_o           (nb_x_o),
      .nb_y_o           (nb_y_o),
      .nb_log2_o        (nb_log2_o),
      .luma_copy_o      (luma_copy),
      .copy_end_o       (copy_end),
      .copy_valid_o     (copy_valid_o),
      .copy_place_o     (copy_place_o),
      .copy_beat_o      (copy_beat_o),
      .mode_rate_valid_o(mode_rate_valid),
      .mode_rate_o      (mode_rate),
      .best_mode_o      (best_mode),
      .prev_flag_o      (prev_flag),
      .mpm_idx_o        (mpm_idx),
      .rem_o            (rem)
  );

  assign cur_modes_o = best_mode;
  assign cu_x_o = cu.x;
  assign cu_y_o = cu.y;
  assign cu_log2_o = cu.log2_size;

  // Costs and decision
  logic       skip_ok;
  logic [2:0] skip_idx;
  logic       inter_end;
  logic       eval_done;
  logic       early_skip;
  logic       cost_last;
  logic       decide_skip;
  logic       decide_merge;
  logic       decide_inter;
  logic       decide_final;

  alr_md_decide u_decide (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .state_i          (state_q),
      .md_lambda_i      (md_lambda),
      .cu_i             (cu),
      .amp_en_i         (cfg_i.amp_en),
      .no_intra_check_i (no_intra_check),
      .no_merge_res_i   (no_merge_res),
      .num_luma_tus_i   (num_luma_tus),
      .skip_done_i      (skip_done_i),
      .skip_res_i       (skip_res_i),
      .fg_force_i       (fg_force_i),
      .skip_ok_o        (skip_ok),
      .skip_idx_o       (skip_idx),
      .azb_o            (azb),
      .pu_next_i        (pu_next),
      .pu_first_i       (pu_first),
      .pu_rate_i        (pu_rate),
      .inter_end_i      (inter_end),
      .pred_stat_valid_i(pred_stat_valid_i),
      .in_window_i      (pred_stat_i.in_window),
      .mode_rate_valid_i(mode_rate_valid),
      .mode_rate_i      (mode_rate),
      .job_fire_i       (job_fire),
      .stat_valid_i     (stat_valid_i),
      .stat_job_i       (stat_job_i),
      .stat_i           (stat_i),
      .stat_sse_i       (stat_sse_i),
      .eval_done_o      (eval_done),
      .early_skip_o     (early_skip),
      .cost_last_o      (cost_last),
      .decide_skip_o    (decide_skip),
      .decide_merge_o   (decide_merge),
      .decide_inter_o   (decide_inter),
      .fg_final_o       (decide_final),
      .fg_rate_o        (fg_rate_o),
      .fg_intra_o       (fg_intra_o)
  );

  // A CU that the frame-bit guard forces and that has no usable skip is DC
  // intra 2Nx2N with that one candidate; intra-only CUs know it from their start
  logic forced_intra_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forced_intra_q <= 1'b0;
    end else if (clear_i || state_q == SCuStart) begin
      forced_intra_q <= 1'b0;
    end else if (state_q == SDecide && fg_force_i && !skip_ok) begin
      forced_intra_q <= 1'b1;
    end
  end

  assign force_dc = forced_intra_q || (cu_level.intra_only && fg_cu_forced_i);
  assign one_cand = one_cand_level || force_dc;

  always_comb begin
    cu = cu_level;
    if (force_dc) begin
      cu.nxn = 1'b0;
    end
  end

  // CU state machine
  alr_md_fsm u_fsm (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .slice_type_i     (cfg_i.slice_type),
      .slot_start_i     (slot_start_i),
      .token_i          (token_i),
      .refresh_band_i   (info_i.in_refresh_band),
      .state_o          (state_q),
      .pic_x_o          (pic_x),
      .pic_y_o          (pic_y),
      .intra_only_o     (intra_only_o),
      .cu_idx_o         (cu_idx),
      .cu_done_o        (cu_done),
      .cu_intra_only_i  (cu.intra_only),
      .cu_nxn_i         (cu.nxn),
      .num_cu_i         (num_cu_i),
      .line_done_i      (line_done_i),
      .copy_busy_i      (copy_busy_i),
      .end_busy_i       (end_busy_i),
      .tail_busy_i      (tail_busy),
      .handover_ok_i    (handover_ok),
      .handover_o       (handover),
      .guard_ready_i    (cg_ready && fg_ready_i),
      .level_valid_i    (cg_level_valid),
      .one_cand_i       (one_cand),
      .no_intra_check_i (no_intra_check),
      .no_merge_res_i   (no_merge_res),
      .ref_half_en_i    (ref_half_en),
      .ref_quarter_en_i (ref_quarter_en),
      .mrg_res_valid_i  (mrg_res_valid_i),
      .skip_done_i      (skip_done_i),
      .skip_azb_i       (skip_res_i.azb),
      .skip_usable_i    (skip_res_i.usable),
      .pu_next_i        (pu_next),
      .ref_best_valid_i (ref_best_valid_i),
      .ref_done_i       (ref_done),
      .ref_quarter_i    (ref_quarter_o),
      .eval_done_i      (eval_done),
      .early_skip_i     (early_skip),
      .skip_ok_i        (skip_ok),
      .cost_last_i      (cost_last),
      .decide_skip_i    (decide_skip),
      .decide_merge_i   (decide_merge),
      .decide_inter_i   (decide_inter),
      .fg_force_i       (fg_force_i),
      .inter_end_o      (inter_end),
      .cand_rows_ok_i   (cand_rows_ok),
      .cand_taken_i     (cand_taken),
      .cand_done_i      (cand_done_i),
      .copy_end_i       (copy_end),
      .luma_copy_i      (luma_copy),
      .ip_batch_i       (ip_batch),
      .ipred_cmd_ready_i(ipred_cmd_ready_i),
      .fme_fire_i       (fme_fire),
      .cmd_exists_i     (cmd_exists),
      .pred_idle_i      (pred_idle_i),
      .job_fire_i       (job_fire),
      .tu_gen_idle_i    (tu_gen_idle_i),
      .tu_idle_i        (tu_idle_i),
      .num_luma_tus_i   (num_luma_tus),
      .num_chroma_tus_i (num_chroma_tus),
      .done_valid_i     (done_valid_i),
      .done_tag_i       (done_tag_i),
      .done_keep_i      (done_keep_i),
      .choice_o         (choice),
      .choice_merge_o   (choice_merge),
      .ipu_o            (ipu),
      .fin_cmd_o        (fin_cmd),
      .fin_issued_o     (fin_issued),
      .fin_comp_o       (fin_comp),
      .fin_keep_o       (fin_keep),
      .fin_cb_o         (fin_cb),
      .fin_cr_o         (fin_cr)
  );

  // Engine commands and transform jobs of the current state
  alr_md_cmd u_cmd (
      .state_i         (state_q),
      .cu_i            (cu),
      .bit_depth_i     (cfg_i.bit_depth),
      .fme_room_i      (fme_room_i),
      .pred_idle_i     (pred_idle_i),
      .src_ready_i     (load_done_i),
      .store_free_i    (!tail_busy),
      .merge_list_i    (merge_list),
      .skip_idx_i      (skip_idx),
      .choice_i        (choice),
      .choice_merge_i  (choice_merge),
      .two_pus_i       (two_pus),
      .pu_box_i        (pu_box),
      .mv_i            (mv),
      .pu_idx_i        (pu_idx),
      .ref_mv_i        (ref_mv),
      .ref_quarter_i   (ref_quarter_o),
      .fin_cmd_i       (fin_cmd),
      .fin_comp_i      (fin_comp),
      .fin_issued_i    (fin_issued),
      .num_luma_tus_i  (num_luma_tus),
      .luma_tu_log2_i  (luma_tu_log2),
      .chroma_tu_log2_i(chroma_tu_log2),
      .intra_pu_log2_i (intra_pu_log2),
      .ip_x_i          (ip_x_o),
      .ip_y_i          (ip_y_o),
      .ipu_i           (ipu),
      .modes_i         (best_mode),
      .ip_batch_i      (ip_batch),
      .qp_luma_i       (qp_prime),
      .qp_chroma_i     (qpc_prime),
      .cmd_exists_o    (cmd_exists),
      .fme_cmd_valid_o (fme_cmd_valid_o),
      .fme_cmd_o       (fme_cmd_o),
      .fme_place_o     (fme_place_o),
      .job_valid_o     (job_valid_o),
      .job_o           (job_o)
  );

  // The next CU may start while this one's transforms run, unless it needs
  // what they decide: the QP of a new quantization group, or the top half of
  // the CTU complete for the copy
  logic [4:0] next_x;
  logic [4:0] next_y;
  logic [2:0] qg_log2;
  logic       next_starts_qg;
  logic       cu_starts_qg;

  assign next_x = cu_list_i[4'(cu_idx+5'd1)].x;
  assign next_y = cu_list_i[4'(cu_idx+5'd1)].y;
  assign qg_log2 = 3'd5 - 3'(cfg_i.qg_depth);
  assign next_starts_qg = ((next_x & 5'((1 << qg_log2) - 1)) == '0) &&
      ((next_y & 5'((1 << qg_log2) - 1)) == '0);
  assign cu_starts_qg = ((cu.x & 5'((1 << qg_log2) - 1)) == '0) &&
      ((cu.y & 5'((1 << qg_log2) - 1)) == '0);
  assign handover_ok = (cu_idx + 5'd1 < num_cu_i) && !next_starts_qg &&
      !(next_y[4] && !cu.y[4]) && (cu.intra_only || one_cand || cand_done_i);

  cu_snap_t live_snap;

  assign live_snap = '{
          idx: cu_idx[3:0],
          cu: cu,
          choice: choice,
          choice_merge: choice_merge,
          two_pus: two_pus,
          luma_split: luma_split,
          pu_box: pu_box,
          skip_idx: skip_idx,
          merge_list: merge_list,
          merge_flag: merge_flag,
          merge_idx: merge_idx,
          mvp_flag: mvp_flag,
          mvd: mvd,
          mv: mv,
          best_mode: best_mode,
          prev_flag: prev_flag,
          mpm_idx: mpm_idx,
          rem: rem,
          guard_level: cg_level
      };

  alr_md_tail u_tail (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .handover_i  (handover),
      .snap_i      (live_snap),
      .cbf_luma_i  (fin_keep),
      .cbf_cb_i    (fin_cb),
      .cbf_cr_i    (fin_cr),
      .tu_idle_i   (tu_idle_i),
      .done_valid_i(done_valid_i),
      .done_tag_i  (done_tag_i),
      .done_keep_i (done_keep_i),
      .busy_o      (tail_busy),
      .pending_o   (tail_pending),
      .retire_o    (tail_retire),
      .snap_o      (tail_snap),
      .cbf_luma_o  (tail_cbf_luma),
      .cbf_cb_o    (tail_cbf_cb),
      .cbf_cr_o    (tail_cbf_cr)
  );

  // Syntax record and 4x4 facts, of the CU under way or, while it retires,
  // of the CU in its tail
  cu_snap_t       rec_snap;
  logic     [3:0] rec_cbf_luma;
  logic     [3:0] rec_cbf_cb;
  logic     [3:0] rec_cbf_cr;

  assign rec_snap = tail_pending ? tail_snap : live_snap;
  assign rec_cbf_luma = tail_pending ? tail_cbf_luma : fin_keep;
  assign rec_cbf_cb = tail_pending ? tail_cbf_cb : fin_cb;
  assign rec_cbf_cr = tail_pending ? tail_cbf_cr : fin_cr;

  alr_md_record u_record (
      .cu_i            (rec_snap.cu),
      .choice_i        (rec_snap.choice),
      .choice_merge_i  (rec_snap.choice_merge),
      .two_pus_i       (rec_snap.two_pus),
      .luma_split_i    (rec_snap.luma_split),
      .pu_box_i        (rec_snap.pu_box),
      .skip_idx_i      (rec_snap.skip_idx),
      .merge_list_i    (rec_snap.merge_list),
      .merge_flag_i    (rec_snap.merge_flag),
      .merge_idx_i     (rec_snap.merge_idx),
      .mvp_flag_i      (rec_snap.mvp_flag),
      .mvd_i           (rec_snap.mvd),
      .mv_i            (rec_snap.mv),
      .best_mode_i     (rec_snap.best_mode),
      .prev_flag_i     (rec_snap.prev_flag),
      .mpm_idx_i       (rec_snap.mpm_idx),
      .rem_i           (rec_snap.rem),
      .cbf_luma_i      (rec_cbf_luma),
      .cbf_cb_i        (rec_cbf_cb),
      .cbf_cr_i        (rec_cbf_cr),
      .guard_level_i   (rec_snap.guard_level),
      .qp_delta_coded_i(qp_delta_coded_i),
      .qp_delta_i      (qp_delta_i),
      .qp_y_i          (qp_y_i),
      .any_residual_o  (has_residual_o),
      .syn_o           (syn_o),
      .info_o          (info_o),
      .info_mask_o     (info_mask_o)
  );

  // Records of serial CUs at their end, of a CU in its tail as it retires;
  // neighbour facts also at the handover, for the next CU's lists and MPMs
  assign syn_wr_o  = cu_done || tail_retire;
  assign syn_idx_o = rec_snap.idx;
  assign info_wr_o = cu_done || handover || tail_retire;

  // The guards open a CU only once the CU before it has retired, so they see
  // the CUs strictly one after another
  logic [4:0] open_idx_q;
  logic [4:0] open_idx;

  assign guard_cu_start_o = ((state_q == SCuStart) && !tail_busy) || tail_retire;
  assign open_idx = guard_cu_start_o ? cu_idx : open_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_idx_q <= '0;
    end else if (guard_cu_start_o) begin
      open_idx_q <= cu_idx;
    end
  end

  assign fg_final_o = decide_final && !tail_busy;

  // CTU start and end
  assign load_start_o = (state_q == SPrep);
  assign walk_start_o = (state_q == SPrep) || fg_rewalk_i;
  assign pic_x_o = pic_x;
  assign pic_y_o = pic_y;
  assign left_avail_o = (pic_x != '0);
  assign above_avail_o = (pic_y != '0);
  assign right_exists_o = (pic_x + PicDimW'(CtuSize)) < cfg_i.width;
  assign qp_frame_start_o = (state_q == SPrep) && token_i.frame_first;
  assign qp_cu_start_o = (state_q == SCuStart) && !tail_busy;
  assign qp_x_o = tail_pending ? tail_snap.cu.x : cu.x;
  assign qp_y_o = tail_pending ? tail_snap.cu.y : cu.y;
  assign qp_log2_o = tail_pending ? tail_snap.cu.log2_size : cu.log2_size;
  assign qp_target_o = rc_i.qg_qp[{cu.y[4], cu.x[4], cu.y[3], cu.x[3]}];
  assign qp_cu_end_o = cu_done || tail_retire;
  assign guard_ctu_start_o = (state_q == SPrep);
  assign cus_after_o = num_cu_i - open_idx - 5'd1;
  assign ctu_syn_wr_o = ctu_end_o;
  assign ctu_syn_o = '{
          split32: split32_i,
          split16: split16_i,
          num_cu: num_cu_i,
          bin_bound: guard_bound_i
      };
  assign ctu_end_o = (state_q == SCtuEnd) && !copy_busy_i;
  // The first CU of the bottom half releases the top half for the copy
  assign copy_top_o = (state_q == SCuStart) && cu.y[4];
  assign done_o = (state_q == SCtuWait) && !end_busy_i;
  assign ringb_release_o = done_o;

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, token_i, ime_i, rc_i, pred_stat_i, info_i, luma_tu_log2};

  `ALR_ASSERT(seq_done_pulse, done_o |=> !done_o)
  `ALR_ASSERT(seq_one_record, !(cu_done && tail_retire))
  // Every keep of a CU in its tail is made before the next CU offers a job
  `ALR_ASSERT(seq_no_job_in_tail, job_valid_o |-> !tail_busy)
  `ALR_ASSERT(
      seq_no_pred_in_tail,
      fme_cmd_valid_o && (fme_cmd_o.op inside {FmeOpPredLuma, FmeOpPredChroma}) |-> !tail_busy)
  `ALR_ASSERT(seq_ctu_end_no_tail, ctu_end_o |-> !tail_busy)
  // A CU that starts a quantization group needs the QpY of the CU before it
  `ALR_ASSERT(seq_qg_start_serial, (state_q == SCuStart) && tail_busy |-> !cu_starts_qg)
  `ALR_ASSERT(seq_skip_index, state_q == SSkipIssue |-> fin_cmd < 3'(alr_mrg_pkg::NumMergeCand))
  `ALR_ASSERT(
      seq_merge_index,
      (state_q == SMergePred) || (state_q == SFinPred && fme_cmd_valid_o && (choice == PredSkip || choice_merge)) |-> skip_idx < 3'(alr_mrg_pkg::NumMergeCand))
  // Handshakes restart after a soft reset, which drops any offer in flight
  `ALR_ASSERT(seq_fme_cmd_hold,
              fme_cmd_valid_o && !fme_cmd_ready_i && !clear_i |=> fme_cmd_valid_o || clear_i)
  `ALR_ASSERT(seq_fme_cmd_stable, fme_cmd_valid_o && !fme_cmd_ready_i && !clear_i |=> $stable
                                  (fme_cmd_o) || clear_i)
  `ALR_ASSERT(seq_job_hold, job_valid_o && !job_ready_i && !clear_i |=> job_valid_o || clear_i)
  `ALR_ASSERT(seq_job_stable, job_valid_o && !job_ready_i && !clear_i |=> $stable(job_o) || clear_i)

endmodule
