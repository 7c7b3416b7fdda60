// Range and outstanding-bit properties of the arithmetic coder
module alr_cabac_arith_sva
  import alr_cabac_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            clear_i,
    input logic            start_take,
    input logic            cmd_take,
    input logic            adv,
    input logic            c_extract,
    input logic            c_extract_two,
    input logic [     3:0] c_op_shift,
    input logic            d_drain_q,
    input logic [     8:0] range_q,
    input logic [    27:0] low_q,
    input logic [     4:0] pend_q,
    input logic [     2:0] flush_q,
    input logic            a_valid_q,
    input logic            c_valid_q,
    input logic [     3:0] c_shift_q,
    input logic [    19:0] c_addend_q,
    input logic            d_valid_q,
    input logic            d_two_q,
    input logic            d_carry,
    input logic [RunW-1:0] held_count_q
);

  // Commands, coded bits and extracted bytes since the segment start or the
  // last drain. The counters are wide enough for any segment the S4 budget allows.
  localparam int unsigned CountW = 32;
  localparam int unsigned WideW = CountW + 8;

  logic              restart;
  logic [CountW-1:0] cmd_count_q;
  logic [CountW-1:0] bit_count_q;
  logic [CountW-1:0] byte_count_q;
  logic [CountW-1:0] in_flight;
  logic [CountW-1:0] flush_bits;

  assign restart = clear_i || start_take || (adv && d_drain_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_count_q  <= '0;
      bit_count_q  <= '0;
      byte_count_q <= '0;
    end else if (restart) begin
      cmd_count_q  <= '0;
      bit_count_q  <= '0;
      byte_count_q <= '0;
    end else begin
      cmd_count_q <= cmd_count_q + CountW'(cmd_take);
      if (adv) begin
        bit_count_q  <= bit_count_q + CountW'(c_op_shift);
        byte_count_q <= byte_count_q + CountW'(c_extract) + CountW'(c_extract_two);
      end
    end
  end

  assign in_flight  = CountW'(a_valid_q) + CountW'(c_valid_q);
  assign flush_bits = (flush_q == 3'd2) ? CountW'(2) : (flush_q >= 3'd3) ? CountW'(9) : '0;

  arith_range_norm :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (range_q >= 9'd256) && (range_q <= 9'd510));

  // At most 18 bits wait in low, and nothing sits above the next byte and its carry
  arith_pend_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pend_q <= 5'd18);

  arith_low_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (low_q >> (6'(pend_q) + 6'd10)) == '0);

  // Outside a flush, low plus range stays within 2^(pend+10) once the operation
  // waiting in stage C is applied, since range_q already includes it
  logic [47:0] low_ahead;
  logic [ 5:0] pend_ahead;
  logic        interval_ok;

  assign low_ahead   = c_valid_q ? ((48'(low_q) << c_shift_q) + 48'(c_addend_q)) : 48'(low_q);
  assign pend_ahead  = c_valid_q ? 6'(pend_q) + 6'(c_shift_q) : 6'(pend_q);
  assign interval_ok = (low_ahead + 48'(range_q)) <= (48'd1 << (pend_ahead + 6'd10));

  // Flush states 1 to 4 are stop, pad, bytes and drain. The pad clears the bits
  // under the stop bit and aligns pend to a byte, so every flushed bit has left
  // low when the drain starts.
  arith_flush_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_q <= 3'd4);

  arith_flush_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (flush_q < 3'd2) || (!a_valid_q && ((flush_q == 3'd2) || !c_valid_q)));

  arith_drain_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_drain_q == (flush_q == 3'd4));

  arith_flush_pad :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (flush_q != 3'd2) || (pend_q >= 4'd2));

  arith_flush_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (flush_q != 3'd3) ||
                   ((pend_q[2:0] == '0) && (low_q[8:0] == '0) && ((pend_q != '0) || (low_q == '0))));

  arith_flush_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (flush_q != 3'd4) || ((pend_q == '0) && (low_q == '0)));

  // A command shifts low by at most eleven bits: seven for a regular bin and four
  // for the bypass bins after it
  arith_stage_c_shift :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !c_valid_q || (c_shift_q <= 4'd11));

  // The waiting operation never adds more than the range it was coded with, scaled
  arith_stage_c_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !c_valid_q || ((32'(c_addend_q) + 32'(range_q)) <= (32'd510 << c_shift_q)));

  arith_interval :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (flush_q != 3'd0) || interval_ok);

  // Bits either wait in low or have left as bytes, a command codes at most eleven
  // bits and the flush adds nine, and every held byte has been extracted. So
  // the FF run never exceeds twice the commands of the segment plus two.
  arith_bit_account :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (WideW'(byte_count_q) * 8) + WideW'(pend_q) == WideW'(bit_count_q));

  arith_bit_supply :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   WideW'(bit_count_q) + (11 * WideW'(in_flight)) <=
                   (11 * WideW'(cmd_count_q)) + WideW'(flush_bits));

  arith_held_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   WideW'(held_count_q) + WideW'(d_valid_q) + WideW'(d_valid_q && d_two_q) <=
                   WideW'(byte_count_q));

  arith_run_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   WideW'(held_count_q) <= (2 * WideW'(cmd_count_q)) + WideW'(2));

  // Before the first byte of a segment, low plus range stays within 2^(pend+9),
  // so the first byte can never take a carry
  logic first_ok;

  assign first_ok = (flush_q == 3'd0) ?
                    ((low_ahead + 48'(range_q)) <= (48'd1 << (pend_ahead + 6'd9))) :
                    (48'(low_q) < (48'd1 << (6'(pend_q) + 6'd9)));

  arith_first_byte :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (byte_count_q != '0) || first_ok);

  arith_held_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (held_count_q != '0) ||
                   (WideW'(byte_count_q) == WideW'(d_valid_q) + WideW'(d_valid_q && d_two_q)));

  arith_carry_has_byte :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(d_valid_q && d_carry) || (held_count_q != '0));

  arith_carry_cover :
  cover property (@(posedge clk_i) disable iff (!rst_ni) d_valid_q && d_carry);

endmodule

bind alr_cabac_arith alr_cabac_arith_sva u_arith_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (clear_i),
    .start_take   (start_take),
    .cmd_take     (cmd_take),
    .adv          (adv),
    .c_extract    (c_extract),
    .c_extract_two(c_extract_two),
    .c_op_shift   (c_op_shift),
    .d_drain_q    (d_drain_q),
    .range_q      (range_q),
    .low_q        (low_q),
    .pend_q       (pend_q),
    .flush_q      (flush_q),
    .a_valid_q    (a_valid_q),
    .c_valid_q    (c_valid_q),
    .c_shift_q    (c_shift_q),
    .c_addend_q   (c_addend_q),
    .d_valid_q    (d_valid_q),
    .d_two_q      (d_two_q),
    .d_carry      (d_lead_q[8]),
    .held_count_q (held_count_q)
);
