// Placeholder with the final ports; the body lands with the unit
`include "alr_assert.svh"

module alr_md (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  alr_pkg::frame_cfg_t       cfg_i,
    input  logic                      slot_start_i,
    input  alr_pkg::token_vec_t       tokens_i,
    output logic                      done_o,

    // Search results of the CTU in S1, banked by its token
    input  alr_pkg::ctu_info_t        info_s2_i,
    input  logic                      ime_res_valid_i,
    input  alr_pkg::ime_res_t         ime_res_i,
    input  logic                      intra_res_valid_i,
    input  alr_pkg::intra_res_t       intra_res_i,
    input  logic                      rc_res_valid_i,
    input  alr_pkg::rc_res_t          rc_res_i,

    // Source of the CTU in S2
    output logic                      src_rd_valid_o,
    output alr_pkg::src_rd_t          src_rd_o,
    input  logic                      src_data_valid_i,
    input  alr_pkg::pix_row_t         src_data_i,
    output logic                      ringb_release_o,

    // Interpolation and SATD engine
    output logic                      fme_cmd_valid_o,
    input  logic                      fme_cmd_ready_i,
    output alr_pkg::fme_cmd_t         fme_cmd_o,
    input  logic                      fme_pred_valid_i,
    input  alr_pkg::pred_beat_t       fme_pred_i,
    input  logic                      fme_pred_last_i,
    input  logic                      fme_stat_valid_i,
    input  alr_pkg::fme_stat_t        fme_stat_i,

    // Intra prediction engine
    output logic                      ipred_cmd_valid_o,
    input  logic                      ipred_cmd_ready_i,
    output alr_pkg::ipred_cmd_t       ipred_cmd_o,
    input  logic                      ipred_beat_valid_i,
    input  alr_pkg::pred_beat_t       ipred_beat_i,
    input  logic                      ipred_beat_last_i,

    // Transform engine
    output logic                      tqf_cmd_valid_o,
    input  logic                      tqf_cmd_ready_i,
    output alr_pkg::tq_cmd_t          tqf_cmd_o,
    output logic                      tqf_in_valid_o,
    input  logic                      tqf_in_ready_i,
    output alr_pkg::resid_beat_t      tqf_in_o,
    output logic                      tqf_in_last_o,
    input  logic                      tqf_out_valid_i,
    input  alr_pkg::coef_beat_t       tqf_out_i,
    input  logic                      tqf_out_last_i,
    input  logic                      tqf_stat_valid_i,
    input  alr_pkg::tq_stat_t         tqf_stat_i,
    output logic                      tqi_cmd_valid_o,
    input  logic                      tqi_cmd_ready_i,
    output alr_pkg::tq_cmd_t          tqi_cmd_o,
    output logic                      tqi_in_valid_o,
    input  logic                      tqi_in_ready_i,
    output alr_pkg::coef_beat_t       tqi_in_o,
    output logic                      tqi_in_last_o,
    input  logic                      tqi_out_valid_i,
    input  alr_pkg::coef_beat_t       tqi_out_i,
    input  logic                      tqi_out_last_i,

    // Syntax and coefficients for alr_cabac
    input  logic                      syn_rd_valid_i,
    input  logic [1:0]                syn_rd_bank_i,
    input  logic [3:0]                syn_rd_idx_i,
    output alr_pkg::cu_syn_t          syn_rd_cu_o,
    output alr_pkg::ctu_syn_t [alr_pkg::SynBanks-1:0] ctu_syn_o,
    input  logic                      coef_rd_valid_i,
    input  alr_pkg::coef_rd_t         coef_rd_i,
    output alr_pkg::coef_sb_t         coef_rd_data_o,

    // Reconstruction and edge data for alr_lf
    input  logic                      rec_rd_valid_i,
    input  alr_pkg::rec_rd_t          rec_rd_i,
    output alr_pkg::pix_row_t         rec_rd_data_o,
    output alr_pkg::dbk_edge_t [alr_pkg::RecBanks-1:0] dbk_edge_o,

    // Motion field writes
    output logic                      mv_wr_req_valid_o,
    input  logic                      mv_wr_req_ready_i,
    output alr_pkg::mem_wr_req_t      mv_wr_req_o,
    output logic                      mv_wr_beat_valid_o,
    input  logic                      mv_wr_beat_ready_i,
    output alr_pkg::mem_wr_beat_t     mv_wr_beat_o,
    input  logic                      mv_wr_resp_valid_i,
    input  logic                      mv_wr_resp_err_i
);

  assign done_o = '0;
  assign src_rd_valid_o = '0;
  assign src_rd_o = '0;
  assign ringb_release_o = '0;
  assign fme_cmd_valid_o = '0;
  assign fme_cmd_o = '0;
  assign ipred_cmd_valid_o = '0;
  assign ipred_cmd_o = '0;
  assign tqf_cmd_valid_o = '0;
  assign tqf_cmd_o = '0;
  assign tqf_in_valid_o = '0;
  assign tqf_in_o = '0;
  assign tqf_in_last_o = '0;
  assign tqi_cmd_valid_o = '0;
  assign tqi_cmd_o = '0;
  assign tqi_in_valid_o = '0;
  assign tqi_in_o = '0;
  assign tqi_in_last_o = '0;
  assign syn_rd_cu_o = '0;
  assign ctu_syn_o = '0;
  assign coef_rd_data_o = '0;
  assign rec_rd_data_o = '0;
  assign dbk_edge_o = '0;
  assign mv_wr_req_valid_o = '0;
  assign mv_wr_req_o = '0;
  assign mv_wr_beat_valid_o = '0;
  assign mv_wr_beat_o = '0;

endmodule
