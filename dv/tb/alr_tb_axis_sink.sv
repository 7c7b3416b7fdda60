// Elementary stream sink with random backpressure and NAL framing checks
`include "alr_assert.svh"

module alr_tb_axis_sink
  import alr_pkg::*;
  import alr_tb_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [AxisDataW-1:0] tdata_i,
    input  logic [AxisKeepW-1:0] tkeep_i,
    input  logic                 tlast_i,
    input  logic                 tuser_i,
    input  logic                 tvalid_i,
    output logic                 tready_o
);

  localparam int unsigned MaxReported = 10;

  int unsigned nal_start = 0;
  bit          in_nal = 0;
  bit          nal_tuser = 0;
  bit          nal_cut = 0;
  int          reported = 0;
  int          previous_type = -1;
  bit          held_cut = 0;
  bit          tready_held = 0;
  longint      tready_release = -1;

  function automatic void report(string message);
    if (reported < MaxReported) tb_error(message);
    reported++;
  endfunction

  // Start code length at the head of a NAL unit, 0 when there is none
  function automatic int start_code_length(int unsigned start, int unsigned length);
    if (length >= 3 && stream_bytes[start] == 0 && stream_bytes[start+1] == 0 &&
        stream_bytes[start+2] == 1)
      return 3;
    if (length >= 4 && stream_bytes[start] == 0 && stream_bytes[start+1] == 0 &&
        stream_bytes[start+2] == 0 && stream_bytes[start+3] == 1)
      return 4;
    return 0;
  endfunction

  // Framing of one finished NAL unit
  function automatic void close_nal(int unsigned start, int unsigned length, bit tuser, bit cut);
    nal_info_t nal;
    int prefix = start_code_length(start, length);
    bit au_start;
    nal.start = start;
    nal.length = length;
    nal.tuser = tuser;
    nal.cut = cut;
    nal.end_cycle = cycle;
    nal.nal_type = -1;
    nal.first_slice = 0;
    if (prefix != 0 && length >= prefix + 2) begin
      nal.nal_type = int'(stream_bytes[start+prefix] >> 1) & 6'h3F;
      if (length > prefix + 2) nal.first_slice = stream_bytes[start+prefix+2][7];
    end
    nals.push_back(nal);
    if (cut) return;

    if (prefix != 4) begin
      report($sformatf("NAL unit at stream byte %0d does not begin with 00 00 00 01", start));
      if (prefix == 0) return;
    end
    if (length < prefix + 3)
      report($sformatf("NAL unit at stream byte %0d is only %0d bytes", start, length));
    if (stream_bytes[start+length-1] == 0)
      report($sformatf("NAL unit at stream byte %0d ends in a zero byte", start));
    for (int unsigned i = start + prefix; i + 2 < start + length; i++) begin
      if (stream_bytes[i] == 0 && stream_bytes[i+1] == 0 && stream_bytes[i+2] <= 2) begin
        report($sformatf("start code emulation at stream byte %0d", i));
        break;
      end
    end

    // tuser marks the first beat of an access unit
    au_start = (nal.nal_type == 32) ||
        ((nal.nal_type == 1 || nal.nal_type == 19) && nal.first_slice &&
         !(previous_type == 33 || previous_type == 34));
    if (tuser != au_start)
      report($sformatf("tuser %0d on NAL type %0d at stream byte %0d", tuser, nal.nal_type, start));
    previous_type = nal.nal_type;
  endfunction

  // A soft reset may cut the NAL unit in progress, which must still end with tlast. A beat
  // that waits on tready with no NAL unit open is the first beat of a unit that the reset cut.
  function automatic bit mark_cut();
    if (in_nal) nal_cut = 1;
    else if (tvalid_i) held_cut = 1;
    if (tready_held) release_tready_later();
    return in_nal || held_cut;
  endfunction

  function automatic bit busy();
    return in_nal || held_cut;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tready_o <= 1'b0;
      held_cut = 0;
      if (in_nal) begin
        close_nal(nal_start, stream_bytes.size() - nal_start, nal_tuser, 1'b1);
        in_nal = 0;
      end
    end else begin
      if (tvalid_i && tready_o) begin
        automatic int count = 0;
        if (tkeep_i == 0) report("stream beat with tkeep zero");
        for (int lane = 0; lane < AxisKeepW; lane++) begin
          if (tkeep_i[lane]) begin
            if (count != lane) report($sformatf("tkeep %02h is not contiguous", tkeep_i));
            count++;
          end
        end
        if (!tlast_i && count != AxisKeepW)
          report($sformatf("tkeep %02h on a beat without tlast", tkeep_i));
        if (!in_nal) begin
          nal_start = stream_bytes.size();
          nal_tuser = tuser_i;
          nal_cut = held_cut;
          held_cut = 0;
          in_nal = 1;
        end else if (tuser_i) begin
          report($sformatf("tuser inside the NAL unit at stream byte %0d", nal_start));
        end
        for (int lane = 0; lane < count; lane++) stream_bytes.push_back(tdata_i[lane*8+:8]);
        if (tlast_i) begin
          close_nal(nal_start, stream_bytes.size() - nal_start, nal_tuser, nal_cut);
          in_nal = 0;
        end
      end
      tready_o <= ($urandom_range(99, 0) >= cfg.axis_backpressure) && !tready_held;
    end
  end

  // Checked from the third clock edge on. With random initial values an internal reset net can
  // start low, so its flops see no falling edge and only take their reset at the first clock edge.
  always @(posedge clk_i) begin
    if (!rst_ni && cycle > 2 && tvalid_i) tb_error("stream beat offered during reset");
  end

  // Held tready
  // With +tready_hold=FRAME:CYCLES, tready is low from the doorbell of FRAME (from the start of
  // the run for frame 0) until CYCLES after the soft reset, or after the doorbell without one.
  int hold_frame = -1;
  int hold_cycles = 0;

  initial begin
    string text;
    if ($value$plusargs("tready_hold=%s", text) &&
        $sscanf(text, "%d:%d", hold_frame, hold_cycles) != 2) begin
      tb_error($sformatf("tready hold '%s' not understood", text));
      hold_frame = -1;
    end
    if (hold_frame == 0) tready_held = 1;
  end

  function automatic void hold_tready(longint release_cycle);
    tready_held = 1;
    tready_release = release_cycle;
  endfunction

  function automatic void release_tready_later();
    tready_release = cycle + hold_cycles;
  endfunction

  always @(posedge clk_i) begin
    if (tready_held && tready_release >= 0 && cycle >= tready_release) begin
      tready_held = 0;
      tready_release = -1;
      tb_note("tready hold ends");
    end
  end

  `ALR_ASSERT_KNOWN(axis_tvalid_known, tvalid_i)
  `ALR_ASSERT_KNOWN(axis_payload_known, tvalid_i ? {tkeep_i, tlast_i, tuser_i} : '0)
  `ALR_ASSERT_HANDSHAKE(axis, tvalid_i, tready_o, {tdata_i, tkeep_i, tlast_i, tuser_i})

endmodule
