// Start-code emulation properties of the NAL writer, read from its output words
module alr_cabac_nal_sva
  import alr_cabac_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      clear_i,
    input logic      word_valid_o,
    input logic      word_ready_i,
    input out_word_t word_o
);

  // Every NAL unit starts a new word, so the parse restarts after a word with nal_last
  typedef struct packed {
    logic       payload;
    logic [1:0] zeros;
    logic       after_ep;
    logic       escaped;
    logic       bad_prefix;
    logic       emulation;
    logic       bad_escape;
  } parse_t;

  function automatic parse_t parse_byte(input parse_t state, input logic [7:0] value);
    parse_t next;
    next = state;
    if (!state.payload) begin
      // Prefix: zero bytes, then 0x01 after at least two of them
      if (value == 8'h01) begin
        next.bad_prefix = state.bad_prefix || (state.zeros < 2'd2);
        next.payload = 1'b1;
        next.zeros = '0;
      end else if (value == 8'h00) begin
        next.zeros = (state.zeros == 2'd3) ? 2'd3 : state.zeros + 2'd1;
      end else begin
        next.bad_prefix = 1'b1;
      end
    end else begin
      next.bad_escape = state.bad_escape || (state.after_ep && (value > 8'h03));
      next.after_ep   = 1'b0;
      if (state.zeros == 2'd2) begin
        next.emulation = state.emulation || (value < 8'h03);
        next.after_ep = (value == 8'h03);
        next.escaped = state.escaped || (value == 8'h03);
        next.zeros = '0;
      end else if (value == 8'h00) begin
        next.zeros = state.zeros + 2'd1;
      end else begin
        next.zeros = '0;
      end
    end
    return next;
  endfunction

  // Only the bytes matter here, the flags of the word are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic parse_t parse_word(input parse_t state, input out_word_t word);
    parse_t next;
    next = state;
    for (int i = 0; i < 8; i++) begin
      if (4'(i) < word.count) begin
        next = parse_byte(next, word.data[8*i+:8]);
      end
    end
    return next;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  parse_t state_q;
  parse_t state_word;
  logic   take;

  assign take = word_valid_o && word_ready_i;
  assign state_word = parse_word(state_q, word_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else if (clear_i) begin
      state_q <= '0;
    end else if (take) begin
      state_q <= word_o.nal_last ? '0 : state_word;
    end
  end

  nal_no_emulation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !take || !state_word.emulation);

  nal_escape_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !take || !state_word.bad_escape);

  nal_prefix_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !take || !state_word.bad_prefix);

  nal_end_in_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(take && word_o.nal_last) || state_word.payload);

  nal_escaped_cover :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  take && word_o.nal_last && state_word.payload && state_word.escaped);

endmodule

bind alr_cabac_nal alr_cabac_nal_sva u_nal_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (clear_i),
    .word_valid_o(word_valid_o),
    .word_ready_i(word_ready_i),
    .word_o      (word_o)
);
