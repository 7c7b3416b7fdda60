// Placeholder with the final ports; the body lands with the unit
`include "alr_assert.svh"

module alr_intra_pred (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  logic                      cmd_valid_i,
    output logic                      cmd_ready_o,
    input  alr_pkg::ipred_cmd_t       cmd_i,
    output logic                      beat_valid_o,
    output alr_pkg::pred_beat_t       beat_o,
    output logic                      beat_last_o
);

  assign cmd_ready_o = '0;
  assign beat_valid_o = '0;
  assign beat_o = '0;
  assign beat_last_o = '0;

endmodule
