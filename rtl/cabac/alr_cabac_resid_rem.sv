// Remaining levels of one sub-block for the residual coder. When the
// greater-1 flags start, the levels alone tell which of them code a
// coeff_abs_level_remaining, and we turn those into codewords through a
// select stage and a codeword stage while the flags and signs are sent.
`include "alr_assert.svh"

module alr_cabac_resid_rem
  import alr_pkg::*;
  import alr_cabac_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic [    15:0]       sig_i,
    input  logic [    15:0][15:0] abs_i,
    input  logic                  start_i,
    input  logic                  phase_i,
    input  logic                  str_free_i,
    output logic                  pending_o,
    output logic                  sel_valid_o,
    output logic                  sel_take_o,
    output logic [StrW-1:0]       sel_str_o,
    output logic [     5:0]       sel_len_o
);
  // Which levels code a remaining value follows from the levels alone, so it
  // is set when the greater-1 flags start, and the codewords fill meanwhile
  logic [15:0] need_rem_q;
  logic [15:0] rem_visited_q;
  logic        rem_gt2_valid_q;
  logic [ 3:0] rem_gt2_n_q;
  logic [15:0] flag_visited;
  logic        flag_gt2_valid;
  logic [ 3:0] flag_gt2_n;
  logic [15:0] flag_need_rem;

  always_comb begin
    logic [3:0] seen;
    seen = '0;
    flag_visited = '0;
    flag_gt2_valid = 1'b0;
    flag_gt2_n = '0;
    for (int n = 15; n >= 0; n--) begin
      if (sig_i[n] && (seen != 4'd8)) begin
        flag_visited[n] = 1'b1;
        seen = seen + 4'd1;
        if (!flag_gt2_valid && (abs_i[n] > 16'd1)) begin
          flag_gt2_valid = 1'b1;
          flag_gt2_n = 4'(n);
        end
      end
    end
    for (int n = 0; n < 16; n++) begin
      if (!flag_visited[n]) flag_need_rem[n] = sig_i[n];
      else if (flag_gt2_valid && (4'(n) == flag_gt2_n)) flag_need_rem[n] = (abs_i[n] > 16'd2);
      else flag_need_rem[n] = (abs_i[n] > 16'd1);
    end
  end

  // Select stage and codeword stage
  logic [ 2:0] rice_q;
  logic        sel_valid_q;
  logic [ 4:0] sel_ones_q;
  logic [ 4:0] sel_suffix_len_q;
  logic [16:0] sel_suffix_q;
  logic [ 3:0] rem_n;
  logic [15:0] rem_base;
  logic [15:0] rem_value;
  logic [ 4:0] rem_ones;
  logic [ 4:0] rem_suffix_len;
  logic [16:0] rem_suffix;
  logic [ 2:0] rice_next;
  logic        sel_fill;

  always_comb begin
    rem_n = '0;
    for (int n = 0; n < 16; n++) begin
      if (need_rem_q[n]) rem_n = 4'(n);
    end
    if (!rem_visited_q[rem_n]) rem_base = 16'd1;
    else if (rem_gt2_valid_q && (rem_n == rem_gt2_n_q)) rem_base = 16'd3;
    else rem_base = 16'd2;
    rem_value = abs_i[rem_n] - rem_base;
    rice_next = rice_q;
    if ((rice_q != 3'd4) && ({1'b0, abs_i[rem_n]} > (17'd3 << rice_q))) begin
      rice_next = rice_q + 3'd1;
    end
  end

  // coeff_abs_level_remaining: unary prefix, then k bits, or EGk+1 after four ones
  always_comb begin
    logic [16:0] escape;
    logic [ 4:0] escape_msb;
    rem_ones = 5'(rem_value >> rice_q);
    rem_suffix_len = 5'(rice_q);
    rem_suffix = 17'(rem_value) & ((17'd1 << rice_q) - 17'd1);
    escape = 17'(rem_value) - (17'd4 << rice_q) + (17'd2 << rice_q);
    escape_msb = '0;
    for (int b = 0; b < 17; b++) begin
      if (escape[b]) escape_msb = 5'(b);
    end
    if ((rem_value >> rice_q) >= 16'd4) begin
      rem_ones = 5'd4 + escape_msb - 5'(rice_q) - 5'd1;
      rem_suffix_len = escape_msb;
      rem_suffix = escape & ((17'd1 << escape_msb) - 17'd1);
    end
  end

  assign sel_take_o = phase_i && sel_valid_q && str_free_i;
  assign sel_fill   = phase_i && (need_rem_q != '0) && (!sel_valid_q || sel_take_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_rem_q <= '0;
      rem_visited_q <= '0;
      rem_gt2_valid_q <= 1'b0;
      rem_gt2_n_q <= '0;
      rice_q <= '0;
      sel_valid_q <= 1'b0;
      sel_ones_q <= '0;
      sel_suffix_len_q <= '0;
      sel_suffix_q <= '0;
    end else if (clear_i) begin
      sel_valid_q <= 1'b0;
    end else begin
      if (sel_take_o) begin
        sel_valid_q <= 1'b0;
      end
      if (sel_fill) begin
        sel_valid_q <= 1'b1;
        sel_ones_q <= rem_ones;
        sel_suffix_len_q <= rem_suffix_len;
        sel_suffix_q <= rem_suffix;
        rice_q <= rice_next;
        need_rem_q[rem_n] <= 1'b0;
      end
      // The flags of a sub-block start, and with them the remaining levels
      if (start_i) begin
        need_rem_q <= flag_need_rem;
        rem_visited_q <= flag_visited;
        rem_gt2_valid_q <= flag_gt2_valid;
        rem_gt2_n_q <= flag_gt2_n;
        rice_q <= '0;
        sel_valid_q <= 1'b0;
      end
    end
  end

  // Codeword of the selected level: ones, a zero, then the suffix
  always_comb begin
    sel_str_o = ~({StrW{1'b1}} >> sel_ones_q);
    sel_str_o = sel_str_o | (StrW'(sel_suffix_q) << (7'(StrW) - 7'(sel_ones_q) - 7'd1 -
        7'(sel_suffix_len_q)));
  end

  assign sel_len_o   = 6'(sel_ones_q) + 6'd1 + 6'(sel_suffix_len_q);
  assign sel_valid_o = sel_valid_q;
  assign pending_o   = (need_rem_q != '0);

  `ALR_COVER(resid_escape, sel_fill && rem_ones > 5'd4)
  `ALR_COVER(resid_rice_max, rice_q == 3'd4)

endmodule
