// S2 sequencer. It walks the CUs of the CTU in z-order and, for each one,
// runs the skip check, the searched vectors and the intra candidates through
// the shared engines, compares their RD costs, and then predicts and
// reconstructs the chosen mode, TU by TU, before it writes the CU's syntax
// record and neighbour facts. The CTU ends with the edge data, the copy into
// the reconstruction bank, the row-above line and the motion field.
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
    input  logic                     fg_force_i,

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
    input  logic             end_busy_i
);
  md_state_e               state_q;

  // CTU facts
  logic      [PicDimW-1:0] pic_x_q;
  logic      [PicDimW-1:0] pic_y_q;
  logic                    intra_only_q;
  logic      [        5:0] qbd;
  logic      [       15:0] ime_lambda;
  logic      [       23:0] md_lambda;

  assign qbd = 6'(6 * (32'(cfg_i.bit_depth) - 8));
  assign ime_lambda = rc_i.ime_lambda;
  assign md_lambda = rc_i.md_lambda;

  // Current CU
  logic [4:0] cu_idx_q;
  cu_desc_t cu;
  logic [5:0] cu_size;
  logic [5:0] q_index;
  logic signed [7:0] qp_prime;
  logic signed [7:0] qpc_prime;

  // The cycle guard's level drops N×N, two intra candidates and the refinement steps
  cu_desc_t cu_walk;
  logic cg_ready;
  logic cg_level_valid;
  logic [2:0] cg_level;
  logic [CycleW-1:0] cg_used;
  logic one_cand;
  logic no_intra_check;
  logic no_merge_res;
  logic azb_q;

  assign cu_walk = cu_list_i[cu_idx_q[3:0]];
  assign one_cand = (cg_level >= 3'(LevelOneCand));
  assign no_intra_check = !cu_walk.intra_only && (cg_level >= 3'(LevelNoIntraCheck));
  assign no_merge_res = (cg_level >= 3'(LevelNoMergeRes));

  always_comb begin
    cu = cu_walk;
    cu.nxn = cu_walk.nxn && (cg_level < 3'(LevelNoNxN));
  end
  assign cu_size   = 6'd1 << cu.log2_size;
  assign q_index   = 6'(qp_cu_i) + qbd;
  assign qp_prime  = 8'(qp_cu_i) + 8'(qbd);
  assign qpc_prime = 8'(chroma_qp(qp_cu_i)) + 8'(qbd);

  // Decision state of the CU
  mv_t   [      4:0]      merge_list_q;
  logic                   skip_ok_q;
  logic  [      2:0]      skip_idx_q;
  logic  [CostW-1:0]      j_skip_q;
  logic  [CostW-1:0]      j_merge_q;
  logic  [CostW-1:0]      j_inter_q;
  logic  [CostW-1:0]      j_intra_q;
  logic                   inter_ok_q;
  pred_e                  choice_q;
  logic                   choice_merge_q;
  logic  [      1:0]      pu_q;
  logic  [      1:0]      merge_flag_q;
  logic  [      1:0][2:0] merge_idx_q;
  logic  [      1:0]      mvp_flag_q;
  mv_t   [      1:0]      mvd_q;
  mv_t   [      1:0]      mv_q;
  logic  [RateW-1:0]      rate_q;
  logic  [DistW-1:0]      dist_q;

  // Intra decision state
  logic  [      1:0]      ipu_q;
  logic  [      2:0][5:0] mpm_q;
  logic  [      3:0][5:0] best_mode_q;
  logic  [      2:0][5:0] intra_cands;

  // A searched PU out of the window clears the inter choice
  logic                   inter_ok_now;

  assign inter_ok_now = inter_ok_q && !(pred_stat_valid_i && !pred_stat_i.in_window);

  // Final pass bookkeeping
  logic [2:0] fin_cmd_q;
  logic [3:0] fin_keep_q;
  logic [3:0] fin_cb_q;
  logic [3:0] fin_cr_q;
  logic [3:0] fin_issued_q;
  logic [1:0] fin_comp_q;

  // Geometry of the CU
  logic       two_pus;
  logic       luma_split;
  logic [2:0] luma_tu_log2;
  logic [2:0] chroma_tu_log2;
  logic [2:0] num_luma_tus;
  logic [2:0] num_chroma_tus;
  logic [2:0] intra_pu_log2;

  assign two_pus = (choice_q == PredInter) && !choice_merge_q && (cu.part != Part2Nx2N);
  assign luma_split = (choice_q == PredIntra) ? cu.nxn : two_pus;
  assign luma_tu_log2 = luma_split ? cu.log2_size - 3'd1 : cu.log2_size;
  assign num_luma_tus = luma_split ? 3'd4 : 3'd1;
  // Split 16x16 and 32x32 CUs have four chroma TUs; 8x8 CUs share one at the parent
  assign num_chroma_tus = (luma_split && cu.log2_size > 3'd3) ? 3'd4 : 3'd1;
  assign chroma_tu_log2 = (cu.log2_size == 3'd3) ? 3'd2 :
      (num_chroma_tus == 3'd4) ? cu.log2_size - 3'd2 : cu.log2_size - 3'd1;
  assign intra_pu_log2 = cu.nxn ? 3'd2 : cu.log2_size;

  // PU rectangles in the CTU
  rect_t pu_box[2];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      pu_box[p]   = pu_rect(two_pus ? cu.part : Part2Nx2N, cu_size, 1'(p));
      pu_box[p].x = pu_box[p].x + cu.x;
      pu_box[p].y = pu_box[p].y + cu.y;
    end
  end

  // Intra candidates of the PU being refined
  always_comb begin
    logic [3:0] i8;
    i8 = 4'(cu.node - 5'd5);
    intra_cands = '0;
    unique case (intra_pu_log2)
      3'd5: intra_cands = intra_i.cand32;
      3'd4: intra_cands = intra_i.cand16[cu.node[1:0]-2'd1];
      3'd3: intra_cands = intra_i.cand8[i8];
      default: intra_cands = intra_i.cand4[{i8, ipu_q}];
    endcase
  end

  // MPM list of the PU being refined
  logic [2:0][5:0] mpm_d;

  always_comb begin
    if (mode_a_i == mode_b_i) begin
      if (mode_a_i < 6'd2) begin
        mpm_d = {ModeVer, ModeDc, ModePlanar};
      end else begin
        mpm_d[0] = mode_a_i;
        mpm_d[1] = 6'd2 + 6'((32'(mode_a_i) + 29) % 32);
        mpm_d[2] = 6'd2 + 6'((32'(mode_a_i) - 2 + 1) % 32);
      end
    end else begin
      mpm_d[0] = mode_a_i;
      mpm_d[1] = mode_b_i;
      if (mode_a_i != ModePlanar && mode_b_i != ModePlanar) begin
        mpm_d[2] = ModePlanar;
      end else if (mode_a_i != ModeDc && mode_b_i != ModeDc) begin
        mpm_d[2] = ModeDc;
      end else begin
        mpm_d[2] = ModeVer;
      end
    end
  end

  function automatic logic [2:0] mode_bits(input logic [5:0] mode, input logic [2:0][5:0] mpm);
    if (mode == mpm[0]) begin
      return 3'd2;
    end else if (mode == mpm[1] || mode == mpm[2]) begin
      return 3'd3;
    end
    return 3'd6;
  endfunction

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

  // Cost unit: J = (D << 6) + md_lambda * R, two cycles
  logic [CostW-1:0] prod_q;
  logic [CostW-1:0] cost_q;
  logic [DistW-1:0] cost_dist_q;
  logic [      2:0] cost_step_q;

  // Evaluation results, gathered as the statistics come back

  logic             merge_pend_q;
  logic             intra_pend_q;
  logic [      2:0] inter_left_q;
  logic             merge_zero_q;
  logic [DistW-1:0] skip_d_q;
  logic [DistW-1:0] merge_d_q;
  logic [RateW-1:0] merge_r_q;
  logic [DistW-1:0] inter_d_q;
  logic [RateW-1:0] inter_r_q;
  logic [DistW-1:0] intra_d_q;
  logic [RateW-1:0] intra_r_q;

  always_ff @(posedge clk_i) begin
    prod_q <= CostW'(md_lambda) * CostW'(rate_q);
    cost_dist_q <= dist_q;
    cost_q <= (CostW'(cost_dist_q) << 6) + prod_q;
  end

  // Bit estimate of one luma TU
  function automatic logic [RateW-1:0] coef_bits(input logic cbf, input logic [10:0] num_nz,
                                                 input logic [19:0] abs_sum);
    return cbf ? RateW'(5) + (RateW'(num_nz) << 1) + RateW'(abs_sum) : RateW'(1);
  endfunction

  // Lists and vector of the PU being refined and coded
  mv_t  [NumMergeCand-1:0] pu_merge_q;
  mv_t  [             1:0] pu_amvp_q;
  logic [NumMergeCand-1:0] pu_merge_block_q;
  logic [             1:0] pu_amvp_block_q;
  mv_t                     pu_mv_q;
  logic                    ref_quarter_q;
  logic                    ref_done_q;
  logic                    ref_half_en;
  logic                    ref_quarter_en;
  mv_t                     ime_mv;

  assign ime_mv = ime_i.pu_mv[cu.node][pu_q[0]];
  assign ref_merge_o = pu_merge_q;
  assign ref_amvp_o = pu_amvp_q;
  assign ref_merge_block_o = pu_merge_block_q;
  assign ref_amvp_block_o = pu_amvp_block_q;
  assign ref_quarter_o = ref_quarter_q;

  // Coding of the final vector
  pu_code_t final_code;
  mv_t      final_pred;

  assign final_code = pu_code(pu_mv_q, pu_merge_q, pu_amvp_q, pu_merge_block_q, pu_amvp_block_q);
  assign final_pred = pu_amvp_q[final_code.mvp_flag];

  // Merge request of the PU being decided
  always_comb begin
    mrg_req_o.pic_x = pic_x_q;
    mrg_req_o.pic_y = pic_y_q;
    mrg_req_o.x = pu_rect_o.x;
    mrg_req_o.y = pu_rect_o.y;
    mrg_req_o.w = pu_rect_o.w;
    mrg_req_o.h = pu_rect_o.h;
    mrg_req_o.part = (state_q == SMrgReq) ? Part2Nx2N : cu.part;
    mrg_req_o.part_idx = (state_q == SMrgReq) ? 1'b0 : pu_q[0];
    mrg_req_o.width = cfg_i.width;
    mrg_req_o.height = cfg_i.height;
    mrg_req_o.tmvp = cfg_i.tmvp_en && (cfg_i.slice_type == SliceP);
    mrg_req_o.nbr = pu_nbr_i;
    mrg_req_o.col = info_i.col;
  end

  assign pu_rect_o = (state_q == SMrgReq || state_q == SMrgWait) ?
      '{x: cu.x, y: cu.y, w: cu_size, h: cu_size}
      : pu_box[pu_q[0]];
  assign pu0_valid_o = (pu_q == 2'd1);
  assign pu0_rect_o = pu_box[0];
  assign pu0_mv_o = mv_q[0];
  assign cu_x_o = cu.x;
  assign cu_y_o = cu.y;
  assign cu_log2_o = cu.log2_size;
  assign cur_modes_o = best_mode_q;
  assign ip_x_o = cu.x + (cu.nxn ? {2'b0, ipu_q[0], 2'b0} : 5'd0);
  assign ip_y_o = cu.y + (cu.nxn ? {2'b0, ipu_q[1], 2'b0} : 5'd0);

  assign skip_cfg_o.ime_lambda = ime_lambda;
  assign skip_cfg_o.azb_limit = 24'(AzbThr[q_index]) << (2 * (cu.log2_size - 3'd3));

  // Luma of intra PUs up to 8x8 comes from the kept candidate prediction
  logic luma_copy;
  logic copy_beat_q;
  logic copy_last;

  assign luma_copy = (intra_pu_log2 <= 3'd3) && !one_cand;
  assign copy_last = (intra_pu_log2 == 3'd3);
  assign copy_valid_o = (state_q == SFinIpCopy) || (state_q == SIntraCopy);
  assign copy_beat_o = {4'd0, copy_beat_q};
  assign copy_place_o = '{
          comp: CompY,
          x: ip_x_o,
          y: ip_y_o,
          log2_w: intra_pu_log2,
          h: 6'd1 << intra_pu_log2
      };

  // Intra TUs that do not depend on each other are predicted in one batch
  logic ip_batch;
  logic chroma_pre_q;

  assign ip_batch = !cu.nxn || (fin_comp_q != 2'd0);

  // Intra block being predicted: candidate refinement, final luma or chroma
  logic        ip_chroma;
  comp_e       ip_comp;
  logic  [4:0] ip_bx;
  logic  [4:0] ip_by;
  logic  [2:0] ip_log2;
  logic  [5:0] ip_mode;

  always_comb begin
    ip_chroma = (state_q inside {SFinIpNbr, SFinIpCmd, SFinIpWait, SFinIpTq, SFinIpDone}) &&
        (fin_comp_q != 2'd0);
    ip_comp = !ip_chroma ? CompY : (fin_comp_q == 2'd1) ? CompCb : CompCr;
    ip_bx = ip_chroma ? (cu.x >> 1) : ip_x_o;
    ip_by = ip_chroma ? (cu.y >> 1) : ip_y_o;
    ip_log2 = ip_chroma ? chroma_tu_log2 : intra_pu_log2;
    ip_mode = ip_chroma ? best_mode_q[0] : best_mode_q[ipu_q];
  end

  assign nb_comp_o = ip_comp;
  assign nb_x_o = ip_bx;
  assign nb_y_o = ip_by;
  assign nb_log2_o = ip_log2;
  assign ipred_comp_o = ip_comp;
  assign ipred_log2_o = ip_log2;
  assign ipred_mode_o = ip_mode;
  assign ipred_cmd_valid_o = ((state_q == SIntraPred) && !luma_copy) || (state_q == SFinIpCmd);
  assign ip_push_o = ipred_cmd_valid_o && ipred_cmd_ready_i;
  assign ip_place_o = '{
          comp: ip_comp,
          x: ip_bx,
          y: ip_by,
          log2_w: ip_log2,
          h: 6'd1 << ip_log2
      };

  // Candidates of the PU being refined
  logic cand_rows_ok;

  assign cand_rows_ok = (6'(ip_y_o) + (6'd1 << intra_pu_log2)) <= luma_rows_i;
  assign cand_start_o = (state_q == SCandNbr) && cand_rows_ok && !one_cand;
  assign cand_modes_o = intra_cands;
  assign cand_mpm_o   = mpm_d;
  assign cand_log2_o  = intra_pu_log2;

  // The CU is finished once its candidates and transform jobs are all back
  logic cu_done;

  assign cu_done = (state_q == SCuWait) && (cu.intra_only || one_cand || cand_done_i) && tu_idle_i;

  // Mode of the PU once its candidates are compared, or candidate 0 alone
  logic       cand_taken;
  logic [5:0] cand_mode;

  assign cand_taken = (state_q == SCandRun) && (cand_done_i || one_cand);
  assign cand_mode  = one_cand ? intra_cands[0] : cand_best_i;

  alr_md_cguard u_cguard (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .start_i      (walk_start_o),
      .cu_list_i    (cu_list_i),
      .num_cu_i     (num_cu_i),
      .cu_start_i   (state_q == SCuStart),
      .cu_idx_i     (cu_idx_q[3:0]),
      .cu_end_i     (cu_done),
      .cu_azb_i     (azb_q),
      .ready_o      (cg_ready),
      .level_valid_o(cg_level_valid),
      .level_o      (cg_level),
      .used_o       (cg_used)
  );

  assign ref_half_en = (cg_level < 3'(LevelNoHalf));
  assign ref_quarter_en = (cg_level < 3'(LevelNoQuarter));

  // Engine commands and transform jobs of the current state
  logic fme_fire;
  logic job_fire;
  logic cmd_exists;

  alr_md_cmd u_cmd (
      .state_i         (state_q),
      .cu_i            (cu),
      .bit_depth_i     (cfg_i.bit_depth),
      .fme_room_i      (fme_room_i),
      .pred_idle_i     (pred_idle_i),
      .src_ready_i     (load_done_i),
      .merge_list_i    (merge_list_q),
      .skip_idx_i      (skip_idx_q),
      .choice_i        (choice_q),
      .choice_merge_i  (choice_merge_q),
      .two_pus_i       (two_pus),
      .pu_box_i        ({pu_box[1], pu_box[0]}),
      .mv_i            (mv_q),
      .pu_idx_i        (pu_q[0]),
      .ref_mv_i        (pu_mv_q),
      .ref_quarter_i   (ref_quarter_q),
      .fin_cmd_i       (fin_cmd_q),
      .fin_comp_i      (fin_comp_q),
      .fin_issued_i    (fin_issued_q),
      .num_luma_tus_i  (num_luma_tus),
      .luma_tu_log2_i  (luma_tu_log2),
      .chroma_tu_log2_i(chroma_tu_log2),
      .intra_pu_log2_i (intra_pu_log2),
      .ip_x_i          (ip_x_o),
      .ip_y_i          (ip_y_o),
      .ipu_i           (ipu_q),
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

  assign fme_push_o = fme_cmd_valid_o && fme_cmd_ready_i;
  assign fme_fire   = fme_push_o;
  assign job_fire   = job_valid_o && job_ready_i;

  // MPM fields are kept per intra PU as they are decided
  logic [3:0]      prev_flag_q;
  logic [3:0][1:0] mpm_idx_q;
  logic [3:0][4:0] rem_q;

  function automatic logic [4:0] rem_mode(input logic [5:0] mode, input logic [2:0][5:0] mpm);
    logic [5:0] r;
    r = mode;
    for (int i = 0; i < 3; i++) begin
      if (mpm[i] < mode) begin
        r = r - 6'd1;
      end
    end
    return r[4:0];
  endfunction

  // Syntax record and 4x4 facts of the finished CU
  logic any_residual;

  alr_md_record u_record (
      .cu_i            (cu),
      .choice_i        (choice_q),
      .choice_merge_i  (choice_merge_q),
      .two_pus_i       (two_pus),
      .luma_split_i    (luma_split),
      .pu_box_i        ({pu_box[1], pu_box[0]}),
      .skip_idx_i      (skip_idx_q),
      .merge_list_i    (merge_list_q),
      .merge_flag_i    (merge_flag_q),
      .merge_idx_i     (merge_idx_q),
      .mvp_flag_i      (mvp_flag_q),
      .mvd_i           (mvd_q),
      .mv_i            (mv_q),
      .best_mode_i     (best_mode_q),
      .prev_flag_i     (prev_flag_q),
      .mpm_idx_i       (mpm_idx_q),
      .rem_i           (rem_q),
      .cbf_luma_i      (fin_keep_q),
      .cbf_cb_i        (fin_cb_q),
      .cbf_cr_i        (fin_cr_q),
      .guard_level_i   (cg_level),
      .qp_delta_coded_i(qp_delta_coded_i),
      .qp_delta_i      (qp_delta_i),
      .qp_y_i          (qp_y_i),
      .any_residual_o  (any_residual),
      .syn_o           (syn_o),
      .info_o          (info_o),
      .info_mask_o     (info_mask_o)
  );

  assign has_residual_o = any_residual;

  // Sequencer
  logic [15:0] cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SIdle;
      pic_x_q <= '0;
      pic_y_q <= '0;
      intra_only_q <= 1'b0;
      cu_idx_q <= '0;
      merge_list_q <= '0;
      skip_ok_q <= 1'b0;
      skip_idx_q <= '0;
      j_skip_q <= CostMax;
      j_merge_q <= CostMax;
      j_inter_q <= CostMax;
      j_intra_q <= CostMax;
      inter_ok_q <= 1'b0;
      choice_q <= PredIntra;
      choice_merge_q <= 1'b0;
      pu_q <= '0;
      merge_flag_q <= '0;
      merge_idx_q <= '0;
      mvp_flag_q <= '0;
      mvd_q <= '0;
      mv_q <= '0;
      rate_q <= '0;
      dist_q <= '0;
      ipu_q <= '0;
      mpm_q <= '0;
      best_mode_q <= '0;
      fin_cmd_q <= '0;
      fin_keep_q <= '0;
      fin_cb_q <= '0;
      fin_cr_q <= '0;
      fin_issued_q <= '0;
      fin_comp_q <= '0;
      cost_step_q <= '0;
      merge_pend_q <= 1'b0;
      intra_pend_q <= 1'b0;
      inter_left_q <= '0;
      merge_zero_q <= 1'b0;
      skip_d_q <= '0;
      merge_d_q <= '0;
      merge_r_q <= '0;
      inter_d_q <= '0;
      inter_r_q <= '0;
      intra_d_q <= '0;
      intra_r_q <= '0;
      prev_flag_q <= '0;
      mpm_idx_q <= '0;
      rem_q <= '0;
      cycles_q <= '0;
      copy_beat_q <= 1'b0;
      chroma_pre_q <= 1'b0;
      pu_merge_q <= '0;
      pu_amvp_q <= '0;
      pu_merge_block_q <= '0;
      pu_amvp_block_q <= '0;
      pu_mv_q <= '0;
      ref_quarter_q <= 1'b0;
      ref_done_q <= 1'b0;
      azb_q <= 1'b0;
    end else if (clear_i) begin
      state_q <= SIdle;
      ref_done_q <= 1'b0;
    end else begin
      cycles_q <= cycles_q + 16'd1;
      unique case (state_q)
        SIdle: begin
          if (slot_start_i && token_i.valid) begin
            pic_x_q <= PicDimW'(token_i.ctu_x) << CtuLog2;
            pic_y_q <= PicDimW'(token_i.ctu_y) << CtuLog2;
            intra_only_q <= (cfg_i.slice_type == SliceI) || info_i.in_refresh_band;
            cycles_q <= '0;
            state_q <= SPrep;
          end
        end
        SPrep: begin
          state_q <= SWalk;
        end
        SWalk: begin
          // The source keeps loading while the first CU starts; transform
          // jobs wait for all of it and candidates for their own rows
          if (line_done_i && cg_ready) begin
            cu_idx_q <= '0;
            state_q  <= (num_cu_i == '0) ? SCtuEnd : SCuStart;
          end
        end
        SCuStart: begin
          skip_ok_q <= 1'b0;
          j_skip_q <= CostMax;
          j_merge_q <= CostMax;
          j_inter_q <= CostMax;
          j_intra_q <= CostMax;
          inter_ok_q <= 1'b0;
          choice_merge_q <= 1'b0;
          choice_q <= cu.intra_only ? PredIntra : PredInter;
          pu_q <= '0;
          ipu_q <= '0;
          merge_flag_q <= '0;
          merge_idx_q <= '0;
          mvp_flag_q <= '0;
          mvd_q <= '0;
          mv_q <= '0;
          best_mode_q <= {4{ModeDc}};
          prev_flag_q <= '0;
          mpm_idx_q <= '0;
          rem_q <= '0;
          fin_keep_q <= '0;
          fin_cb_q <= '0;
          fin_cr_q <= '0;
          merge_pend_q <= 1'b0;
          intra_pend_q <= 1'b0;
          inter_left_q <= '0;
          merge_zero_q <= 1'b0;
          skip_d_q <= '0;
          merge_d_q <= '0;
          merge_r_q <= '0;
          inter_d_q <= '0;
          intra_d_q <= '0;
          fin_cmd_q <= '0;
          azb_q <= 1'b0;
          state_q <= SCuLevel;
        end
        SCuLevel: begin
          if (cg_level_valid) begin
            state_q <= SCandNbr;
          end
        end

        // Merge list of the CU and skip candidates
        SMrgReq: begin
          state_q <= SMrgWait;
        end
        SMrgWait: begin
          if (mrg_res_valid_i) begin
            merge_list_q <= mrg_res_i.merge;
            fin_cmd_q <= '0;
            state_q <= SSkipIssue;
          end
        end
        SSkipIssue: begin
          if (fme_fire) begin
            fin_cmd_q <= fin_cmd_q + 3'd1;
            if (fin_cmd_q == 3'(NumMergeCand - 1)) begin
              state_q <= SSkipWait;
            end
          end
        end
        SSkipWait: begin
          if (skip_done_i) begin
            skip_ok_q  <= skip_res_i.usable;
            skip_idx_q <= skip_res_i.best;
            if (skip_res_i.azb) begin
              azb_q <= 1'b1;
              choice_q <= PredSkip;
              fin_cmd_q <= '0;
              fin_comp_q <= '0;
              state_q <= SFinPred;
            end else if (skip_res_i.usable && !no_merge_res) begin
              state_q <= SMergePred;
            end else begin
              state_q <= SCandRun;
            end
          end
        end
        SMergePred: begin
          if (fme_fire) begin
            fin_issued_q <= '0;
            state_q <= SMergeTq;
          end
        end
        // The residual passes of merge, intra and the searched vectors do not
        // wait for their statistics: each moves on once its beats have been
        // read from the store, and the costs are formed when all are back.
        SMergeTq: begin
          if (job_fire) begin
            fin_issued_q <= 4'd1;
            merge_pend_q <= 1'b1;
          end
          if (fin_issued_q != '0 && tu_gen_idle_i) begin
            state_q <= SCandRun;
          end
        end

        // Searched vectors, PU by PU
        SPuReq: begin
          state_q <= SPuWait;
        end
        SPuWait: begin
          if (mrg_res_valid_i) begin
            pu_merge_q <= mrg_res_i.merge;
            pu_amvp_q <= mrg_res_i.amvp;
            pu_merge_block_q <= mrg_res_i.merge_block;
            pu_amvp_block_q <= mrg_res_i.amvp_block;
            pu_mv_q <= ime_mv;
            ref_quarter_q <= 1'b0;
            state_q <= ref_half_en ? SRefIssue : SPuFix;
          end
        end

        // Half step around the IME vector, then quarter step around its best point
        SRefIssue: begin
          if (fme_fire) begin
            state_q <= SRefWait;
          end
        end
        SRefWait: begin
          if (ref_best_valid_i) begin
            pu_mv_q <= ref_best_mv_i;
            ref_done_q <= 1'b1;
          end
          // The command's own result must leave the router before the next one
          if ((ref_best_valid_i || ref_done_q) && pred_idle_i) begin
            ref_done_q <= 1'b0;
            if (!ref_quarter_q && ref_quarter_en) begin
              ref_quarter_q <= 1'b1;
              state_q <= SRefIssue;
            end else begin
              state_q <= SPuFix;
            end
          end
        end

        SPuFix: begin
          mv_q[pu_q[0]] <= pu_mv_q;
          merge_flag_q[pu_q[0]] <= final_code.merge;
          merge_idx_q[pu_q[0]] <= final_code.merge_idx;
          mvp_flag_q[pu_q[0]] <= final_code.mvp_flag;
          if (!final_code.merge) begin
            mvd_q[pu_q[0]].x <= pu_mv_q.x - final_pred.x;
            mvd_q[pu_q[0]].y <= pu_mv_q.y - final_pred.y;
          end
          inter_r_q <= ((pu_q == '0) ? RateW'(3) + RateW'(part_bits(
              cu.part, cu.log2_size, cfg_i.amp_en
          )) : inter_r_q) + RateW'(final_code.rate);
          if (pu_q == '0 && two_pus) begin
            pu_q <= 2'd1;
            state_q <= SPuReq;
          end else begin
            pu_q <= '0;
            fin_cmd_q <= '0;
            inter_ok_q <= 1'b1;
            state_q <= SInterPred;
          end
        end
        SInterPred: begin
          if (pred_stat_valid_i && !pred_stat_i.in_window) begin
            inter_ok_q <= 1'b0;
          end
          if ((fme_fire || !cmd_exists) && !fin_cmd_q[2]) begin
            fin_cmd_q <= fin_cmd_q + 3'd1;
          end
          if (fin_cmd_q == 3'd4 && pred_idle_i) begin
            fin_issued_q <= '0;
            inter_left_q <= num_luma_tus;
            state_q <= SInterTq;
            // Without the merge residual there is no cost to compare, so the
            // searched vectors skip their residual pass and the rule decides
            if (no_merge_res) begin
              j_skip_q  <= (skip_ok_q && !inter_ok_now) ? '0 : CostMax;
              j_merge_q <= CostMax;
              j_inter_q <= inter_ok_now ? '0 : CostMax;
              j_intra_q <= CostMax;
              // One cycle in the cost states, so the frame-bit guard has
              // registered the rate of this choice before SDecide reads it
              cost_step_q <= 3'd7;
              state_q   <= SDecideCost;
            end
          end
        end
        SInterTq: begin
          if (job_fire) begin
            fin_issued_q <= fin_issued_q + 4'd1;
          end
          if (fin_issued_q == 4'(num_luma_tus) && tu_gen_idle_i) begin
            state_q <= SEvalWait;
          end
        end
        SEvalWait: begin
          if (!merge_pend_q && !intra_pend_q && inter_left_q == '0) begin
            if (skip_ok_q && merge_zero_q) begin
              choice_q <= PredSkip;
              fin_cmd_q <= '0;
              fin_comp_q <= '0;
              state_q <= SFinPred;
            end else begin
              cost_step_q <= '0;
              state_q <= SDecideCost;
            end
          end
        end
        SDecideCost: begin
          // Four pairs through the cost unit, each result three cycles later
          cost_step_q <= cost_step_q + 3'd1;
          unique case (cost_step_q)
            3'd0: begin
              dist_q <= skip_d_q;
              rate_q <= RateW'(merge_idx_bits(skip_idx_q)) + RateW'(1);
            end
            3'd1: begin
              dist_q <= merge_d_q;
              rate_q <= merge_r_q;
            end
            3'd2: begin
              dist_q <= inter_d_q;
              rate_q <= inter_r_q;
            end
            3'd3: begin
              dist_q   <= intra_d_q;
              rate_q   <= intra_r_q;
              j_skip_q <= skip_ok_q ? cost_q : CostMax;
            end
            3'd4: j_merge_q <= skip_ok_q ? cost_q : CostMax;
            3'd5: j_inter_q <= inter_ok_q ? cost_q : CostMax;
            3'd6: j_intra_q <= no_intra_check ? CostMax : cost_q;
            default: state_q <= SDecide;
          endcase
        end

        // Intra candidates of one PU; in P pictures they run beside the inter work
        SCandNbr: begin
          if (cand_rows_ok) begin
            mpm_q   <= mpm_d;
            state_q <= cu.intra_only ? SCandRun : SMrgReq;
          end
        end
        SCandRun: begin
          if (cand_taken) begin
            best_mode_q[ipu_q] <= cand_mode;
            if (cu.intra_only && ipu_q == '0) begin
              // Intra-only CUs predict their chroma once the mode of PU 0 is known,
              // ahead of the luma TUs
              chroma_pre_q <= 1'b1;
              fin_comp_q <= 2'd1;
              state_q <= SFinIpNbr;
            end else if (cu.intra_only) begin
              fin_comp_q <= '0;
              fin_issued_q <= '0;
              state_q <= SFinIpCopy;
            end else if (no_intra_check) begin
              state_q <= SPuReq;
              intra_r_q <= RateW'(3) + RateW'(cu.log2_size == 3'd3) + RateW'(mode_bits(
                  cand_mode, mpm_q
              ));
              if (skip_ok_q && !merge_pend_q && merge_zero_q) begin
                choice_q <= PredSkip;
                fin_cmd_q <= '0;
                fin_comp_q <= '0;
                state_q <= SFinPred;
              end
            end else begin
              state_q <= SIntraPred;
            end
          end
        end
        SIntraCopy: begin
          copy_beat_q <= copy_beat_q + 1'b1;
          if (copy_beat_q == copy_last) begin
            copy_beat_q <= 1'b0;
            state_q <= SIntraTq;
            fin_issued_q <= '0;
            intra_r_q <= RateW'(3) + RateW'(cu.log2_size == 3'd3) + RateW'(mode_bits(
                best_mode_q[0], mpm_q
            ));
          end
        end
        SIntraPred: begin
          if (luma_copy) begin
            state_q <= SIntraCopy;
          end else if (ipred_cmd_ready_i) begin
            state_q <= SIntraTq;
            fin_issued_q <= '0;
            intra_r_q <= RateW'(3) + RateW'(cu.log2_size == 3'd3) + RateW'(mode_bits(
                best_mode_q[0], mpm_q
            ));
          end
        end
        SIntraTq: begin
          if (job_fire) begin
            fin_issued_q <= 4'd1;
            intra_pend_q <= 1'b1;
          end
          if (fin_issued_q != '0 && tu_gen_idle_i) begin
            if (skip_ok_q && !merge_pend_q && merge_zero_q) begin
              choice_q <= PredSkip;
              fin_cmd_q <= '0;
              fin_comp_q <= '0;
              state_q <= SFinPred;
            end else begin
              state_q <= SPuReq;
            end
          end
        end
        SDecide: begin
          fin_cmd_q  <= '0;
          fin_comp_q <= '0;
          if (fg_force_i) begin
            // Frame-bit guard: skip with m*, else intra without residual
            choice_q <= skip_ok_q ? PredSkip : PredIntra;
            ipu_q <= '0;
            state_q <= skip_ok_q ? SFinPred : SFinIpNbr;
          end else if (skip_ok_q && j_skip_q <= j_merge_q && j_skip_q <= j_inter_q &&
              j_skip_q <= j_intra_q) begin
            choice_q <= PredSkip;
            state_q  <= SFinPred;
          end else if (skip_ok_q && j_merge_q <= j_inter_q && j_merge_q <= j_intra_q) begin
            choice_q <= PredInter;
            choice_merge_q <= 1'b1;
            state_q <= SFinPred;
          end else if (j_inter_q <= j_intra_q && j_inter_q != CostMax) begin
            // The searched vectors were predicted last, so their luma is in place
            choice_q <= PredInter;
            fin_comp_q <= 2'd1;
            state_q <= SFinPred;
          end else begin
            choice_q <= PredIntra;
            ipu_q <= '0;
            state_q <= SFinIpNbr;
          end
        end

        // Final pass of skip and inter CUs: luma then chroma prediction
        SFinPred: begin
          if (fme_fire || !cmd_exists) begin
            fin_cmd_q <= fin_cmd_q + 3'd1;
            if (fin_cmd_q == 3'd3) begin
              fin_cmd_q <= '0;
              if (fin_comp_q == 2'd0) begin
                fin_comp_q <= 2'd1;
              end else begin
                state_q <= SFinPredWait;
              end
            end
          end
        end
        SFinPredWait: begin
          if (pred_idle_i) begin
            fin_comp_q <= '0;
            fin_issued_q <= '0;
            state_q <= (choice_q == PredSkip) ? SCuWait : SFinTq;
          end
        end
        SFinTq: begin
          // Luma TUs, then the Cb TUs and the Cr TUs, each in z-order
          if (job_fire) begin
            if (fin_issued_q + 4'd1 < 4'((fin_comp_q == 2'd0) ? num_luma_tus : num_chroma_tus))
            begin
              fin_issued_q <= fin_issued_q + 4'd1;
            end else if (fin_comp_q != 2'd2) begin
              fin_comp_q   <= fin_comp_q + 2'd1;
              fin_issued_q <= '0;
            end else begin
              state_q <= SFinTqWait;
            end
          end
        end
        SFinTqWait: begin
          if (tu_idle_i) begin
            state_q <= SCuWait;
          end
        end

        // Final pass of intra CUs. N×N luma TUs go one at a time, because each
        // predicts from the last; the other TUs of the CU are predicted back to
        // back and then quantized together.
        SFinIpNbr: begin
          // The luma copy shares the store port with chroma predictions still in flight
          if (fin_comp_q != 2'd0 || !luma_copy) begin
            state_q <= SFinIpCmd;
          end else if (pred_idle_i) begin
            state_q <= SFinIpCopy;
          end
        end
        SFinIpCopy: begin
          // A 4x4 N×N TU is copied and sent to the transform in the same cycle
          if (ip_batch) begin
            copy_beat_q <= copy_beat_q + 1'b1;
            if (copy_beat_q == copy_last) begin
              copy_beat_q <= 1'b0;
              if (cu.intra_only) begin
                fin_issued_q <= '0;
                state_q <= SFinIpTq;
              end else begin
                fin_comp_q <= fin_comp_q + 2'd1;
                state_q <= SFinIpNbr;
              end
            end
          end else if (job_fire) begin
            state_q <= SFinIpDone;
          end
        end
        SFinIpCmd: begin
          if (ipred_cmd_ready_i) begin
            if (chroma_pre_q) begin
              fin_comp_q <= (fin_comp_q == 2'd1) ? 2'd2 : 2'd0;
              chroma_pre_q <= (fin_comp_q == 2'd1);
              fin_issued_q <= (fin_comp_q == 2'd2 && cu.nxn) ? 4'd1 : 4'd0;
              state_q <= (fin_comp_q == 2'd1) ? SFinIpNbr : cu.nxn ? SChromaJobs : SFinIpNbr;
            end else if (ip_batch && fin_comp_q != 2'd2 && !cu.intra_only) begin
              fin_comp_q <= fin_comp_q + 2'd1;
              state_q <= SFinIpNbr;
            end else begin
              state_q <= SFinIpWait;
            end
          end
        end
        SFinIpWait: begin
          if (pred_idle_i) begin
            fin_issued_q <= '0;
            state_q <= SFinIpTq;
          end
        end
        SChromaJobs: begin
          if (job_fire) begin
            fin_issued_q <= (fin_issued_q == 4'd1) ? 4'd2 : 4'd0;
            state_q <= (fin_issued_q == 4'd1) ? SChromaJobs : SFinIpCopy;
          end
        end
        SFinIpTq: begin
          if (job_fire) begin
            if (ip_batch && fin_issued_q != 4'd2) begin
              fin_issued_q <= fin_issued_q + 4'd1;
            end else begin
              state_q <= SFinIpDone;
            end
          end
        end
        SFinIpDone: begin
          // An N×N luma TU is complete with its last reconstruction beat, so
          // the next PU starts on that pulse rather than on the idle engine
          if (tu_idle_i || (!ip_batch && ipu_q != 2'd3 && done_valid_i &&
                            done_tag_i == {2'b0, ipu_q})) begin
            if (ip_batch || ipu_q == 2'd3) begin
              fin_comp_q <= '0;
              state_q <= SCuWait;
            end else begin
              ipu_q   <= ipu_q + 2'd1;
              state_q <= SCandNbr;
            end
          end
        end

        // Candidates of an early skip are still in flight; let them finish
        SCuWait: begin
          if (cu_done) begin
            if (cu_idx_q + 5'd1 == num_cu_i) begin
              state_q <= SCtuEnd;
            end else begin
              cu_idx_q <= cu_idx_q + 5'd1;
              state_q  <= SCuStart;
            end
          end
        end
        SCtuEnd: begin
          if (!copy_busy_i) begin
            state_q <= SCtuWait;
          end
        end
        default: begin
          if (!end_busy_i) begin
            state_q <= SIdle;
          end
        end
      endcase

      // Results that arrive while other states run
      if (stat_valid_i && !stat_job_i.final_pass) begin
        if (stat_job_i.tag == TagMerge) begin
          merge_pend_q <= 1'b0;
          merge_zero_q <= !stat_i.cbf || stat_i.pzb;
          skip_d_q <= DistW'(stat_sse_i);
          merge_d_q <= stat_i.distortion;
          merge_r_q <= RateW'(5) + RateW'(merge_idx_bits(
              skip_idx_q
          )) + coef_bits(
              stat_i.cbf, stat_i.num_nz, stat_i.abs_sum
          );
        end else if (stat_job_i.tag == TagIntra) begin
          intra_pend_q <= 1'b0;
          intra_d_q <= stat_i.distortion;
          intra_r_q <= intra_r_q + coef_bits(stat_i.cbf, stat_i.num_nz, stat_i.abs_sum);
        end else begin
          inter_left_q <= inter_left_q - 3'd1;
          inter_d_q <= inter_d_q + stat_i.distortion;
          inter_r_q <= inter_r_q + coef_bits(stat_i.cbf, stat_i.num_nz, stat_i.abs_sum);
        end
      end
      if (done_valid_i) begin
        unique case (done_tag_i[3:2])
          TagCompCb: fin_cb_q[done_tag_i[1:0]] <= done_keep_i;
          TagCompCr: fin_cr_q[done_tag_i[1:0]] <= done_keep_i;
          default:   fin_keep_q[done_tag_i[1:0]] <= done_keep_i;
        endcase
      end
      // MPM coding of the refined mode, fixed with the mode
      if (cand_taken) begin
        prev_flag_q[ipu_q] <= (cand_mode == mpm_q[0]) || (cand_mode == mpm_q[1]) ||
            (cand_mode == mpm_q[2]);
        mpm_idx_q[ipu_q] <= (cand_mode == mpm_q[0]) ? 2'd0 : (cand_mode == mpm_q[1]) ? 2'd1 : 2'd2;
        rem_q[ipu_q] <= rem_mode(cand_mode, mpm_q);
      end
    end
  end

  // Rate of the choice that the costs make, for the frame-bit guard
  always_comb begin
    if (skip_ok_q && j_skip_q <= j_merge_q && j_skip_q <= j_inter_q && j_skip_q <= j_intra_q) begin
      fg_rate_o = RateW'(merge_idx_bits(skip_idx_q)) + RateW'(1);
    end else if (skip_ok_q && j_merge_q <= j_inter_q && j_merge_q <= j_intra_q) begin
      fg_rate_o = merge_r_q;
    end else if (j_inter_q <= j_intra_q && j_inter_q != CostMax) begin
      fg_rate_o = inter_r_q;
    end else begin
      fg_rate_o = intra_r_q;
    end
  end

  assign fg_final_o = (state_q == SFinPred) || (state_q == SFinIpNbr);

  // Merge requests go out from the request states
  assign mrg_req_valid_o = (state_q == SMrgReq) || (state_q == SPuReq);
  assign skip_start_o = (state_q == SMrgWait) && mrg_res_valid_i;

  // CTU start and end
  assign load_start_o = (state_q == SPrep);
  assign walk_start_o = (state_q == SPrep);
  assign intra_only_o = intra_only_q;
  assign pic_x_o = pic_x_q;
  assign pic_y_o = pic_y_q;
  assign left_avail_o = (pic_x_q != '0);
  assign above_avail_o = (pic_y_q != '0);
  assign right_exists_o = (pic_x_q + PicDimW'(CtuSize)) < cfg_i.width;
  assign qp_frame_start_o = (state_q == SPrep) && token_i.frame_first;
  assign qp_cu_start_o = (state_q == SCuStart);
  assign qp_target_o = rc_i.qg_qp[{cu.y[4], cu.x[4], cu.y[3], cu.x[3]}];
  assign qp_cu_end_o = cu_done;
  assign guard_ctu_start_o = (state_q == SPrep);
  assign guard_cu_start_o = (state_q == SCuStart);
  assign cus_after_o = num_cu_i - cu_idx_q - 5'd1;
  assign syn_wr_o = cu_done;
  assign syn_idx_o = cu_idx_q[3:0];
  assign info_wr_o = cu_done;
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

  // Cycles of every CU and of the CTU in S2 against their charges
`ifndef SYNTHESIS
  logic [15:0] cu_begin_q;
  logic [CycleW-1:0] cu_used_q;
  logic cu_done_q;
  logic [3:0] cu_done_idx_q;
  logic [15:0] cu_cycles_q;
  logic [2:0] cu_done_log2_q;
  part_mode_e cu_done_part_q;
  logic cu_done_intra_q;
  logic cu_done_nxn_q;
  pred_e cu_done_choice_q;

  always_ff @(posedge clk_i) begin
    cu_done_q <= cu_done && rst_ni;
    if (state_q == SCuStart) begin
      cu_begin_q <= cycles_q;
    end
    if (cu_done) begin
      cu_done_idx_q <= cu_idx_q[3:0];
      cu_done_log2_q <= cu.log2_size;
      cu_done_part_q <= cu.part;
      cu_done_intra_q <= cu.intra_only;
      cu_done_nxn_q <= cu.nxn;
      cu_done_choice_q <= choice_q;
      cu_cycles_q <= cycles_q - cu_begin_q + 16'd1;
    end
    // The charge of a CU is in cg_used the cycle after it ends
    if (cu_done_q && rst_ni) begin
      if ($test$plusargs("md_cycles")) begin
        $display(
            "md_cu ctu %0d cu %0d size %0d part %0d intra %0d nxn %0d choice %0d level %0d cycles %0d charged %0d",
            token_i.ctu_idx, cu_done_idx_q, cu_done_log2_q, cu_done_part_q, cu_done_intra_q,
            cu_done_nxn_q, cu_done_choice_q, cg_level, cu_cycles_q, cg_used - cu_used_q);
      end
      cu_used_q <= cg_used;
    end
    if (state_q == SWalk) begin
      cu_used_q <= cg_used;
    end
    if (done_o && $test$plusargs("md_cycles")) begin
      $display("md_cycles ctu %0d cycles %0d charged %0d", token_i.ctu_idx, cycles_q, cg_used);
    end
  end

  // Cycles spent in each sequencer state over the CTU
  localparam int unsigned NumStates = 64;
  int unsigned state_cycles_q[NumStates];

  function automatic string state_name(input logic [5:0] state);
    md_state_e named;
    named = md_state_e'(state);
    return named.name();
  endfunction

  always_ff @(posedge clk_i) begin
    for (int state = 0; state < NumStates; state++) begin
      if (state_q == SPrep) begin
        state_cycles_q[state] <= 0;
      end else if (state == int'(state_q)) begin
        state_cycles_q[state] <= state_cycles_q[state] + 1;
      end
    end
    if (done_o && $test$plusargs("md_states")) begin
      for (int state = 0; state < NumStates; state++) begin
        if (state_cycles_q[state] != 0) begin
          $display("md_states ctu %0d %s %0d", token_i.ctu_idx, state_name(6'(state)),
                   state_cycles_q[state]);
        end
      end
    end
  end

  // The final charge U bounds the CTU
  `ALR_ASSERT(seq_cycles_within_charge, done_o |-> 32'(cycles_q) <= 32'(cg_used))
`endif

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, token_i, ime_i, intra_i, rc_i, pred_stat_i, info_i, stat_job_i, luma_tu_log2};

  `ALR_ASSERT(seq_known_state, !$isunknown(state_q))
  `ALR_ASSERT(seq_done_pulse, done_o |=> !done_o)
  // Handshakes restart after a soft reset, which drops any offer in flight
  `ALR_ASSERT(seq_fme_cmd_hold,
              fme_cmd_valid_o && !fme_cmd_ready_i && !clear_i |=> fme_cmd_valid_o || clear_i)
  `ALR_ASSERT(seq_fme_cmd_stable, fme_cmd_valid_o && !fme_cmd_ready_i && !clear_i |=> $stable
                                  (fme_cmd_o) || clear_i)
  `ALR_ASSERT(seq_ipred_cmd_hold,
              ipred_cmd_valid_o && !ipred_cmd_ready_i && !clear_i |=> ipred_cmd_valid_o || clear_i)
  `ALR_ASSERT(seq_ipred_cmd_stable, ipred_cmd_valid_o && !ipred_cmd_ready_i && !clear_i |=> $stable
                                    (ipred_mode_o) || clear_i)
  `ALR_ASSERT(seq_job_hold, job_valid_o && !job_ready_i && !clear_i |=> job_valid_o || clear_i)
  `ALR_ASSERT(seq_job_stable, job_valid_o && !job_ready_i && !clear_i |=> $stable(job_o) || clear_i)
  `ALR_ASSERT(seq_slot_while_busy, slot_start_i && token_i.valid |-> state_q == SIdle)

endmodule
