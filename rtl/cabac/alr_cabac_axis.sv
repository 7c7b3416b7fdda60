// AXI4-Stream writer, one output word a beat
`include "alr_assert.svh"

module alr_cabac_axis
  import alr_pkg::*;
  import alr_cabac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic enable_i,

    input  logic      head_valid_i,
    input  out_word_t head_i,
    output logic      load_o,

    output logic [AxisDataW-1:0] tdata_o,
    output logic [AxisKeepW-1:0] tkeep_o,
    output logic                 tlast_o,
    output logic                 tuser_o,
    output logic                 tvalid_o,
    input  logic                 tready_i,

    output logic row_evt_o,
    output logic idle_o
);

  logic                 valid_q;
  logic [AxisDataW-1:0] data_q;
  logic [AxisKeepW-1:0] keep_q;
  logic                 last_q;
  logic                 user_q;
  logic                 row_end_q;
  logic                 in_nal_q;
  logic                 close_q;
  logic                 free;
  logic                 accept;

  assign free   = !valid_q || tready_i;
  assign accept = valid_q && tready_i;
  assign load_o = enable_i && head_valid_i && free && !close_q && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      data_q <= '0;
      keep_q <= '0;
      last_q <= 1'b0;
      user_q <= 1'b0;
      row_end_q <= 1'b0;
      in_nal_q <= 1'b0;
      close_q <= 1'b0;
    end else begin
      if (accept) begin
        valid_q  <= 1'b0;
        in_nal_q <= !last_q;
      end

      // A soft reset keeps the beat on offer and closes its NAL unit afterwards
      if (clear_i) begin
        close_q <= valid_q ? !last_q : in_nal_q;
      end else if (close_q && free) begin
        close_q <= 1'b0;
        valid_q <= 1'b1;
        data_q <= '0;
        keep_q <= AxisKeepW'(1);
        last_q <= 1'b1;
        user_q <= 1'b0;
        row_end_q <= 1'b0;
      end else if (load_o) begin
        valid_q <= 1'b1;
        data_q <= head_i.data;
        keep_q <= AxisKeepW'((9'd1 << head_i.count) - 9'd1);
        last_q <= head_i.nal_last;
        user_q <= head_i.au_first;
        row_end_q <= head_i.row_end;
      end
    end
  end

  assign tvalid_o = valid_q;
  assign tdata_o = data_q;
  assign tkeep_o = keep_q;
  assign tlast_o = last_q;
  assign tuser_o = user_q;
  assign row_evt_o = accept && row_end_q;
  assign idle_o = !valid_q && !close_q;

  `ALR_ASSERT_HANDSHAKE(axis_beat, tvalid_o, tready_i, {tdata_o, tkeep_o, tlast_o, tuser_o})
  `ALR_ASSERT(axis_keep_contiguous,
              tvalid_o |-> tkeep_o != '0 && ((tkeep_o & (tkeep_o + AxisKeepW'(1))) == '0))
  `ALR_ASSERT(axis_short_only_last, tvalid_o && !tkeep_o[AxisKeepW-1] |-> tlast_o)
  `ALR_COVER(axis_backpressure, tvalid_o && !tready_i)

endmodule
