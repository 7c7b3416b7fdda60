// NAL byte path of alr_cabac: expands the coder's byte runs and tail bytes, merges header
// and slice data bytes in stream order, inserts emulation prevention bytes
// and packs the bytes into 8-byte words, starting a new word at every NAL
// unit. Each step takes one byte a cycle.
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

  // Run expansion
  logic                  run_valid_q;
  coder_evt_t            run_evt_q;
  logic                  run_byte_sent_q;
  logic       [RunW-1:0] run_left_q;
  logic                  exp_valid;
  logic       [     7:0] exp_value;
  logic                  exp_last;
  logic                  exp_final;
  logic                  exp_take;

  // Byte, then the run, then the tail byte
  always_comb begin
    exp_valid = run_valid_q;
    if (!run_byte_sent_q && run_evt_q.has_byte) begin
      exp_value = run_evt_q.byte_value;
      exp_final = (run_evt_q.run_len == '0) && !run_evt_q.has_tail;
    end else if (run_left_q != '0) begin
      exp_value = run_evt_q.run_value;
      exp_final = (run_left_q == RunW'(1)) && !run_evt_q.has_tail;
    end else begin
      exp_value = run_evt_q.tail_value;
      exp_final = 1'b1;
    end
    exp_last = exp_final && run_evt_q.last;
  end

  assign evt_ready_o = !run_valid_q || (exp_take && exp_final);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_valid_q <= 1'b0;
      run_evt_q <= '0;
      run_byte_sent_q <= 1'b0;
      run_left_q <= '0;
    end else if (clear_i) begin
      run_valid_q <= 1'b0;
      run_byte_sent_q <= 1'b0;
      run_left_q <= '0;
    end else begin
      if (evt_valid_i && evt_ready_o) begin
        run_valid_q <= evt_i.has_byte || (evt_i.run_len != '0) || evt_i.has_tail;
        run_evt_q <= evt_i;
        run_byte_sent_q <= !evt_i.has_byte;
        run_left_q <= evt_i.run_len;
      end else if (exp_take) begin
        if (exp_final) begin
          run_valid_q <= 1'b0;
        end else if (!run_byte_sent_q && run_evt_q.has_byte) begin
          run_byte_sent_q <= 1'b1;
        end else if (run_left_q != '0) begin
          run_left_q <= run_left_q - RunW'(1);
        end
      end
    end
  end

  // Header and slice data in stream order
  logic      from_cabac_q;
  logic      mux_valid;
  nal_byte_t mux_byte;
  logic      mux_ready;

  always_comb begin
    if (from_cabac_q) begin
      mux_valid = exp_valid;
      mux_byte = '0;
      mux_byte.value = exp_value;
      mux_byte.nal_last = exp_last;
      mux_byte.row_end = exp_last;
    end else begin
      mux_valid = hdr_valid_i;
      mux_byte  = hdr_i;
    end
  end

  assign hdr_ready_o = !from_cabac_q && mux_ready;
  assign exp_take = from_cabac_q && exp_valid && mux_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      from_cabac_q <= 1'b0;
    end else if (clear_i) begin
      from_cabac_q <= 1'b0;
    end else if (mux_valid && mux_ready) begin
      if (!from_cabac_q && hdr_i.to_cabac) begin
        from_cabac_q <= 1'b1;
      end else if (from_cabac_q && exp_last) begin
        from_cabac_q <= 1'b0;
      end
    end
  end

  // Emulation prevention
  logic            ep_valid_q;
  // The header-end mark is used before emulation prevention only
  /* verilator lint_off UNUSEDSIGNAL */
  nal_byte_t       ep_byte_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [1:0] zero_count_q;
  logic            ep_insert;
  logic            ep_load;
  logic            pack_ready;

  assign ep_insert = mux_valid && !mux_byte.no_ep && (zero_count_q == 2'd2) &&
                     (mux_byte.value <= 8'h03);
  assign ep_load = !ep_valid_q || pack_ready;
  assign mux_ready = ep_load && !ep_insert;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ep_valid_q <= 1'b0;
      ep_byte_q <= '0;
      zero_count_q <= '0;
    end else if (clear_i) begin
      ep_valid_q   <= 1'b0;
      zero_count_q <= '0;
    end else if (ep_load) begin
      ep_valid_q <= mux_valid;
      if (ep_insert) begin
        ep_byte_q <= '0;
        ep_byte_q.value <= 8'h03;
        ep_byte_q.no_ep <= 1'b1;
        zero_count_q <= '0;
      end else if (mux_valid) begin
        ep_byte_q <= mux_byte;
        if (mux_byte.no_ep || (mux_byte.value != 8'h00)) begin
          zero_count_q <= '0;
        end else if (zero_count_q != 2'd2) begin
          zero_count_q <= zero_count_q + 2'd1;
        end
      end
    end
  end

  // Packing into words
  logic      [63:0] acc_data_q;
  logic      [ 3:0] acc_count_q;
  logic             acc_au_first_q;
  logic             out_valid_q;
  out_word_t        out_word_q;
  logic             pack_take;
  logic             pack_close;
  logic      [63:0] acc_data_new;

  assign pack_ready = !out_valid_q || word_ready_i;
  assign pack_take  = ep_valid_q && pack_ready;
  assign pack_close = (acc_count_q == 4'd7) || ep_byte_q.nal_last;

  always_comb begin
    acc_data_new = acc_data_q;
    acc_data_new[8*acc_count_q[2:0]+:8] = ep_byte_q.value;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_data_q <= '0;
      acc_count_q <= '0;
      acc_au_first_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_word_q <= '0;
    end else if (clear_i) begin
      acc_data_q <= '0;
      acc_count_q <= '0;
      acc_au_first_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (out_valid_q && word_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (pack_take) begin
        if (pack_close) begin
          out_valid_q <= 1'b1;
          out_word_q.data <= acc_data_new;
          out_word_q.count <= acc_count_q + 4'd1;
          out_word_q.au_first <= acc_au_first_q || ep_byte_q.au_first;
          out_word_q.nal_last <= ep_byte_q.nal_last;
          out_word_q.row_end <= ep_byte_q.row_end;
          acc_data_q <= '0;
          acc_count_q <= '0;
          acc_au_first_q <= 1'b0;
        end else begin
          acc_data_q <= acc_data_new;
          acc_count_q <= acc_count_q + 4'd1;
          acc_au_first_q <= acc_au_first_q || ep_byte_q.au_first;
        end
      end
    end
  end

  assign word_valid_o = out_valid_q;
  assign word_o = out_word_q;
  assign idle_o = !run_valid_q && !ep_valid_q && (acc_count_q == '0) && !out_valid_q;

  // A soft reset clears both sides of these internal handshakes, so it may withdraw an offer
  `ALR_ASSERT_HANDSHAKE(nal_word, word_valid_o && !clear_i, word_ready_i, word_o)
  `ALR_ASSERT(nal_count_range, acc_count_q <= 4'd7)
`ifndef SYNTHESIS
  // Independent check on the bytes that leave emulation prevention
  logic [1:0] out_zero_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_zero_count_q <= '0;
    end else if (clear_i) begin
      out_zero_count_q <= '0;
    end else if (pack_take) begin
      if (ep_byte_q.no_ep || (ep_byte_q.value != 8'h00)) begin
        out_zero_count_q <= '0;
      end else if (out_zero_count_q != 2'd2) begin
        out_zero_count_q <= out_zero_count_q + 2'd1;
      end
    end
  end

  `ALR_ASSERT(nal_no_start_code,
              pack_take && !ep_byte_q.no_ep && out_zero_count_q == 2'd2 |-> ep_byte_q.value > 8'h03)
`endif
  `ALR_ASSERT(nal_word_count, word_valid_o |-> word_o.count != '0 && word_o.count <= 4'd8)
  `ALR_ASSERT(nal_word_short_end, word_valid_o && word_o.count != 4'd8 |-> word_o.nal_last)
  `ALR_COVER(nal_ep_inserted, ep_insert && ep_load)
  `ALR_COVER(nal_long_run, run_valid_q && run_left_q > RunW'(16))
  `ALR_COVER(nal_tail_byte, exp_take && run_byte_sent_q && run_left_q == '0 && run_evt_q.has_tail)
  `ALR_ASSERT(nal_tail_not_last, evt_valid_i && evt_i.has_tail |-> !evt_i.last)

endmodule
