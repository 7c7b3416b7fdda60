// Intra unit: the rough mode search on source samples in S1 and the
// prediction engine that alr_md drives in S2 on reconstructed neighbours.
`include "alr_assert.svh"

module alr_intra (

    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  alr_pkg::frame_cfg_t       cfg_i,
    input  logic                      slot_start_i,
    input  alr_pkg::token_vec_t       tokens_i,
    output logic                      done_o,

    // Rough search
    input  logic                      src_s1_valid_i,
    input  alr_pkg::src_row_t         src_s1_i,
    input  alr_pkg::ctu_info_t        info_s1_i,
    input  logic                      rc_valid_i,
    input  alr_pkg::rc_res_t          rc_i,
    output logic                      res_valid_o,
    output alr_pkg::intra_res_t       res_o,

    // Prediction engine
    input  logic                      ipred_cmd_valid_i,
    output logic                      ipred_cmd_ready_o,
    input  alr_pkg::ipred_cmd_t       ipred_cmd_i,
    output logic                      ipred_beat_valid_o,
    output alr_pkg::pred_beat_t       ipred_beat_o,
    output logic                      ipred_beat_last_o

);

  // Reset release
  logic rst_n;

  alr_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // S1 rough search
  alr_intra_rough u_rough (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .clear_i       (clear_i),
      .cfg_i         (cfg_i),
      .slot_start_i  (slot_start_i),
      .tokens_i      (tokens_i),
      .done_o        (done_o),
      .src_s1_valid_i(src_s1_valid_i),
      .src_s1_i      (src_s1_i),
      .info_s1_i     (info_s1_i),
      .rc_valid_i    (rc_valid_i),
      .rc_i          (rc_i),
      .res_valid_o   (res_valid_o),
      .res_o         (res_o)
  );

  // S2 prediction engine
  alr_intra_pred u_pred (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .cmd_valid_i (ipred_cmd_valid_i),
      .cmd_ready_o (ipred_cmd_ready_o),
      .cmd_i       (ipred_cmd_i),
      .beat_valid_o(ipred_beat_valid_o),
      .beat_o      (ipred_beat_o),
      .beat_last_o (ipred_beat_last_o)
  );

endmodule
