// Placeholder with the final ports; the body lands with the unit
`include "alr_assert.svh"

module alr_tq (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,

    // Forward transform and quantization
    input  logic                      fwd_cmd_valid_i,
    output logic                      fwd_cmd_ready_o,
    input  alr_pkg::tq_cmd_t          fwd_cmd_i,
    input  logic                      fwd_in_valid_i,
    output logic                      fwd_in_ready_o,
    input  alr_pkg::resid_beat_t      fwd_in_i,
    input  logic                      fwd_in_last_i,
    output logic                      fwd_out_valid_o,
    output alr_pkg::coef_beat_t       fwd_out_o,
    output logic                      fwd_out_last_o,
    output logic                      fwd_stat_valid_o,
    output alr_pkg::tq_stat_t         fwd_stat_o,

    // Dequantization and inverse transform
    input  logic                      inv_cmd_valid_i,
    output logic                      inv_cmd_ready_o,
    input  alr_pkg::tq_cmd_t          inv_cmd_i,
    input  logic                      inv_in_valid_i,
    output logic                      inv_in_ready_o,
    input  alr_pkg::coef_beat_t       inv_in_i,
    input  logic                      inv_in_last_i,
    output logic                      inv_out_valid_o,
    output alr_pkg::coef_beat_t       inv_out_o,
    output logic                      inv_out_last_o
);

  assign fwd_cmd_ready_o = '0;
  assign fwd_in_ready_o = '0;
  assign fwd_out_valid_o = '0;
  assign fwd_out_o = '0;
  assign fwd_out_last_o = '0;
  assign fwd_stat_valid_o = '0;
  assign fwd_stat_o = '0;
  assign inv_cmd_ready_o = '0;
  assign inv_in_ready_o = '0;
  assign inv_out_valid_o = '0;
  assign inv_out_o = '0;
  assign inv_out_last_o = '0;

endmodule
