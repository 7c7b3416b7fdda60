// Mode decision, stage S2. The sequencer takes the CUs of the CTU in z-order
// through merge, skip, inter and intra evaluation on the shared engines, then
// reconstructs the chosen mode into the working store. At the end of the CTU
// the store is copied into the reconstruction bank for alr_lf, and the
// syntax, levels, edge data, row-above line and motion field are complete.
`include "alr_assert.svh"

module alr_md
  import alr_pkg::*;
  import alr_md_pkg::*;
  import alr_mrg_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  alr_pkg::frame_cfg_t cfg_i,
    input  logic                slot_start_i,
    input  alr_pkg::token_vec_t tokens_i,
    output logic                done_o,

    // Search results of the CTU in S1, banked by its token
    input alr_pkg::ctu_info_t  info_s2_i,
    input logic                ime_res_valid_i,
    input alr_pkg::ime_res_t   ime_res_i,
    input logic                intra_res_valid_i,
    input alr_pkg::intra_res_t intra_res_i,
    input logic                rc_res_valid_i,
    input alr_pkg::rc_res_t    rc_res_i,

    // Source of the CTU in S2
    output logic              src_rd_valid_o,
    output alr_pkg::src_rd_t  src_rd_o,
    input  logic              src_data_valid_i,
    input  alr_pkg::pix_row_t src_data_i,
    output logic              ringb_release_o,

    // Interpolation and SATD engine
    output logic                 fme_cmd_valid_o,
    input  logic                 fme_cmd_ready_i,
    output alr_pkg::fme_cmd_t    fme_cmd_o,
    input  logic                 fme_pred_valid_i,
    input  alr_pkg::pred_beat_t  fme_pred_i,
    input  logic                 fme_pred_last_i,
    input  logic                 fme_stat_valid_i,
    input  alr_pkg::fme_stat_t   fme_stat_i,
    input  logic                 fme_refine_valid_i,
    input  alr_pkg::fme_refine_t fme_refine_i,

    // Intra prediction engine
    output logic                ipred_cmd_valid_o,
    input  logic                ipred_cmd_ready_i,
    output alr_pkg::ipred_cmd_t ipred_cmd_o,
    input  logic                ipred_beat_valid_i,
    input  alr_pkg::pred_beat_t ipred_beat_i,
    input  logic                ipred_beat_last_i,

    // Transform engine
    output logic                 tqf_cmd_valid_o,
    input  logic                 tqf_cmd_ready_i,
    output alr_pkg::tq_cmd_t     tqf_cmd_o,
    output logic                 tqf_in_valid_o,
    input  logic                 tqf_in_ready_i,
    output alr_pkg::resid_beat_t tqf_in_o,
    output logic                 tqf_in_last_o,
    input  logic                 tqf_out_valid_i,
    input  alr_pkg::coef_beat_t  tqf_out_i,
    input  logic                 tqf_out_last_i,
    input  logic                 tqf_stat_valid_i,
    input  alr_pkg::tq_stat_t    tqf_stat_i,
    output logic                 tqi_cmd_valid_o,
    input  logic                 tqi_cmd_ready_i,
    output alr_pkg::tq_cmd_t     tqi_cmd_o,
    output logic                 tqi_in_valid_o,
    input  logic                 tqi_in_ready_i,
    output alr_pkg::coef_beat_t  tqi_in_o,
    output logic                 tqi_in_last_o,
    output logic                 tqi_release_valid_o,
    input  logic                 tqi_release_ready_i,
    input  logic                 tqi_out_valid_i,
    input  alr_pkg::coef_beat_t  tqi_out_i,
    input  logic                 tqi_out_last_i,

    // Syntax and coefficients for alr_cabac
    input  logic                                      syn_rd_valid_i,
    input  logic              [                  1:0] syn_rd_bank_i,
    input  logic              [                  3:0] syn_rd_idx_i,
    output alr_pkg::cu_syn_t                          syn_rd_cu_o,
    output alr_pkg::ctu_syn_t [alr_pkg::SynBanks-1:0] ctu_syn_o,
    input  logic                                      coef_rd_valid_i,
    input  alr_pkg::coef_rd_t                         coef_rd_i,
    output alr_pkg::coef_sb_t                         coef_rd_data_o,

    // Reconstruction and edge data for alr_lf
    input  logic                                       rec_rd_valid_i,
    input  alr_pkg::rec_rd_t                           rec_rd_i,
    output alr_pkg::pix_row_t                          rec_rd_data_o,
    output alr_pkg::dbk_edge_t [alr_pkg::RecBanks-1:0] dbk_edge_o,

    // Frame-bit guard verdict of each CTU for alr_rc
    output logic ctu_forced_valid_o,
    output logic ctu_forced_o,

    // Motion field writes
    output logic                  mv_wr_req_valid_o,
    input  logic                  mv_wr_req_ready_i,
    output alr_pkg::mem_wr_req_t  mv_wr_req_o,
    output logic                  mv_wr_beat_valid_o,
    input  logic                  mv_wr_beat_ready_i,
    output alr_pkg::mem_wr_beat_t mv_wr_beat_o,
    input  logic                  mv_wr_resp_valid_i,
    input  logic                  mv_wr_resp_err_i,

    // Merge lists and skip check of alr_mrg
    output logic                   mrg_req_valid_o,
    output alr_mrg_pkg::mrg_req_t  mrg_req_o,
    input  logic                   mrg_res_valid_i,
    input  alr_mrg_pkg::mrg_res_t  mrg_res_i,
    output logic                   mrg_skip_start_o,
    output alr_mrg_pkg::skip_cfg_t mrg_skip_cfg_o,
    output logic                   mrg_skip_stat_valid_o,
    output alr_pkg::fme_stat_t     mrg_skip_stat_o,
    input  logic                   mrg_skip_done_i,
    input  alr_mrg_pkg::skip_res_t mrg_skip_res_i
);

  // Reset release
  logic rst_n;

  alr_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );


  // Search results of S1, banked
  ime_res_t   ime;
  intra_res_t intra;
  rc_res_t    rc;

  alr_md_sres u_sres (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .wr_bank_i    (tokens_i[1].sres_bank),
      .ime_valid_i  (ime_res_valid_i),
      .ime_i        (ime_res_i),
      .intra_valid_i(intra_res_valid_i),
      .intra_i      (intra_res_i),
      .rc_valid_i   (rc_res_valid_i),
      .rc_i         (rc_res_i),
      .rd_bank_i    (tokens_i[2].sres_bank),
      .ime_o        (ime),
      .intra_o      (intra),
      .rc_o         (rc)
  );

  // Sequencer wiring
  logic                                                                        copy_valid;
  blk_place_t                                                                  copy_place;
  logic               [                          4:0]                          copy_beat;
  pred_beat_t         [                          1:0]                          cand_pred;
  logic               [                  PicDimW-1:0]                          pic_x;
  logic               [                  PicDimW-1:0]                          pic_y;
  logic                                                                        left_avail;
  logic                                                                        above_avail;
  logic                                                                        right_exists;
  logic                                                                        load_start;
  logic                                                                        load_done;
  logic                                                                        line_done;
  logic                                                                        walk_start;
  logic                                                                        intra_only;
  cu_desc_t           [             MaxCusPerCtu-1:0]                          cu_list;
  logic               [                          4:0]                          num_cu;
  logic                                                                        split32;
  logic               [                          3:0]                          split16;
  logic               [                          4:0]                          cu_x;
  logic               [                          4:0]                          cu_y;
  logic               [                          2:0]                          cu_log2;
  logic                                                                        pu0_valid;
  rect_t                                                                       pu0_rect;
  mv_t                                                                         pu0_mv;
  logic               [                          3:0][                    5:0] cur_modes;
  rect_t                                                                       pu_box;
  nbr_mv_t            [                          4:0]                          pu_nbr;
  logic               [                          4:0]                          ip_x;
  logic               [                          4:0]                          ip_y;
  logic               [                          5:0]                          mode_a;
  logic               [                          5:0]                          mode_b;
  logic                                                                        fme_room;
  logic                                                                        fme_push;
  blk_place_t                                                                  fme_place;
  logic                                                                        pred_idle;
  logic                                                                        satd_stat_valid;
  logic                                                                        pred_stat_valid;
  fme_stat_t                                                                   fme_result;
  comp_e                                                                       ipred_comp;
  logic               [                          2:0]                          ipred_log2;
  logic               [                          5:0]                          ipred_mode;
  logic                                                                        ip_push;
  blk_place_t                                                                  ip_place;
  comp_e                                                                       nb_comp;
  logic               [                          4:0]                          nb_x;
  logic               [                          4:0]                          nb_y;
  logic               [                          2:0]                          nb_log2;
  logic               [              IntraNbrLen-1:0]                          nb_avail;
  logic               [              IntraNbrLen-1:0][               PixW-1:0] nb_pix;
  logic               [                          4:0]                          sd_x;
  logic               [                          4:0]                          sd_y;
  logic                                                                        sd_4x4;
  alr_fme_pkg::blk8_t                                                          sd_src;
  logic                                                                        satd_valid;
  logic               [       alr_fme_pkg::SatdW-1:0]                          satd;
  logic               [                          3:0][alr_fme_pkg::Satd4W-1:0] satd4;
  logic               [                          1:0]                          satd_tag;
  logic                                                                        cand_start;
  logic               [                          2:0][                    5:0] cand_modes;
  logic               [                          2:0][                    5:0] cand_mpm;
  logic               [                          2:0]                          cand_log2;
  logic                                                                        cand_done;
  logic               [                          5:0]                          cand_best;
  logic                                                                        cand_busy;
  logic                                                                        cand_cmd_valid;
  logic               [                          5:0]                          cand_cmd_mode;
  logic                                                                        cand_beat_valid;
  logic                                                                        seq_ipred_valid;
  logic               [                          5:0]                          seq_ipred_mode;
  logic                                                                        seq_ip_push;
  logic                                                                        satd_in_valid;
  logic                                                                        satd_in_4x4;
  logic               [                          1:0]                          satd_in_tag;
  alr_fme_pkg::blk8_t                                                          satd_src;
  alr_fme_pkg::blk8_t                                                          satd_pred;
  logic                                                                        job_valid;
  logic                                                                        job_ready;
  tu_job_t                                                                     job;
  logic                                                                        tu_idle;
  logic                                                                        tu_gen_idle;
  logic                                                                        stat_valid;
  tu_job_t                                                                     stat_job;
  tq_stat_t                                                                    stat;
  logic               [                         31:0]                          stat_sse;
  logic                                                                        tu_done_valid;
  logic               [                          3:0]                          tu_done_tag;
  logic                                                                        tu_done_keep;
  logic                                                                        qp_frame_start;
  logic               [                          4:0]                          qp_x;
  logic               [                          4:0]                          qp_y_pos;
  logic               [                          2:0]                          qp_log2;
  logic                                                                        qp_cu_start;
  logic signed        [                          6:0]                          qp_target;
  logic signed        [                          6:0]                          qp_cu;
  logic                                                                        qp_cu_end;
  logic                                                                        has_residual;
  logic                                                                        qp_delta_coded;
  logic signed        [                          6:0]                          qp_delta;
  logic signed        [                          6:0]                          qp_y;
  logic signed        [                         15:0][                    6:0] qp_map;
  logic                                                                        guard_ctu_start;
  logic                                                                        guard_cu_start;
  logic               [                          4:0]                          cus_after;
  logic               [                   GuardW-1:0]                          guard_bound;
  logic                                                                        syn_wr;
  logic               [                          3:0]                          syn_idx;
  cu_syn_t                                                                     syn_rec;
  cu_syn_t                                                                     syn_seq;
  logic                                                                        fg_final;
  logic               [                    RateW-1:0]                          fg_rate;
  logic                                                                        fg_force;
  logic                                                                        fg_intra;
  logic                                                                        fg_ready;
  logic                                                                        fg_rewalk;
  logic                                                                        fg_whole;
  logic                                                                        fg_cu_forced;
  logic                                                                        fg_ctu_forced;
  logic                                                                        ctu_syn_wr;
  ctu_syn_t                                                                    ctu_syn;
  logic                                                                        info_wr;
  blk_info_t          [                         63:0]                          info_wr_data;
  logic               [                         63:0]                          info_mask;
  blk_info_t          [                         63:0]                          info;
  line_info_t         [                          7:0]                          left_info;
  line_info_t         [                          9:0]                          above_info;
  logic                                                                        ctu_end;
  logic                                                                        end_busy;
  logic                                                                        end_port_wait;
  logic                                                                        copy_top;
  logic               [                          5:0]                          luma_rows;
  logic                                                                        copy_busy;

  // Fractional refinement choice
  mv_t                [alr_mrg_pkg::NumMergeCand-1:0]                          ref_merge;
  mv_t                [                          1:0]                          ref_amvp;
  logic               [alr_mrg_pkg::NumMergeCand-1:0]                          ref_merge_block;
  logic               [                          1:0]                          ref_amvp_block;
  logic                                                                        ref_quarter;
  logic                                                                        ref_best_valid;
  mv_t                                                                         ref_best_mv;

  alr_md_refine u_refine (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .clear_i       (clear_i),
      .ime_lambda_i  (rc.ime_lambda),
      .merge_i       (ref_merge),
      .amvp_i        (ref_amvp),
      .merge_block_i (ref_merge_block),
      .amvp_block_i  (ref_amvp_block),
      .quarter_step_i(ref_quarter),
      .refine_valid_i(fme_refine_valid_i),
      .refine_i      (fme_refine_i),
      .best_valid_o  (ref_best_valid),
      .best_mv_o     (ref_best_mv)
  );

  alr_md_seq u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .clear_i          (clear_i),
      .cfg_i            (cfg_i),
      .slot_start_i     (slot_start_i),
      .token_i          (tokens_i[2]),
      .info_i           (info_s2_i),
      .ime_i            (ime),
      .intra_i          (intra),
      .rc_i             (rc),
      .done_o           (done_o),
      .ringb_release_o  (ringb_release_o),
      .pic_x_o          (pic_x),
      .pic_y_o          (pic_y),
      .left_avail_o     (left_avail),
      .above_avail_o    (above_avail),
      .right_exists_o   (right_exists),
      .load_start_o     (load_start),
      .load_done_i      (load_done),
      .luma_rows_i      (luma_rows),
      .line_done_i      (line_done),
      .walk_start_o     (walk_start),
      .intra_only_o     (intra_only),
      .cu_list_i        (cu_list),
      .num_cu_i         (num_cu),
      .split32_i        (split32),
      .split16_i        (split16),
      .cu_x_o           (cu_x),
      .cu_y_o           (cu_y),
      .cu_log2_o        (cu_log2),
      .pu0_valid_o      (pu0_valid),
      .pu0_rect_o       (pu0_rect),
      .pu0_mv_o         (pu0_mv),
      .cur_modes_o      (cur_modes),
      .pu_rect_o        (pu_box),
      .pu_nbr_i         (pu_nbr),
      .ip_x_o           (ip_x),
      .ip_y_o           (ip_y),
      .mode_a_i         (mode_a),
      .mode_b_i         (mode_b),
      .mrg_req_valid_o  (mrg_req_valid_o),
      .mrg_req_o        (mrg_req_o),
      .mrg_res_valid_i  (mrg_res_valid_i),
      .mrg_res_i        (mrg_res_i),
      .skip_start_o     (mrg_skip_start_o),
      .skip_cfg_o       (mrg_skip_cfg_o),
      .skip_done_i      (mrg_skip_done_i),
      .skip_res_i       (mrg_skip_res_i),
      .ref_merge_o      (ref_merge),
      .ref_amvp_o       (ref_amvp),
      .ref_merge_block_o(ref_merge_block),
      .ref_amvp_block_o (ref_amvp_block),
      .ref_quarter_o    (ref_quarter),
      .ref_best_valid_i (ref_best_valid),
      .ref_best_mv_i    (ref_best_mv),
      .fme_cmd_valid_o  (fme_cmd_valid_o),
      .fme_cmd_ready_i  (fme_cmd_ready_i),
      .fme_cmd_o        (fme_cmd_o),
      .fme_room_i       (fme_room),
      .fme_push_o       (fme_push),
      .fme_place_o      (fme_place),
      .pred_idle_i      (pred_idle),
      .pred_stat_valid_i(pred_stat_valid),
      .pred_stat_i      (fme_result),
      .ipred_cmd_valid_o(seq_ipred_valid),
      .ipred_cmd_ready_i(ipred_cmd_ready_i),
      .ipred_comp_o     (ipred_comp),
      .ipred_log2_o     (ipred_log2),
      .ipred_mode_o     (seq_ipred_mode),
      .ip_push_o        (seq_ip_push),
      .ip_place_o       (ip_place),
      .nb_comp_o        (nb_comp),
      .nb_x_o           (nb_x),
      .nb_y_o           (nb_y),
      .nb_log2_o        (nb_log2),
      .cand_start_o     (cand_start),
      .cand_modes_o     (cand_modes),
      .cand_mpm_o       (cand_mpm),
      .cand_log2_o      (cand_log2),
      .cand_done_i      (cand_done),
      .cand_best_i      (cand_best),
      .copy_valid_o     (copy_valid),
      .copy_place_o     (copy_place),
      .copy_beat_o      (copy_beat),
      .job_valid_o      (job_valid),
      .job_ready_i      (job_ready),
      .job_o            (job),
      .tu_idle_i        (tu_idle),
      .tu_gen_idle_i    (tu_gen_idle),
      .stat_valid_i     (stat_valid),
      .stat_job_i       (stat_job),
      .stat_i           (stat),
      .stat_sse_i       (stat_sse),
      .done_valid_i     (tu_done_valid),
      .done_tag_i       (tu_done_tag),
      .done_keep_i      (tu_done_keep),
      .qp_frame_start_o (qp_frame_start),
      .qp_cu_start_o    (qp_cu_start),
      .qp_x_o           (qp_x),
      .qp_y_o           (qp_y_pos),
      .qp_log2_o        (qp_log2),
      .qp_target_o      (qp_target),
      .qp_cu_i          (qp_cu),
      .qp_cu_end_o      (qp_cu_end),
      .has_residual_o   (has_residual),
      .qp_delta_coded_i (qp_delta_coded),
      .qp_delta_i       (qp_delta),
      .qp_y_i           (qp_y),
      .guard_ctu_start_o(guard_ctu_start),
      .guard_cu_start_o (guard_cu_start),
      .cus_after_o      (cus_after),
      .guard_bound_i    (guard_bound),
      .fg_final_o       (fg_final),
      .fg_rate_o        (fg_rate),
      .fg_intra_o       (fg_intra),
      .fg_force_i       (fg_force),
      .fg_ready_i       (fg_ready),
      .fg_cu_forced_i   (fg_cu_forced),
      .fg_rewalk_i      (fg_rewalk),
      .syn_wr_o         (syn_wr),
      .syn_idx_o        (syn_idx),
      .syn_o            (syn_seq),
      .ctu_syn_wr_o     (ctu_syn_wr),
      .ctu_syn_o        (ctu_syn),
      .info_wr_o        (info_wr),
      .info_o           (info_wr_data),
      .info_mask_o      (info_mask),
      .copy_top_o       (copy_top),
      .copy_busy_i      (copy_busy),
      .ctu_end_o        (ctu_end),
      .end_busy_i       (end_busy),
      .end_port_wait_i  (end_port_wait)
  );

  // A CTU forced whole keeps S1's PartMode and N×N bit for each CU of the
  // inferred split, because the cycle guard charges them as if S1 had chosen it
  alr_md_walk u_walk (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .start_i        (walk_start),
      .intra_only_i   (intra_only),
      .pic_x_i        (pic_x),
      .pic_y_i        (pic_y),
      .width_i        (cfg_i.width),
      .height_i       (cfg_i.height),
      .ime_split32_i  (ime.split32 && !fg_whole),
      .ime_split16_i  (fg_whole ? '0 : ime.split16),
      .ime_part_i     (ime.part),
      .intra_split32_i(intra.split32 && !fg_whole),
      .intra_split16_i(fg_whole ? '0 : intra.split16),
      .intra_nxn_i    (intra.nxn),
      .cu_o           (cu_list),
      .num_cu_o       (num_cu),
      .split32_o      (split32),
      .split16_o      (split16)
  );

  // Working store, row-above line and neighbour facts
  coef_beat_t cand_copy_data;

  always_comb begin
    for (int i = 0; i < CtuSize; i++) begin
      cand_copy_data[i] = CoefW'(cand_pred[copy_beat[0]][i]);
    end
  end

  logic       [64:0][PixW-1:0]           above_y;
  logic       [ 1:0][    32:0][PixW-1:0] above_c;
  logic                                  store_wr_valid;
  logic                                  store_wr_add;
  blk_place_t                            store_wr_place;
  logic       [ 4:0]                     store_wr_beat;
  coef_beat_t                            store_wr_data;
  logic                                  pred_wr_valid;
  blk_place_t                            pred_wr_place;
  logic       [ 4:0]                     pred_wr_beat;
  coef_beat_t                            pred_wr_data;
  logic                                  rw_valid;
  blk_place_t                            rw_place;
  logic       [ 4:0]                     rw_beat;
  coef_beat_t                            rw_data;
  blk_place_t                            tu_next_place;
  logic       [ 4:0]                     tu_next_beat;
  blk_place_t                            tu_place;
  logic       [ 4:0]                     tu_beat;
  pred_beat_t                            tu_src;
  pred_beat_t                            tu_pred;
  logic       [ 5:0]                     copy_row;
  pix_row_t                              copy_data;

  assign store_wr_valid = pred_wr_valid || rw_valid || copy_valid;
  assign store_wr_add   = rw_valid;
  assign store_wr_place = rw_valid ? rw_place : copy_valid ? copy_place : pred_wr_place;
  assign store_wr_beat  = rw_valid ? rw_beat : copy_valid ? copy_beat : pred_wr_beat;
  assign store_wr_data  = rw_valid ? rw_data : copy_valid ? cand_copy_data : pred_wr_data;

  alr_md_store u_store (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .clear_i         (clear_i),
      .load_start_i    (load_start),
      .src_bank_i      (tokens_i[2].src_bank),
      .src_rd_valid_o  (src_rd_valid_o),
      .src_rd_o        (src_rd_o),
      .src_data_valid_i(src_data_valid_i),
      .src_data_i      (src_data_i),
      .load_done_o     (load_done),
      .luma_rows_o     (luma_rows),
      .pic_x_i         (pic_x),
      .pic_y_i         (pic_y),
      .width_i         (cfg_i.width),
      .height_i        (cfg_i.height),
      .left_avail_i    (left_avail),
      .above_avail_i   (above_avail),
      .bit_depth_i     (cfg_i.bit_depth),
      .above_y_i       (above_y),
      .above_c_i       (above_c),
      .wr_valid_i      (store_wr_valid),
      .wr_add_i        (store_wr_add),
      .wr_place_i      (store_wr_place),
      .wr_beat_i       (store_wr_beat),
      .wr_data_i       (store_wr_data),
      .tu_next_place_i (tu_next_place),
      .tu_next_beat_i  (tu_next_beat),
      .tu_place_i      (tu_place),
      .tu_beat_i       (tu_beat),
      .tu_src_o        (tu_src),
      .tu_pred_o       (tu_pred),
      .sd_x_i          (sd_x),
      .sd_y_i          (sd_y),
      .sd_4x4_i        (sd_4x4),
      .sd_src_o        (sd_src),
      .nb_comp_i       (nb_comp),
      .nb_x_i          (nb_x),
      .nb_y_i          (nb_y),
      .nb_log2_i       (nb_log2),
      .nb_avail_o      (nb_avail),
      .nb_pix_o        (nb_pix),
      .row_idx_i       (copy_row),
      .row_o           (copy_data)
  );

  // Bottom lines are caught while the CTU is copied out
  pix_row_t                       bottom_y_q;
  logic     [1:0][15:0][PixW-1:0] bottom_c_q;
  logic                           copy_busy_q;
  logic                           line_wr;

  always_ff @(posedge clk_i) begin
    if (copy_busy && copy_row == 6'd31) begin
      bottom_y_q <= copy_data;
    end
    if (copy_busy && copy_row == 6'd47) begin
      bottom_c_q[0] <= copy_data[15:0];
    end
    if (copy_busy && copy_row == 6'd63) begin
      bottom_c_q[1] <= copy_data[15:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      copy_busy_q <= 1'b0;
    end else begin
      copy_busy_q <= copy_busy;
    end
  end

  assign line_wr = copy_busy_q && !copy_busy;

  line_info_t [7:0] bottom_info;
  line_info_t [3:0] mv_corners;

  always_comb begin
    for (int c = 0; c < 8; c++) begin
      bottom_info[c] = '{inter: info[56+c].inter, nz: info[56+c].nz, mv: info[56+c].mv};
    end
    for (int k = 0; k < 4; k++) begin
      mv_corners[k] = '{
          inter: info[(k/2)*32+(k%2)*4].inter,
          nz: 1'b0,
          mv: info[(k/2)*32+(k%2)*4].mv
      };
    end
  end

  alr_md_line u_line (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .clear_i       (clear_i),
      .rd_start_i    (load_start),
      .ctu_x_i       (tokens_i[2].ctu_x),
      .right_exists_i(right_exists),
      .rd_done_o     (line_done),
      .above_y_o     (above_y),
      .above_c_o     (above_c),
      .above_info_o  (above_info),
      .wr_i          (line_wr),
      .bottom_y_i    (bottom_y_q),
      .bottom_c_i    (bottom_c_q),
      .bottom_info_i (bottom_info)
  );

  alr_md_nbr u_nbr (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .ctu_start_i  (load_start),
      .pic_x_i      (pic_x),
      .pic_y_i      (pic_y),
      .width_i      (cfg_i.width),
      .height_i     (cfg_i.height),
      .left_avail_i (left_avail),
      .above_avail_i(above_avail),
      .above_i      (above_info),
      .cu_x_i       (cu_x),
      .cu_y_i       (cu_y),
      .cu_log2_i    (cu_log2),
      .pu0_valid_i  (pu0_valid),
      .pu0_rect_i   (pu0_rect),
      .pu0_mv_i     (pu0_mv),
      .cur_modes_i  (cur_modes),
      .pu_rect_i    (pu_box),
      .pu_nbr_o     (pu_nbr),
      .ip_x_i       (ip_x),
      .ip_y_i       (ip_y),
      .mode_a_o     (mode_a),
      .mode_b_o     (mode_b),
      .wr_i         (info_wr),
      .wr_info_i    (info_wr_data),
      .wr_mask_i    (info_mask),
      .info_o       (info),
      .left_o       (left_info)
  );

  // Engine results and prediction placement
  alr_md_pred u_pred (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .clear_i           (clear_i),
      .fme_push_i        (fme_push),
      .fme_op_i          (fme_cmd_o.op),
      .fme_place_i       (fme_place),
      .fme_room_o        (fme_room),
      .ip_push_i         (ip_push),
      .ip_satd_only_i    (cand_cmd_valid),
      .ip_place_i        (ip_place),
      .idle_o            (pred_idle),
      .fme_pred_valid_i  (fme_pred_valid_i),
      .fme_pred_i        (fme_pred_i),
      .fme_pred_last_i   (fme_pred_last_i),
      .fme_stat_valid_i  (fme_stat_valid_i),
      .fme_stat_i        (fme_stat_i),
      .ipred_beat_valid_i(ipred_beat_valid_i),
      .ipred_beat_i      (ipred_beat_i),
      .ipred_beat_last_i (ipred_beat_last_i),
      .cand_beat_valid_o (cand_beat_valid),
      .satd_valid_o      (satd_stat_valid),
      .pred_stat_valid_o (pred_stat_valid),
      .stat_o            (fme_result),
      .wr_valid_o        (pred_wr_valid),
      .wr_place_o        (pred_wr_place),
      .wr_beat_o         (pred_wr_beat),
      .wr_data_o         (pred_wr_data)
  );

  assign mrg_skip_stat_valid_o = satd_stat_valid;
  assign mrg_skip_stat_o = fme_result;

  assign ipred_cmd_o.comp = ipred_comp;
  assign ipred_cmd_o.log2_size = ipred_log2;
  assign ipred_cmd_o.mode = ipred_mode;
  assign ipred_cmd_o.bit_depth = cfg_i.bit_depth;
  assign ipred_cmd_o.no_right_edge = 1'b0;
  assign ipred_cmd_o.avail = nb_avail;
  assign ipred_cmd_o.nbr = nb_pix;

  // Intra candidates: commands from the refinement block or the sequencer
  assign ipred_cmd_valid_o = cand_cmd_valid || seq_ipred_valid;
  assign ipred_mode = cand_cmd_valid ? cand_cmd_mode : seq_ipred_mode;
  assign ip_push = (cand_cmd_valid || seq_ipred_valid) && ipred_cmd_ready_i;

  alr_md_icand u_icand (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .start_i     (cand_start),
      .x_i         (ip_x),
      .y_i         (ip_y),
      .log2_i      (cand_log2),
      .cands_i     (cand_modes),
      .mpm_i       (cand_mpm),
      .ime_lambda_i(rc.ime_lambda),
      .busy_o      (cand_busy),
      .done_o      (cand_done),
      .best_o      (cand_best),
      .best_pred_o (cand_pred),
      .cmd_valid_o (cand_cmd_valid),
      .cmd_ready_i (ipred_cmd_ready_i),
      .cmd_mode_o  (cand_cmd_mode),
      .beat_valid_i(cand_beat_valid),
      .beat_i      (ipred_beat_i),
      .sd_x_o      (sd_x),
      .sd_y_o      (sd_y),
      .sd_4x4_o    (sd_4x4),
      .sd_src_i    (sd_src),
      .satd_valid_o(satd_in_valid),
      .satd_4x4_o  (satd_in_4x4),
      .satd_tag_o  (satd_in_tag),
      .satd_src_o  (satd_src),
      .satd_pred_o (satd_pred),
      .satd_valid_i(satd_valid),
      .satd_tag_i  (satd_tag),
      .satd_i      (satd)
  );

  alr_fme_satd #(
      .TagW(2)
  ) u_satd (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (satd_in_valid),
      .in_4x4_i   (satd_in_4x4),
      .in_tag_i   (satd_in_tag),
      .src_i      (satd_src),
      .pred_i     (satd_pred),
      .out_valid_o(satd_valid),
      .out_tag_o  (satd_tag),
      .satd_o     (satd),
      .satd4_o    (satd4)
  );

  // Transform passes, bin guard and QP
  logic                       coef_start;
  blk_place_t                 coef_place;
  logic                       coef_valid;
  coef_beat_t                 coef_beat;
  logic                       coef_idle;
  logic                       coef_last;
  scan_e                      coef_scan;
  logic                       guard_valid;
  logic       [          2:0] guard_log2;
  tq_stat_t                   guard_stat;
  logic                       keep_valid;
  logic                       keep;
  logic                       bin_fit;
  logic                       bits_fit;
  logic       [PressureW-1:0] pressure;

  alr_md_tu u_tu (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .clear_i         (clear_i),
      .bit_depth_i     (cfg_i.bit_depth),
      .job_valid_i     (job_valid),
      .job_ready_o     (job_ready),
      .job_i           (job),
      .idle_o          (tu_idle),
      .gen_idle_o      (tu_gen_idle),
      .tu_next_place_o (tu_next_place),
      .tu_next_beat_o  (tu_next_beat),
      .tu_place_o      (tu_place),
      .tu_beat_o       (tu_beat),
      .tu_src_i        (tu_src),
      .tu_pred_i       (tu_pred),
      .tqf_cmd_valid_o (tqf_cmd_valid_o),
      .tqf_cmd_ready_i (tqf_cmd_ready_i),
      .tqf_cmd_o       (tqf_cmd_o),
      .tqf_in_valid_o  (tqf_in_valid_o),
      .tqf_in_ready_i  (tqf_in_ready_i),
      .tqf_in_o        (tqf_in_o),
      .tqf_in_last_o   (tqf_in_last_o),
      .tqf_out_valid_i (tqf_out_valid_i),
      .tqf_out_i       (tqf_out_i),
      .tqf_out_last_i  (tqf_out_last_i),
      .tqf_stat_valid_i(tqf_stat_valid_i),
      .tqf_stat_i      (tqf_stat_i),
      .tqi_cmd_valid_o (tqi_cmd_valid_o),
      .tqi_cmd_ready_i (tqi_cmd_ready_i),
      .tqi_cmd_o       (tqi_cmd_o),
      .tqi_in_valid_o  (tqi_in_valid_o),
      .tqi_in_ready_i  (tqi_in_ready_i),
      .tqi_in_o        (tqi_in_o),
      .tqi_in_last_o   (tqi_in_last_o),
      .tqi_out_valid_i (tqi_out_valid_i),
      .tqi_out_i       (tqi_out_i),
      .tqi_out_last_i  (tqi_out_last_i),
      .coef_start_o    (coef_start),
      .coef_place_o    (coef_place),
      .coef_valid_o    (coef_valid),
      .coef_beat_o     (coef_beat),
      .coef_last_o     (coef_last),
      .coef_scan_o     (coef_scan),
      .guard_valid_o   (guard_valid),
      .guard_log2_o    (guard_log2),
      .guard_stat_o    (guard_stat),
      .keep_valid_i    (keep_valid),
      .keep_i          (keep),
      .stat_valid_o    (stat_valid),
      .stat_job_o      (stat_job),
      .stat_o          (stat),
      .stat_sse_o      (stat_sse),
      .done_valid_o    (tu_done_valid),
      .done_tag_o      (tu_done_tag),
      .done_keep_o     (tu_done_keep),
      .rw_valid_o      (rw_valid),
      .rw_place_o      (rw_place),
      .rw_beat_o       (rw_beat),
      .rw_data_o       (rw_data)
  );

  // Charge of each final block from its levels, paired with its statistics
  logic                   charge_valid;
  logic     [ChargeW-1:0] charge;
  logic     [       10:0] charge_nz;
  logic     [        2:0] charge_log2;
  logic                   pair_valid;
  tq_stat_t               pair_stat;
  logic     [        2:0] pair_log2;
  logic     [ChargeW-1:0] pair_charge;

  alr_md_charge u_charge (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .clear_i       (clear_i),
      .beat_valid_i  (coef_valid),
      .beat_i        (coef_beat),
      .beat_last_i   (coef_last),
      .log2_i        (coef_place.log2_w),
      .scan_i        (coef_scan),
      .charge_valid_o(charge_valid),
      .charge_o      (charge),
      .num_nz_o      (charge_nz),
      .log2_o        (charge_log2)
  );

  alr_md_pair u_pair (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .clear_i       (clear_i),
      .charge_valid_i(charge_valid),
      .charge_i      (charge),
      .charge_nz_i   (charge_nz),
      .charge_log2_i (charge_log2),
      .stat_valid_i  (guard_valid),
      .stat_i        (guard_stat),
      .stat_log2_i   (guard_log2),
      .pair_valid_o  (pair_valid),
      .pair_stat_o   (pair_stat),
      .pair_log2_o   (pair_log2),
      .pair_charge_o (pair_charge)
  );

  alr_md_guard u_guard (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .clear_i        (clear_i),
      .intra_picture_i(cfg_i.slice_type == SliceI),
      .main10_i       (cfg_i.bit_depth == 4'd10),
      .sao_i          (cfg_i.sao_en),
      .row_first_i    (tokens_i[2].ctu_x == '0),
      .row_zero_i     (tokens_i[2].ctu_y == '0),
      .row_last_i     (tokens_i[2].row_last),
      .ctu_start_i    (guard_ctu_start),
      .ctu_end_i      (ctu_end),
      .cu_start_i     (guard_cu_start),
      .cus_after_i    (cus_after),
      .tu_valid_i     (pair_valid),
      .tu_stat_i      (pair_stat),
      .tu_cycles_i    (pair_charge),
      .bits_fit_i     (bits_fit),
      .fits_o         (bin_fit),
      .keep_valid_o   (keep_valid),
      .keep_o         (keep),
      .offset_o       (pressure),
      .bound_o        (guard_bound)
  );

  // A CTU forced whole is walked again with no split but the one the edges infer
  alr_md_fguard u_fguard (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .clear_i      (clear_i),
      .ctu_start_i  (guard_ctu_start),
      .frame_first_i(tokens_i[2].frame_first),
      .allow_i      (rc.bit_allow),
      .terms_i      (rc.bit_terms),
      .num_cu_i     (num_cu),
      .ready_o      (fg_ready),
      .rewalk_o     (fg_rewalk),
      .whole_o      (fg_whole),
      .ctu_end_i    (ctu_end),
      .cu_start_i   (guard_cu_start),
      .intra_only_i (intra_only),
      .nxn_i        (cu_list[4'(num_cu-cus_after-5'd1)].nxn),
      .cus_after_i  (cus_after),
      .final_i      (fg_final),
      .rate_i       (fg_rate),
      .intra_i      (fg_intra),
      .force_o      (fg_force),
      .cu_forced_o  (fg_cu_forced),
      .ctu_forced_o (fg_ctu_forced),
      .tu_valid_i   (pair_valid),
      .tu_log2_i    (pair_log2),
      .tu_stat_i    (pair_stat),
      .bin_fit_i    (bin_fit),
      .fit_o        (bits_fit)
  );

  // The record carries the frame-bit guard's verdict on the CU
  always_comb begin
    syn_rec = syn_seq;
    syn_rec.frame_guard = fg_cu_forced;
  end

  // Each inverse block is released to alr_tq with its keep decision
  assign tqi_release_valid_o = keep_valid;

  alr_md_qp u_qp (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .clear_i       (clear_i),
      .frame_start_i (qp_frame_start),
      .slice_qp_i    (cfg_i.init_qp),
      .qg_depth_i    (cfg_i.qg_depth),
      .bit_depth_i   (cfg_i.bit_depth),
      .cu_start_i    (qp_cu_start),
      .cu_x_i        (qp_x),
      .cu_y_i        (qp_y_pos),
      .cu_log2_i     (qp_log2),
      .target_i      (qp_target),
      .offset_i      (pressure),
      .qp_cu_o       (qp_cu),
      .cu_end_i      (qp_cu_end),
      .has_residual_i(has_residual),
      .delta_coded_o (qp_delta_coded),
      .delta_o       (qp_delta),
      .qp_y_o        (qp_y),
      .map_o         (qp_map)
  );

  // Buffers for S3 and S4
  alr_md_syn u_syn (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .clear_i   (clear_i),
      .wr_bank_i (tokens_i[2].syn_bank),
      .wr_i      (syn_wr),
      .wr_idx_i  (syn_idx),
      .wr_cu_i   (syn_rec),
      .ctu_wr_i  (ctu_syn_wr),
      .ctu_i     (ctu_syn),
      .rd_valid_i(syn_rd_valid_i),
      .rd_bank_i (syn_rd_bank_i),
      .rd_idx_i  (syn_rd_idx_i),
      .rd_cu_o   (syn_rd_cu_o),
      .ctu_o     (ctu_syn_o)
  );

  alr_md_coef u_coef (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .wr_bank_i   (tokens_i[2].syn_bank),
      .start_i     (coef_start),
      .place_i     (coef_place),
      .beat_valid_i(coef_valid),
      .beat_i      (coef_beat),
      .idle_o      (coef_idle),
      .rd_valid_i  (coef_rd_valid_i),
      .rd_i        (coef_rd_i),
      .rd_data_o   (coef_rd_data_o)
  );

  // End of the CTU: edge data, copy-out, line and motion field
  dbk_edge_t               edge_data;
  dbk_edge_t               edge_bs;
  logic                    sao_off_q;
  logic                    edge_valid;
  logic                    mvw_busy;
  logic      [        3:0] rows_in_pic;
  logic      [        3:0] cols_in_pic;
  logic      [PicDimW-1:0] rows_left;
  logic      [PicDimW-1:0] cols_left;

  assign rows_left   = cfg_i.height - pic_y;
  assign cols_left   = cfg_i.width - pic_x;
  assign rows_in_pic = (rows_left >= PicDimW'(32)) ? 4'd8 : 4'(rows_left >> 2);
  assign cols_in_pic = (cols_left >= PicDimW'(32)) ? 4'd8 : 4'(cols_left >> 2);

  alr_md_bs u_bs (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .strobe_i       (ctu_end),
      .info_i         (info),
      .left_i         (left_info),
      .above_i        (above_info[8:1]),
      .pic_left_edge_i(pic_x == '0),
      .pic_top_edge_i (pic_y == '0),
      .rows_in_pic_i  (rows_in_pic),
      .cols_in_pic_i  (cols_in_pic),
      .qp_y_i         (qp_map),
      .edge_o         (edge_bs),
      .edge_valid_o   (edge_valid)
  );

  // The frame-bit guard's verdict is final when the CTU ends
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      sao_off_q <= 1'b0;
    end else if (ctu_end) begin
      sao_off_q <= fg_ctu_forced;
    end
  end

  always_comb begin
    edge_data = edge_bs;
    edge_data.sao_off = sao_off_q;
  end

  assign ctu_forced_valid_o = ctu_end;
  assign ctu_forced_o = fg_ctu_forced;

  alr_md_rec u_rec (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .copy_top_i  (copy_top),
      .copy_start_i(ctu_end),
      .copy_bank_i (tokens_i[2].rec_bank),
      .row_idx_o   (copy_row),
      .row_i       (copy_data),
      .copy_busy_o (copy_busy),
      .edge_wr_i   (edge_valid),
      .edge_i      (edge_data),
      .edge_o      (dbk_edge_o),
      .rd_valid_i  (rec_rd_valid_i),
      .rd_i        (rec_rd_i),
      .rd_data_o   (rec_rd_data_o)
  );

  alr_md_mvw u_mvw (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .start_i     (ctu_end),
      .base_i      (cfg_i.mv_wr_base),
      .stride_i    (cfg_i.mv_stride),
      .pic_x_i     (pic_x),
      .pic_y_i     (pic_y),
      .width_i     (cfg_i.width),
      .height_i    (cfg_i.height),
      .corner_i    (mv_corners),
      .busy_o      (mvw_busy),
      .req_valid_o (mv_wr_req_valid_o),
      .req_ready_i (mv_wr_req_ready_i),
      .req_o       (mv_wr_req_o),
      .beat_valid_o(mv_wr_beat_valid_o),
      .beat_ready_i(mv_wr_beat_ready_i),
      .beat_o      (mv_wr_beat_o),
      .resp_valid_i(mv_wr_resp_valid_i),
      .resp_err_i  (mv_wr_resp_err_i)
  );

  assign end_busy = ctu_end || copy_busy || copy_busy_q || mvw_busy || !coef_idle || edge_valid;

  // End of the CTU held only by the write port
  assign end_port_wait = !(ctu_end || copy_busy || copy_busy_q || !coef_idle || edge_valid) &&
                         ((mv_wr_req_valid_o && !mv_wr_req_ready_i) ||
                          (mv_wr_beat_valid_o && !mv_wr_beat_ready_i));

  logic unused_md;
  assign unused_md = ^{satd4, cand_busy, seq_ip_push, tokens_i[0], tokens_i[3], tokens_i[4]};

  // Coded vectors against the window, the picture padding and the refresh limit
`ifndef SYNTHESIS
  logic [1:0] coded_pu;
  logic [1:0] pu_inside;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      rect_t pu;
      int    left;
      int    top;
      int    right;
      int    bottom;
      pu = pu_rect(syn_rec.part, 6'd1 << syn_rec.log2_size, 1'(p));
      left = 32 * int'(tokens_i[2].ctu_x) + 8 * int'(syn_rec.x8) + int'(pu.x) +
          (int'(syn_rec.mv[p].x) >>> 2) - 3;
      top = 32 * int'(tokens_i[2].ctu_y) + 8 * int'(syn_rec.y8) + int'(pu.y) +
          (int'(syn_rec.mv[p].y) >>> 2) - 3;
      right = left + int'(pu.w) + 6;
      bottom = top + int'(pu.h) + 6;
      coded_pu[p] = syn_wr && (syn_rec.pred != PredIntra) && (p == 0 || syn_rec.part != Part2Nx2N);
      pu_inside[p] = (left >= int'(info_s2_i.win_x)) && (right <= int'(info_s2_i.win_x) + 103) &&
          (top >= int'(info_s2_i.win_y)) && (bottom <= int'(info_s2_i.win_y) + 71) &&
          (left >= -64) && (right <= int'(cfg_i.width) + 63) &&
          (top >= -64) && (bottom <= int'(cfg_i.height) + 63) &&
          (!info_s2_i.refresh_limited || right < int'(info_s2_i.refresh_limit_x));
    end
  end

  `ALR_ASSERT(md_vector_inside_pu0, coded_pu[0] |-> pu_inside[0])
  `ALR_ASSERT(md_vector_inside_pu1, coded_pu[1] |-> pu_inside[1])
`endif

  // alr_tq takes every release at once, because it has room for more than S2 keeps in flight
  `ALR_ASSERT(md_release_taken, tqi_release_valid_o |-> tqi_release_ready_i)
  `ALR_ASSERT(md_one_store_writer, $onehot0({pred_wr_valid, rw_valid, copy_valid}))
  `ALR_ASSERT(md_one_ipred_source, !(cand_cmd_valid && seq_ipred_valid))
  // A kept candidate is copied after the cycle its choice is made
  `ALR_ASSERT(md_copy_after_choice, copy_valid |-> $past(cand_done))
  `ALR_ASSERT_KNOWN(md_done_known, done_o)
  `ALR_ASSERT(md_release_with_done, ringb_release_o == done_o)

endmodule
