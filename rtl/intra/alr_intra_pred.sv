// Intra prediction engine of S2. Commands from alr_md carry the gathered
// neighbours of one transform block; a four-stage preparation substitutes,
// filters and projects them, and a generator sends the prediction a beat per
// cycle while the next command is being prepared.
`include "alr_assert.svh"

module alr_intra_pred
  import alr_pkg::*;
  import alr_intra_pred_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  logic                cmd_valid_i,
    output logic                cmd_ready_o,
    input  alr_pkg::ipred_cmd_t cmd_i,
    output logic                beat_valid_o,
    output alr_pkg::pred_beat_t beat_o,
    output logic                beat_last_o
);

  logic ctx_valid;
  logic ctx_ready;
  ipred_ctx_t ctx;

  alr_intra_pred_prep u_prep (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (cmd_valid_i),
      .in_ready_o (cmd_ready_o),
      .in_i       (cmd_i),
      .out_valid_o(ctx_valid),
      .out_ready_i(ctx_ready),
      .out_o      (ctx)
  );

  alr_intra_pred_gen u_gen (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .ctx_valid_i (ctx_valid),
      .ctx_ready_o (ctx_ready),
      .ctx_i       (ctx),
      .beat_valid_o(beat_valid_o),
      .beat_o      (beat_o),
      .beat_last_o (beat_last_o)
  );

  `ALR_ASSERT_HANDSHAKE(ipred_cmd_hs, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, rst_ni, clear_i)
  `ALR_ASSERT(
      ipred_cmd_legal,
      cmd_valid_i |-> cmd_i.mode <= 6'd34 && cmd_i.bit_depth inside {4'd8, 4'd10} && ((cmd_i.comp == CompY) ? cmd_i.log2_size inside {[3'd2 : 3'd5]} : cmd_i.log2_size inside {[3'd2 : 3'd4]}))
  `ALR_ASSERT_KNOWN(ipred_beat_valid_known, beat_valid_o)
  `ALR_ASSERT_KNOWN(ipred_beat_known, beat_valid_o ? beat_o : '0)

endmodule
