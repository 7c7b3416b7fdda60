// Placeholder with the final ports; the body lands with the unit
`include "alr_assert.svh"

module alr_lf (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  alr_pkg::frame_cfg_t       cfg_i,
    input  logic                      slot_start_i,
    input  alr_pkg::token_vec_t       tokens_i,
    output logic                      done_o,

    // Reconstruction and edge data from alr_md
    output logic                      rec_rd_valid_o,
    output alr_pkg::rec_rd_t          rec_rd_o,
    input  alr_pkg::pix_row_t         rec_rd_data_i,
    input  alr_pkg::dbk_edge_t [alr_pkg::RecBanks-1:0] dbk_edge_i,

    // Source of the CTU in S3
    output logic                      src_rd_valid_o,
    output alr_pkg::src_rd_t          src_rd_o,
    input  logic                      src_data_valid_i,
    input  alr_pkg::pix_row_t         src_data_i,

    // SAO parameters for alr_cabac
    output alr_pkg::sao_param_t [alr_pkg::SaoBanks-1:0] sao_param_o,

    // Reconstruction writes
    output logic                      rec_wr_req_valid_o,
    input  logic                      rec_wr_req_ready_i,
    output alr_pkg::mem_wr_req_t      rec_wr_req_o,
    output logic                      rec_wr_beat_valid_o,
    input  logic                      rec_wr_beat_ready_i,
    output alr_pkg::mem_wr_beat_t     rec_wr_beat_o,
    input  logic                      rec_wr_resp_valid_i,
    input  logic                      rec_wr_resp_err_i
);

  assign done_o = '0;
  assign rec_rd_valid_o = '0;
  assign rec_rd_o = '0;
  assign src_rd_valid_o = '0;
  assign src_rd_o = '0;
  assign sao_param_o = '0;
  assign rec_wr_req_valid_o = '0;
  assign rec_wr_req_o = '0;
  assign rec_wr_beat_valid_o = '0;
  assign rec_wr_beat_o = '0;

endmodule
