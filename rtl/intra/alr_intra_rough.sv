// Placeholder with the final ports; the body lands with the unit
`include "alr_assert.svh"

module alr_intra_rough (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  alr_pkg::frame_cfg_t       cfg_i,
    input  logic                      slot_start_i,
    input  alr_pkg::token_vec_t       tokens_i,
    output logic                      done_o,
    input  logic                      src_s1_valid_i,
    input  alr_pkg::src_row_t         src_s1_i,
    input  alr_pkg::ctu_info_t        info_s1_i,
    input  logic                      rc_valid_i,
    input  alr_pkg::rc_res_t          rc_i,
    output logic                      res_valid_o,
    output alr_pkg::intra_res_t       res_o
);

  assign done_o = '0;
  assign res_valid_o = '0;
  assign res_o = '0;

endmodule
