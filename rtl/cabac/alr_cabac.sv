// Placeholder with the final ports; the body lands with the unit
`include "alr_assert.svh"

module alr_cabac (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  alr_pkg::frame_cfg_t       cfg_i,
    input  logic                      slot_start_i,
    input  alr_pkg::token_vec_t       tokens_i,
    output logic                      done_o,

    // Syntax, coefficients and SAO parameters
    output logic                      syn_rd_valid_o,
    output logic [1:0]                syn_rd_bank_o,
    output logic [3:0]                syn_rd_idx_o,
    input  alr_pkg::cu_syn_t          syn_rd_cu_i,
    input  alr_pkg::ctu_syn_t [alr_pkg::SynBanks-1:0] ctu_syn_i,
    output logic                      coef_rd_valid_o,
    output alr_pkg::coef_rd_t         coef_rd_o,
    input  alr_pkg::coef_sb_t         coef_rd_data_i,
    input  alr_pkg::sao_param_t [alr_pkg::SaoBanks-1:0] sao_param_i,

    // Stream output
    output logic [alr_pkg::AxisDataW-1:0] m_axis_tdata_o,
    output logic [alr_pkg::AxisKeepW-1:0] m_axis_tkeep_o,
    output logic                      m_axis_tlast_o,
    output logic                      m_axis_tuser_o,
    output logic                      m_axis_tvalid_o,
    input  logic                      m_axis_tready_i,

    // Stream ring writes
    output logic                      ring_wr_req_valid_o,
    input  logic                      ring_wr_req_ready_i,
    output alr_pkg::mem_wr_req_t      ring_wr_req_o,
    output logic                      ring_wr_beat_valid_o,
    input  logic                      ring_wr_beat_ready_i,
    output alr_pkg::mem_wr_beat_t     ring_wr_beat_o,
    input  logic                      ring_wr_resp_valid_i,
    input  logic                      ring_wr_resp_err_i,
    input  logic [31:0]               ring_rdptr_i,
    output logic [31:0]               ring_wrptr_o,

    // Status
    output logic                      ctu_bits_valid_o,
    output alr_pkg::ctu_bits_t        ctu_bits_o,
    output logic                      row_done_o,
    output logic                      out_idle_o
);

  assign done_o = '0;
  assign syn_rd_valid_o = '0;
  assign syn_rd_bank_o = '0;
  assign syn_rd_idx_o = '0;
  assign coef_rd_valid_o = '0;
  assign coef_rd_o = '0;
  assign m_axis_tdata_o = '0;
  assign m_axis_tkeep_o = '0;
  assign m_axis_tlast_o = '0;
  assign m_axis_tuser_o = '0;
  assign m_axis_tvalid_o = '0;
  assign ring_wr_req_valid_o = '0;
  assign ring_wr_req_o = '0;
  assign ring_wr_beat_valid_o = '0;
  assign ring_wr_beat_o = '0;
  assign ring_wrptr_o = '0;
  assign ctu_bits_valid_o = '0;
  assign ctu_bits_o = '0;
  assign row_done_o = '0;
  assign out_idle_o = '0;

endmodule
