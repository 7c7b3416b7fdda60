// Placeholder with the final ports; the body lands with the unit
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

  assign done_o = '0;
  assign res_valid_o = '0;
  assign res_o = '0;
  assign ipred_cmd_ready_o = '0;
  assign ipred_beat_valid_o = '0;
  assign ipred_beat_o = '0;
  assign ipred_beat_last_o = '0;

endmodule
