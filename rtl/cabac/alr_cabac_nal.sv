// NAL byte path of alr_cabac. The coder's events are expanded into up to three
// bytes a cycle, running from the event in hand into the next one in the
// event FIFO, because the coder can release a held byte, one FF byte behind it
// and a tail byte in one cycle. Emulation prevention turns those three bytes
// into at most five, and the packer fills 8-byte words, starting a new word
// at every NAL unit. Header bytes come one a cycle.
`include "alr_assert.svh"

module alr_cabac_nal
  import alr_cabac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic      hdr_valid_i,
    output logic      hdr_ready_o,
    input  nal_byte_t hdr_i,

    input  logic       evt_valid_i,
    output logic       evt_ready_o,
    input  coder_evt_t evt_i,

    output logic      word_valid_o,
    input  logic      word_ready_i,
    output out_word_t word_o,

    output logic idle_o
);

  localparam int unsigned Lanes = 3;
  // Two zero bytes must pass between insertions, so three lanes need at most two
  localparam int unsigned EpBytes = 5;
  localparam int unsigned EpCountW = 3;
  localparam int unsigned WindowBytes = 12;

  // Zero bytes in a row before the next payload byte, counted up to two
  function automatic logic [1:0] zero_count_next(input logic [1:0] count, input logic [7:0] value,
                                                 input logic no_ep);
    if (no_ep || (value != 8'h00)) return '0;
    return (count == 2'd2) ? count : count + 2'd1;
  endfunction

  evt_left_t evt_i_left;

  assign evt_i_left = '{head: evt_i.has_byte, run_left: evt_i.run_len, tail: evt_i.has_tail};

  function automatic logic left_empty(input evt_left_t left);
    return !left.head && (left.run_left == '0) && !left.tail;
  endfunction

  // Run expansion
  logic                        run_valid_q;
  coder_evt_t                  run_evt_q;
  evt_left_t                   run_left_q;
  logic                        from_cabac_q;

  logic                        exp_accept;
  logic                        cur_valid;
  logic                        cur_head;
  coder_evt_t                  cur_evt;
  evt_left_t                   cur_left;
  logic       [Lanes-1:0]      exp_valid;
  logic       [Lanes-1:0][7:0] exp_value;
  logic       [Lanes-1:0]      exp_last;
  logic                        exp_end;

  // The register event hands over to the FIFO head as soon as it is empty,
  // also after the last lane, so the next cycle starts from a full register
  always_comb begin
    cur_valid = run_valid_q || evt_valid_i;
    cur_head  = !run_valid_q;
    cur_evt   = run_valid_q ? run_evt_q : evt_i;
    cur_left  = run_valid_q ? run_left_q : evt_i_left;
    exp_valid = '0;
    exp_value = '0;
    exp_last  = '0;
    exp_end   = 1'b0;
    for (int k = 0; k < Lanes; k++) begin
      if (cur_valid && !exp_end && !left_empty(cur_left)) begin
        exp_valid[k] = 1'b1;
        if (cur_left.head) begin
          exp_value[k]  = cur_evt.byte_value;
          cur_left.head = 1'b0;
        end else if (cur_left.run_left != '0) begin
          exp_value[k] = cur_evt.run_value;
          cur_left.run_left = cur_left.run_left - RunW'(1);
        end else begin
          exp_value[k]  = cur_evt.tail_value;
          cur_left.tail = 1'b0;
        end
        if (left_empty(cur_left) && cur_evt.last) begin
          exp_last[k] = 1'b1;
          exp_end = 1'b1;
        end
      end
      if (!cur_head && left_empty(cur_left) && !cur_evt.last && evt_valid_i) begin
        cur_head = 1'b1;
        cur_evt  = evt_i;
        cur_left = evt_i_left;
      end
    end
  end

  assign evt_ready_o = exp_accept && cur_head && evt_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_valid_q <= 1'b0;
      run_evt_q   <= '0;
      run_left_q  <= '0;
    end else if (clear_i) begin
      run_valid_q <= 1'b0;
      run_left_q  <= '0;
    end else if (exp_accept && cur_valid) begin
      run_valid_q <= !left_empty(cur_left);
      run_evt_q   <= cur_evt;
      run_left_q  <= cur_left;
    end
  end

  // Header and slice data in stream order
  logic                  mux_ready;
  logic      [Lanes-1:0] mux_valid;
  nal_byte_t [Lanes-1:0] mux_byte;

  always_comb begin
    mux_byte = '0;
    if (from_cabac_q) begin
      mux_valid = exp_valid;
      for (int k = 0; k < Lanes; k++) begin
        mux_byte[k].value = exp_value[k];
        mux_byte[k].nal_last = exp_last[k];
        mux_byte[k].row_end = exp_last[k];
      end
    end else begin
      mux_valid   = {{(Lanes - 1) {1'b0}}, hdr_valid_i};
      mux_byte[0] = hdr_i;
    end
  end

  assign hdr_ready_o = !from_cabac_q && mux_ready;
  assign exp_accept  = from_cabac_q && mux_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      from_cabac_q <= 1'b0;
    end else if (clear_i) begin
      from_cabac_q <= 1'b0;
    end else if (mux_ready) begin
      if (!from_cabac_q && hdr_valid_i && hdr_i.to_cabac) begin
        from_cabac_q <= 1'b1;
      end else if (from_cabac_q && exp_end) begin
        from_cabac_q <= 1'b0;
      end
    end
  end

  // Emulation prevention
  logic                     ep_valid_q;
  logic [ EpBytes-1:0][7:0] ep_data_q;
  logic [ EpBytes-1:0]      ep_no_ep_q;
  logic [EpCountW-1:0]      ep_count_q;
  logic                     ep_au_first_q;
  logic                     ep_nal_last_q;
  logic                     ep_row_end_q;
  logic [         1:0]      zero_count_q;
  logic                     ep_load;
  logic                     pack_take;

  logic [ EpBytes-1:0][7:0] ep_data;
  logic [ EpBytes-1:0]      ep_no_ep;
  logic [EpCountW-1:0]      ep_count;
  logic [         1:0]      ep_zero_count;
  logic                     ep_inserted;
  logic                     ep_au_first;
  logic                     ep_nal_last;
  logic                     ep_row_end;

  always_comb begin
    ep_data = '0;
    ep_no_ep = '0;
    ep_count = '0;
    ep_zero_count = zero_count_q;
    ep_inserted = 1'b0;
    ep_au_first = 1'b0;
    ep_nal_last = 1'b0;
    ep_row_end = 1'b0;
    for (int k = 0; k < Lanes; k++) begin
      if (mux_valid[k]) begin
        ep_au_first = ep_au_first || mux_byte[k].au_first;
        ep_nal_last = ep_nal_last || mux_byte[k].nal_last;
        ep_row_end  = ep_row_end || mux_byte[k].row_end;
        if (!mux_byte[k].no_ep && (ep_zero_count == 2'd2) && (mux_byte[k].value <= 8'h03)) begin
          ep_data[ep_count] = 8'h03;
          ep_no_ep[ep_count] = 1'b1;
          ep_count = ep_count + EpCountW'(1);
          ep_zero_count = '0;
          ep_inserted = 1'b1;
        end
        ep_data[ep_count] = mux_byte[k].value;
        ep_no_ep[ep_count] = mux_byte[k].no_ep;
        ep_count = ep_count + EpCountW'(1);
        ep_zero_count = zero_count_next(ep_zero_count, mux_byte[k].value, mux_byte[k].no_ep);
      end
    end
  end

  assign ep_load   = !ep_valid_q || pack_take;
  assign mux_ready = ep_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ep_valid_q <= 1'b0;
      ep_data_q <= '0;
      ep_no_ep_q <= '0;
      ep_count_q <= '0;
      ep_au_first_q <= 1'b0;
      ep_nal_last_q <= 1'b0;
      ep_row_end_q <= 1'b0;
      zero_count_q <= '0;
    end else if (clear_i) begin
      ep_valid_q   <= 1'b0;
      ep_count_q   <= '0;
      zero_count_q <= '0;
    end else if (ep_load) begin
      ep_valid_q <= mux_valid[0];
      ep_data_q <= ep_data;
      ep_no_ep_q <= ep_no_ep;
      ep_count_q <= ep_count;
      ep_au_first_q <= ep_au_first;
      ep_nal_last_q <= ep_nal_last;
      ep_row_end_q <= ep_row_end;
      zero_count_q <= ep_zero_count;
    end
  end

  // Packing into words
  logic      [             63:0] acc_data_q;
  logic      [              3:0] acc_count_q;
  logic                          acc_au_first_q;
  logic                          spill_q;
  logic                          spill_row_end_q;
  logic                          out_valid_q;
  out_word_t                     out_word_q;
  logic                          out_free;
  logic      [8*WindowBytes-1:0] window;
  logic      [              3:0] total;
  logic                          pack_close;

  assign out_free = !out_valid_q || word_ready_i;
  assign pack_take = ep_valid_q && out_free && !spill_q;
  assign window     = {32'd0, acc_data_q} |
                      ((8 * WindowBytes)'(ep_data_q) << (7'd8 * {3'd0, acc_count_q}));
  assign total = acc_count_q + {1'b0, ep_count_q};
  assign pack_close = (total >= 4'd8) || ep_nal_last_q;

  // A NAL unit that ends past a full word leaves its last bytes as a spill,
  // which goes out in the next free cycle while the packer takes nothing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_data_q <= '0;
      acc_count_q <= '0;
      acc_au_first_q <= 1'b0;
      spill_q <= 1'b0;
      spill_row_end_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_word_q <= '0;
    end else if (clear_i) begin
      acc_data_q <= '0;
      acc_count_q <= '0;
      acc_au_first_q <= 1'b0;
      spill_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (out_valid_q && word_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (spill_q && out_free) begin
        out_valid_q <= 1'b1;
        out_word_q.data <= acc_data_q;
        out_word_q.count <= acc_count_q;
        out_word_q.au_first <= 1'b0;
        out_word_q.nal_last <= 1'b1;
        out_word_q.row_end <= spill_row_end_q;
        acc_data_q <= '0;
        acc_count_q <= '0;
        spill_q <= 1'b0;
      end else if (pack_take) begin
        if (pack_close) begin
          out_valid_q <= 1'b1;
          out_word_q.data <= window[63:0];
          out_word_q.count <= (total > 4'd8) ? 4'd8 : total;
          out_word_q.au_first <= acc_au_first_q || ep_au_first_q;
          out_word_q.nal_last <= ep_nal_last_q && (total <= 4'd8);
          out_word_q.row_end <= ep_row_end_q && (total <= 4'd8);
          acc_data_q <= {32'd0, window[95:64]};
          acc_count_q <= (total > 4'd8) ? total - 4'd8 : 4'd0;
          acc_au_first_q <= 1'b0;
          spill_q <= ep_nal_last_q && (total > 4'd8);
          spill_row_end_q <= ep_row_end_q;
        end else begin
          acc_data_q <= window[63:0];
          acc_count_q <= total;
          acc_au_first_q <= acc_au_first_q || ep_au_first_q;
        end
      end
    end
  end

  assign word_valid_o = out_valid_q;
  assign word_o = out_word_q;
  assign idle_o = !run_valid_q && !ep_valid_q && (acc_count_q == '0) && !spill_q && !out_valid_q;

  `ALR_ASSERT_HANDSHAKE(nal_word, word_valid_o, word_ready_i, word_o, clk_i, rst_ni, clear_i)
  `ALR_ASSERT(nal_count_range, acc_count_q <= 4'd7)
  `ALR_ASSERT(nal_spill_short, spill_q |-> acc_count_q != '0 && acc_count_q <= 4'd4)
  `ALR_ASSERT(nal_ep_count, ep_valid_q |-> ep_count_q != '0 && ep_count_q <= EpCountW'(EpBytes))
  `ALR_ASSERT(nal_lanes_packed, (mux_valid & (mux_valid + Lanes'(1))) == '0)
`ifndef SYNTHESIS
  // Independent check on the bytes that leave emulation prevention
  logic [1:0] out_zero_count_q;
  logic [1:0] out_zero_count;
  logic       out_start_code;

  always_comb begin
    out_zero_count = out_zero_count_q;
    out_start_code = 1'b0;
    for (int i = 0; i < EpBytes; i++) begin
      if (EpCountW'(i) < ep_count_q) begin
        if (!ep_no_ep_q[i] && (out_zero_count == 2'd2) && (ep_data_q[i] <= 8'h03)) begin
          out_start_code = 1'b1;
        end
        out_zero_count = zero_count_next(out_zero_count, ep_data_q[i], ep_no_ep_q[i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_zero_count_q <= '0;
    end else if (clear_i) begin
      out_zero_count_q <= '0;
    end else if (pack_take) begin
      out_zero_count_q <= out_zero_count;
    end
  end

  `ALR_ASSERT(nal_no_start_code, pack_take |-> !out_start_code)
`endif
  `ALR_ASSERT(nal_word_count, word_valid_o |-> word_o.count != '0 && word_o.count <= 4'd8)
  `ALR_ASSERT(nal_word_short_end, word_valid_o && word_o.count != 4'd8 |-> word_o.nal_last)
  `ALR_COVER(nal_ep_inserted, ep_inserted && ep_load)
  `ALR_COVER(nal_three_lanes, exp_valid[2] && exp_accept)
  `ALR_COVER(nal_two_events, exp_accept && run_valid_q && evt_ready_o && exp_valid[1])
  `ALR_COVER(nal_spill, spill_q)
  `ALR_COVER(nal_long_run, run_valid_q && run_left_q.run_left > RunW'(16))
  `ALR_ASSERT(nal_tail_not_last, evt_valid_i && evt_i.has_tail |-> !evt_i.last)

endmodule
