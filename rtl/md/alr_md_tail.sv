// Tail of an inter CU's final pass. Once the sequencer has handed the last
// transform job of a decided CU to alr_md_tu, we keep a copy of the CU's
// decision here and gather its coded block flags from the reconstructed
// TUs, while the sequencer goes on with the next CU. When the transform
// path is idle the CU retires: its record is written and the next CU may
// open its quantization and bin guard accounting.
`include "alr_assert.svh"

module alr_md_tail
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           clear_i,
    input  logic           handover_i,
    input  cu_snap_t       snap_i,
    input  logic     [3:0] cbf_luma_i,
    input  logic     [3:0] cbf_cb_i,
    input  logic     [3:0] cbf_cr_i,
    input  logic           tu_idle_i,
    input  logic           done_valid_i,
    input  logic     [3:0] done_tag_i,
    input  logic           done_keep_i,
    output logic           busy_o,
    output logic           pending_o,
    output logic           retire_o,
    output cu_snap_t       snap_o,
    output logic     [3:0] cbf_luma_o,
    output logic     [3:0] cbf_cb_o,
    output logic     [3:0] cbf_cr_o
);
  // Cycles after the retire before the next CU may read the frame-bit
  // guard's rooms, which trail a CU start by three register stages
  localparam int unsigned SettleCycles = 5;

  cu_snap_t       snap_q;
  logic           pending_q;
  logic     [2:0] settle_q;
  logic     [3:0] cbf_luma_q;
  logic     [3:0] cbf_cb_q;
  logic     [3:0] cbf_cr_q;

  always_ff @(posedge clk_i) begin
    if (handover_i) begin
      snap_q <= snap_i;
    end
  end

  // Coded block flags, from those already back at the handover and the rest
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cbf_luma_q <= '0;
      cbf_cb_q   <= '0;
      cbf_cr_q   <= '0;
    end else begin
      if (handover_i) begin
        cbf_luma_q <= cbf_luma_i;
        cbf_cb_q   <= cbf_cb_i;
        cbf_cr_q   <= cbf_cr_i;
      end
      if (done_valid_i && (handover_i || pending_q)) begin
        unique case (done_tag_i[3:2])
          TagCompCb: cbf_cb_q[done_tag_i[1:0]] <= done_keep_i;
          TagCompCr: cbf_cr_q[done_tag_i[1:0]] <= done_keep_i;
          default:   cbf_luma_q[done_tag_i[1:0]] <= done_keep_i;
        endcase
      end
    end
  end

  // Retire on the idle transform path, then let the guards settle
  assign retire_o = pending_q && tu_idle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      settle_q  <= '0;
    end else if (clear_i) begin
      pending_q <= 1'b0;
      settle_q  <= '0;
    end else begin
      if (handover_i) begin
        pending_q <= 1'b1;
      end else if (retire_o) begin
        pending_q <= 1'b0;
        settle_q  <= 3'(SettleCycles);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 3'd1;
      end
    end
  end

  assign busy_o = pending_q || (settle_q != '0);
  assign pending_o = pending_q;
  assign snap_o = snap_q;
  assign cbf_luma_o = cbf_luma_q;
  assign cbf_cb_o = cbf_cb_q;
  assign cbf_cr_o = cbf_cr_q;

  // One CU in its tail at a time, handed over only with transforms in flight
  `ALR_ASSERT(tail_one_at_a_time, handover_i |-> !busy_o)
  `ALR_ASSERT(tail_handover_busy, handover_i |-> !tu_idle_i)
  `ALR_ASSERT_KNOWN(tail_pending_known, pending_q)

endmodule
