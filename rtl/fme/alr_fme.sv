// Placeholder with the final ports; the body lands with the unit
`include "alr_assert.svh"

module alr_fme (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  alr_pkg::frame_cfg_t       cfg_i,
    input  alr_pkg::ctu_info_t        info_s2_i,
    input  alr_pkg::ctu_token_t       token_i,

    // Commands from alr_md
    input  logic                      cmd_valid_i,
    output logic                      cmd_ready_o,
    input  alr_pkg::fme_cmd_t         cmd_i,
    output logic                      pred_valid_o,
    output alr_pkg::pred_beat_t       pred_o,
    output logic                      pred_last_o,
    output logic                      stat_valid_o,
    output alr_pkg::fme_stat_t        stat_o,

    // Search ring B
    output logic                      ringb_rd_valid_o,
    output alr_pkg::ringb_rd_t        ringb_rd_o,
    input  logic                      ringb_data_valid_i,
    input  alr_pkg::ringb_seg_t       ringb_data_i,

    // Source of the CTU in S2
    output logic                      src_rd_valid_o,
    output alr_pkg::src_rd_t          src_rd_o,
    input  logic                      src_data_valid_i,
    input  alr_pkg::pix_row_t         src_data_i
);

  assign cmd_ready_o = '0;
  assign pred_valid_o = '0;
  assign pred_o = '0;
  assign pred_last_o = '0;
  assign stat_valid_o = '0;
  assign stat_o = '0;
  assign ringb_rd_valid_o = '0;
  assign ringb_rd_o = '0;
  assign src_rd_valid_o = '0;
  assign src_rd_o = '0;

endmodule
