// Placeholder with the final ports; the body lands with the unit
`include "alr_assert.svh"

module alr_ime (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  alr_pkg::frame_cfg_t       cfg_i,
    input  logic                      slot_start_i,
    input  alr_pkg::token_vec_t       tokens_i,
    output logic                      done_o,

    // Source broadcast
    input  logic                      src_s1_valid_i,
    input  alr_pkg::src_row_t         src_s1_i,
    input  alr_pkg::ctu_info_t        info_s1_i,
    input  logic                      rc_valid_i,
    input  alr_pkg::rc_res_t          rc_i,

    // Search ring A
    output logic                      ringa_rd_valid_o,
    output alr_pkg::ringa_rd_t        ringa_rd_o,
    input  logic                      ringa_data_valid_i,
    input  alr_pkg::ringa_seg_t       ringa_data_i,
    output logic                      ringa_release_o,

    // Result
    output logic                      res_valid_o,
    output alr_pkg::ime_res_t         res_o
);

  assign done_o = '0;
  assign ringa_rd_valid_o = '0;
  assign ringa_rd_o = '0;
  assign ringa_release_o = '0;
  assign res_valid_o = '0;
  assign res_o = '0;

endmodule
