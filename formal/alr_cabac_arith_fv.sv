// Proof harness of the arithmetic coder with free bin commands
module alr_cabac_arith_fv
  import alr_cabac_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              clear_i,
    input logic              init_p_slice_i,
    input logic signed [6:0] slice_qp_i,
    input logic              cmd_valid_i,
    input bin_cmd_t          cmd_i,
    input logic              evt_ready_i
);

  logic              cmd_ready;
  logic              evt_valid;
  coder_evt_t        evt;
  logic              ctu_done;
  logic       [23:0] ctu_bits;
  logic              idle;

  alr_cabac_arith u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .init_p_slice_i(init_p_slice_i),
      .slice_qp_i    (slice_qp_i),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd_i),
      .evt_valid_o   (evt_valid),
      .evt_ready_i   (evt_ready_i),
      .evt_o         (evt),
      .ctu_done_o    (ctu_done),
      .ctu_bits_o    (ctu_bits),
      .idle_o        (idle)
  );

  // Reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // Commands as the binarizer sends them: a known context, at most four bypass
  // bins held right-aligned, on bypass and regular commands only, and the row
  // end only on a terminating one
  always_comb begin
    if (rst_ni && cmd_valid_i) begin
      assume (cmd_i.ctx < CtxW'(NumCtx));
      assume (cmd_i.count <= 3'd4);
      assume ((cmd_i.bypass_value >> cmd_i.count) == '0);
      if (cmd_i.count != '0) assume (cmd_i.kind == CmdRegular || cmd_i.kind == CmdBypass);
      if (cmd_i.row_end) assume (cmd_i.kind == CmdTerm && cmd_i.bin);
    end
  end

  // A segment (one CTU row) has fewer than half as many commands as the FF run
  // counter can count, because the S4 budget of every CTU bounds them
  always_comb begin
    if (rst_ni)
      segment_length : assume (u_dut.u_arith_sva.cmd_count_q < 32'((1 << (RunW - 1)) - 4));
  end

  // The same holds for the command waiting in stage A, which induction cannot
  // see arrive when the coder has stalled for longer than its depth
  always_comb begin
    if (rst_ni && u_dut.a_valid_q &&
        ((u_dut.a_cmd_q.kind == CmdBypass) || (u_dut.a_cmd_q.kind == CmdRegular))) begin
      a_cmd_count : assert (u_dut.a_cmd_q.count <= 3'd4);
      a_cmd_value : assert ((u_dut.a_cmd_q.bypass_value >> u_dut.a_cmd_q.count) == '0);
    end
  end

endmodule
