// Context store and binary arithmetic coder of alr_cabac.
// A bin command reads its context in stage A, stage B updates range and
// context and turns the regular bin and the bypass bins that follow it into
// one shift and one addend for low, stage C applies them to low and takes out
// one or two bytes whenever eight or sixteen bits are pending, and stage D
// resolves carries by holding back the last byte and counting the FF bytes
// behind it. All four stages move together, so the coder stalls as a whole
// only when its event FIFO is full.
`include "alr_assert.svh"

module alr_cabac_arith
  import alr_cabac_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              clear_i,
    input logic              init_p_slice_i,
    input logic signed [6:0] slice_qp_i,

    input  logic     cmd_valid_i,
    output logic     cmd_ready_o,
    input  bin_cmd_t cmd_i,

    output logic       evt_valid_o,
    input  logic       evt_ready_i,
    output coder_evt_t evt_o,

    output logic        ctu_done_o,
    output logic [23:0] ctu_bits_o,
    output logic        idle_o
);

  localparam int unsigned LowW = 28;
  localparam int unsigned PendW = 5;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned AddendW = 20;
  // A regular bin shifts by at most 7 and four bypass bins by 4
  localparam int unsigned MaxShift = 11;
  // At most 7 bits stay after a take-out, so 7 + MaxShift are ever pending
  localparam int unsigned MaxPend = 18;
  localparam int unsigned EvtDepth = 4;

  typedef enum logic [2:0] {
    FlushIdle,
    FlushStop,
    FlushPad,
    FlushBytes,
    FlushDrain
  } flush_state_e;

  // Context store
  logic         [                   6:0] ctx_q         [NumCtx];

  // Stage A
  logic                                  a_valid_q;
  // The init flag only matters for start commands, which stay out of stage A
  /* verilator lint_off UNUSEDSIGNAL */
  bin_cmd_t                              a_cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [                   6:0] a_state_q;

  // Stage B
  logic         [                   8:0] range_q;
  logic         [                  23:0] ctu_shift_q;
  logic                                  b_ctx_we;
  logic         [                   6:0] b_state_new;
  logic         [            ShiftW-1:0] b_shift;
  logic         [           AddendW-1:0] b_addend;
  logic         [                   8:0] b_range_new;

  // Stage C
  logic                                  c_valid_q;
  logic         [            ShiftW-1:0] c_shift_q;
  logic         [           AddendW-1:0] c_addend_q;
  logic                                  c_row_end_q;
  logic         [              LowW-1:0] low_q;
  logic         [             PendW-1:0] pend_q;
  flush_state_e                          flush_q;
  logic         [                  23:0] flush_bits_q;

  // Stage D
  logic                                  d_valid_q;
  logic         [                   8:0] d_lead_q;
  logic                                  d_two_q;
  logic         [                   7:0] d_second_q;
  logic                                  d_drain_q;
  logic         [                   7:0] held_byte_q;
  logic         [              RunW-1:0] held_count_q;

  // Initialization
  logic                                  init_busy_q;
  logic         [              CtxW-1:0] init_idx_q;
  logic                                  init_stage_q;
  logic         [              CtxW-1:0] init_wr_idx_q;
  logic         [                   7:0] init_value_q;
  logic         [                   6:0] init_state;

  // Event FIFO
  logic                                  evt_push;
  coder_evt_t                            evt_in;
  logic                                  evt_room;
  // The FIFO fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [$clog2(EvtDepth+1)-1:0] evt_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                  adv;
  logic                                  pipe_empty;
  logic                                  start_take;
  logic                                  cmd_take;

  assign adv = evt_room;
  assign pipe_empty = !a_valid_q && !c_valid_q && (flush_q == FlushIdle) && !d_valid_q &&
                      !d_drain_q;

  // Start waits for the previous segment's flush and for an empty pipeline
  assign start_take = cmd_valid_i && (cmd_i.kind == CmdStart) && adv && pipe_empty && !init_busy_q;
  assign cmd_take = cmd_valid_i && (cmd_i.kind != CmdStart) && adv && !init_busy_q &&
                    (flush_q == FlushIdle);
  assign cmd_ready_o = start_take || cmd_take;

  // Stage A: context read with forwarding from stage B
  logic [6:0] a_state_d;

  always_comb begin
    a_state_d = (cmd_i.ctx < CtxW'(NumCtx)) ? ctx_q[cmd_i.ctx] : '0;
    if (b_ctx_we && (a_cmd_q.ctx == cmd_i.ctx)) begin
      a_state_d = b_state_new;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_cmd_q   <= '0;
      a_state_q <= '0;
    end else if (clear_i) begin
      a_valid_q <= 1'b0;
    end else if (adv) begin
      a_valid_q <= cmd_take;
      if (cmd_take) begin
        a_cmd_q   <= cmd_i;
        a_state_q <= a_state_d;
      end
    end
  end

  // Stage B: range, context and the low operation
  logic [5:0] b_pstate;
  logic       b_mps;
  logic [7:0] b_lps;
  logic [8:0] b_rmps;
  logic [8:0] b_rterm;
  logic [2:0] b_lps_shift;

  assign b_pstate = a_state_q[5:0];
  assign b_mps = a_state_q[6];
  assign b_lps = RangeLps[b_pstate][{~range_q[7:6], 3'b000}+:8];
  assign b_rmps = range_q - {1'b0, b_lps};
  assign b_rterm = range_q - 9'd2;

  always_comb begin
    if (b_lps[7]) b_lps_shift = 3'd1;
    else if (b_lps[6]) b_lps_shift = 3'd2;
    else if (b_lps[5]) b_lps_shift = 3'd3;
    else if (b_lps[4]) b_lps_shift = 3'd4;
    else if (b_lps[3]) b_lps_shift = 3'd5;
    else if (b_lps[2]) b_lps_shift = 3'd6;
    else b_lps_shift = 3'd7;
  end

  // The bypass bins of a command go after its regular bin, at the new range
  logic [        8:0] b_bypass_range;
  logic [       12:0] b_bypass_addend;
  logic [ ShiftW-1:0] b_first_shift;
  logic [AddendW-1:0] b_first_addend;

  assign b_bypass_range  = (a_cmd_q.kind == CmdRegular) ? b_range_new : range_q;
  assign b_bypass_addend = 13'(b_bypass_range * a_cmd_q.bypass_value);

  always_comb begin
    b_ctx_we = 1'b0;
    b_state_new = a_state_q;
    b_first_shift = '0;
    b_first_addend = '0;
    b_range_new = range_q;
    if (a_valid_q) begin
      case (a_cmd_q.kind)
        CmdRegular: begin
          b_ctx_we = 1'b1;
          if (a_cmd_q.bin == b_mps) begin
            b_state_new = {b_mps, (b_pstate == 6'd62) ? 6'd62 : b_pstate + 6'd1};
            if (b_rmps[8]) begin
              b_range_new = b_rmps;
            end else begin
              b_first_shift = ShiftW'(1);
              b_range_new   = {b_rmps[7:0], 1'b0};
            end
          end else begin
            b_state_new = {(b_pstate == 6'd0) ? !b_mps : b_mps, TransLps[b_pstate]};
            b_first_shift = ShiftW'(b_lps_shift);
            b_range_new = 9'({b_lps, 1'b0} << (b_lps_shift - 3'd1));
            b_first_addend = AddendW'({7'd0, b_rmps} << b_lps_shift);
          end
        end
        CmdTerm: begin
          if (a_cmd_q.bin) begin
            b_first_shift = ShiftW'(7);
            b_first_addend = AddendW'({7'd0, b_rterm} << 7);
            b_range_new = 9'd256;
          end else if (b_rterm[8]) begin
            b_range_new = b_rterm;
          end else begin
            b_first_shift = ShiftW'(1);
            b_range_new   = {b_rterm[7:0], 1'b0};
          end
        end
        default: ;
      endcase
    end
  end

  // Bypass commands and the bypass bins of regular commands
  always_comb begin
    b_shift  = b_first_shift;
    b_addend = b_first_addend;
    if (a_valid_q && ((a_cmd_q.kind == CmdRegular) || (a_cmd_q.kind == CmdBypass))) begin
      b_shift  = b_first_shift + ShiftW'(a_cmd_q.count);
      b_addend = (b_first_addend << a_cmd_q.count) + AddendW'(b_bypass_addend);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_q <= 9'd510;
      ctu_shift_q <= '0;
      c_valid_q <= 1'b0;
      c_shift_q <= '0;
      c_addend_q <= '0;
      c_row_end_q <= 1'b0;
    end else if (clear_i) begin
      range_q <= 9'd510;
      ctu_shift_q <= '0;
      c_valid_q <= 1'b0;
      c_row_end_q <= 1'b0;
    end else if (start_take) begin
      range_q <= 9'd510;
      ctu_shift_q <= '0;
    end else if (adv) begin
      c_valid_q   <= a_valid_q;
      c_shift_q   <= b_shift;
      c_addend_q  <= b_addend;
      c_row_end_q <= a_valid_q && a_cmd_q.row_end;
      if (a_valid_q) begin
        range_q <= b_range_new;
        if (a_cmd_q.ctu_end) begin
          ctu_shift_q <= '0;
        end else begin
          ctu_shift_q <= ctu_shift_q + 24'(b_shift);
        end
      end
    end
  end

  // CTU bits leave here, except at a row end where the flush adds its bits
  logic [ 2:0] c_pad;
  logic        ctu_done_b;
  logic [23:0] ctu_bits_b;
  logic        ctu_done_f;

  assign ctu_done_b = adv && a_valid_q && a_cmd_q.ctu_end && !a_cmd_q.row_end;
  assign ctu_bits_b = ctu_shift_q + 24'(b_shift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_bits_q <= '0;
    end else if (adv && a_valid_q && a_cmd_q.ctu_end && a_cmd_q.row_end) begin
      flush_bits_q <= ctu_bits_b + 24'd2;
    end else if (adv && (flush_q == FlushPad)) begin
      flush_bits_q <= flush_bits_q + 24'(c_pad);
    end
  end

  assign ctu_done_o = ctu_done_b || ctu_done_f;
  assign ctu_bits_o = ctu_done_b ? ctu_bits_b : flush_bits_q;

  // Stage C: byte extraction, then the low update
  logic               c_extract;
  logic               c_extract_two;
  logic [        8:0] c_lead;
  logic [       16:0] c_lead_two;
  logic [  PendW-1:0] c_pend_kept;
  logic [   LowW-1:0] c_low_kept;
  logic [   LowW-1:0] c_low_pre;
  logic [ ShiftW-1:0] c_op_shift;
  logic [AddendW-1:0] c_op_addend;
  logic [   LowW-1:0] c_low_new;
  logic [  PendW-1:0] c_pend_new;

  // Sixteen pending bits leave as two bytes at once, so low never falls behind
  assign c_extract = (pend_q >= PendW'(8));
  assign c_extract_two = (pend_q >= PendW'(16));
  assign c_lead = 9'(low_q >> (pend_q + PendW'(1)));
  assign c_lead_two = 17'(low_q >> (pend_q - PendW'(7)));
  assign c_pend_kept = c_extract_two ? pend_q - PendW'(16) :
                       c_extract ? pend_q - PendW'(8) : pend_q;
  assign c_low_kept = c_extract ? (low_q & ((LowW'(1) << (c_pend_kept + PendW'(9))) - LowW'(1))) :
                      low_q;
  assign c_pad = 3'(4'd8 - {1'b0, c_pend_kept[2:0]});

  always_comb begin
    c_low_pre   = c_low_kept;
    c_op_shift  = '0;
    c_op_addend = '0;
    case (flush_q)
      FlushIdle: begin
        if (c_valid_q) begin
          c_op_shift  = c_shift_q;
          c_op_addend = c_addend_q;
        end
      end
      // Bit 8 of low is the last coded bit and the stop bit follows it
      FlushStop: begin
        c_low_pre  = {c_low_kept[LowW-1:9], c_low_kept[8], 1'b1, 7'd0};
        c_op_shift = ShiftW'(2);
      end
      FlushPad: begin
        c_low_pre  = {c_low_kept[LowW-1:9], 9'd0};
        c_op_shift = ShiftW'(c_pad);
      end
      default: ;
    endcase
  end

  assign c_low_new  = (c_low_pre << c_op_shift) + LowW'(c_op_addend);
  assign c_pend_new = c_pend_kept + PendW'(c_op_shift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q <= '0;
      pend_q <= '0;
      flush_q <= FlushIdle;
      d_valid_q <= 1'b0;
      d_lead_q <= '0;
      d_two_q <= 1'b0;
      d_second_q <= '0;
      d_drain_q <= 1'b0;
    end else if (clear_i) begin
      low_q <= '0;
      pend_q <= '0;
      flush_q <= FlushIdle;
      d_valid_q <= 1'b0;
      d_drain_q <= 1'b0;
    end else if (start_take) begin
      low_q  <= '0;
      pend_q <= '0;
    end else if (adv) begin
      low_q <= c_low_new;
      pend_q <= c_pend_new;
      d_valid_q <= c_extract;
      d_lead_q <= c_extract_two ? c_lead_two[16:8] : c_lead;
      d_two_q <= c_extract_two;
      d_second_q <= c_lead_two[7:0];
      d_drain_q <= 1'b0;
      case (flush_q)
        FlushIdle: if (c_valid_q && c_row_end_q) flush_q <= FlushStop;
        FlushStop: flush_q <= FlushPad;
        FlushPad: flush_q <= FlushBytes;
        FlushBytes: begin
          if (!c_extract) begin
            flush_q   <= FlushDrain;
            d_drain_q <= 1'b1;
          end
        end
        FlushDrain: flush_q <= FlushIdle;
        default: flush_q <= FlushIdle;
      endcase
    end
  end

  // The drain reaches stage D in the cycle after FlushBytes ends
  assign ctu_done_f = adv && d_drain_q;

  // Stage D: carry resolution. The first byte may carry into the held run,
  // and the second, taken from the same low, carries nothing.
  logic            d_first_out;
  logic            d_second_out;
  logic [     7:0] d_mid_byte;
  logic [RunW-1:0] d_mid_count;

  assign d_first_out  = d_valid_q && (d_lead_q != 9'h0FF) && (held_count_q != '0);
  assign d_mid_byte   = (d_lead_q != 9'h0FF) ? d_lead_q[7:0] : held_byte_q;
  assign d_mid_count  = (d_lead_q != 9'h0FF) ? RunW'(1) : held_count_q + RunW'(1);
  assign d_second_out = d_valid_q && d_two_q && (d_second_q != 8'hFF);

  always_comb begin
    evt_push = 1'b0;
    evt_in   = '0;
    if (d_drain_q) begin
      evt_push = 1'b1;
      evt_in.has_byte = 1'b1;
      evt_in.byte_value = held_byte_q;
      evt_in.run_len = held_count_q - RunW'(1);
      evt_in.run_value = 8'hFF;
      evt_in.last = 1'b1;
    end else if (d_first_out) begin
      // The second byte can only release the first, which has no run
      evt_push = 1'b1;
      evt_in.has_byte = 1'b1;
      evt_in.byte_value = held_byte_q + {7'd0, d_lead_q[8]};
      evt_in.run_len = held_count_q - RunW'(1);
      evt_in.run_value = d_lead_q[8] ? 8'h00 : 8'hFF;
      evt_in.has_tail = d_second_out;
      evt_in.tail_value = d_mid_byte;
    end else if (d_second_out) begin
      evt_push = 1'b1;
      evt_in.has_byte = 1'b1;
      evt_in.byte_value = d_mid_byte;
      evt_in.run_len = d_mid_count - RunW'(1);
      evt_in.run_value = 8'hFF;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_byte_q  <= 8'hFF;
      held_count_q <= '0;
    end else if (clear_i || start_take) begin
      held_byte_q  <= 8'hFF;
      held_count_q <= '0;
    end else if (adv) begin
      if (d_drain_q) begin
        held_byte_q  <= 8'hFF;
        held_count_q <= '0;
      end else if (d_valid_q) begin
        if (d_two_q && (d_second_q != 8'hFF)) begin
          held_byte_q  <= d_second_q;
          held_count_q <= RunW'(1);
        end else if (d_two_q) begin
          held_byte_q  <= d_mid_byte;
          held_count_q <= d_mid_count + RunW'(1);
        end else begin
          held_byte_q  <= d_mid_byte;
          held_count_q <= d_mid_count;
        end
      end
    end
  end

  alr_fifo #(
      .Width($bits(coder_evt_t)),
      .Depth(EvtDepth)
  ) u_evt_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(evt_push && adv),
      .push_ready_o(evt_room),
      .push_data_i (evt_in),
      .pop_valid_o (evt_valid_o),
      .pop_ready_i (evt_ready_i),
      .pop_data_o  (evt_o),
      .count_o     (evt_count)
  );

  // Context initialization, one context a cycle in two stages
  logic signed [ 7:0] init_slope;
  logic signed [ 7:0] init_offset;
  logic        [ 5:0] init_qp_clip;
  logic signed [14:0] init_product;
  logic signed [ 9:0] init_pre;
  logic        [ 6:0] init_pre_clip;

  assign init_slope = 8'(signed'({4'd0, init_value_q[7:4]}) * 5 - 45);
  assign init_offset = 8'(signed'({1'b0, init_value_q[3:0], 3'd0}) - 16);
  assign init_qp_clip = (slice_qp_i < 0) ? 6'd0 : (slice_qp_i > 7'sd51) ? 6'd51 : 6'(slice_qp_i);
  assign init_product = init_slope * signed'({1'b0, init_qp_clip});
  assign init_pre = 10'(init_product >>> 4) + 10'(init_offset);
  assign init_pre_clip = (init_pre < 10'sd1) ? 7'd1 : (init_pre > 10'sd126) ? 7'd126 : 7'(init_pre);
  assign init_state = (init_pre_clip > 7'd63) ? {1'b1, 6'(init_pre_clip - 7'd64)} :
                      {1'b0, 6'(7'd63 - init_pre_clip)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b0;
      init_idx_q <= '0;
      init_stage_q <= 1'b0;
      init_wr_idx_q <= '0;
      init_value_q <= '0;
    end else if (clear_i) begin
      init_busy_q  <= 1'b0;
      init_stage_q <= 1'b0;
    end else if (start_take && cmd_i.init_ctx) begin
      init_busy_q  <= 1'b1;
      init_idx_q   <= '0;
      init_stage_q <= 1'b0;
    end else if (init_busy_q) begin
      init_stage_q <= (init_idx_q < CtxW'(NumCtx));
      init_wr_idx_q <= init_idx_q;
      init_value_q <= (init_idx_q < CtxW'(NumCtx)) ?
                      (init_p_slice_i ? CtxInitP[init_idx_q] : CtxInitI[init_idx_q]) : 8'd0;
      if (init_idx_q < CtxW'(NumCtx)) begin
        init_idx_q <= init_idx_q + CtxW'(1);
      end else if (!init_stage_q) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  // Context writes from the coder and the initialization never meet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumCtx; i++) begin
        ctx_q[i] <= '0;
      end
    end else if (init_stage_q) begin
      ctx_q[init_wr_idx_q] <= init_state;
    end else if (adv && b_ctx_we) begin
      ctx_q[a_cmd_q.ctx] <= b_state_new;
    end
  end

  assign idle_o = pipe_empty && !init_busy_q && !evt_valid_o;

`ifndef SYNTHESIS
  // The flush drops the low update of up to two commands taken after a
  // terminating bin equal to 1, so only a segment start may follow it.
  logic term_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_open_q <= 1'b0;
    end else if (clear_i || start_take) begin
      term_open_q <= 1'b0;
    end else if (cmd_take && (cmd_i.kind == CmdTerm) && cmd_i.bin) begin
      term_open_q <= 1'b1;
    end
  end

  `ALR_ASSERT(arith_start_after_term, term_open_q |-> !cmd_take)
`endif

  `ALR_ASSERT(arith_range_norm, range_q >= 9'd256 && range_q <= 9'd510)
  `ALR_ASSERT(arith_pend_bound, pend_q <= PendW'(MaxPend))
  `ALR_ASSERT(arith_shift_bound, a_valid_q |-> b_shift <= ShiftW'(MaxShift))
  `ALR_ASSERT(
      arith_pair_kind,
      cmd_valid_i && cmd_i.count != '0 |-> cmd_i.kind == CmdRegular || cmd_i.kind == CmdBypass)
  `ALR_ASSERT(arith_ctx_index, cmd_valid_i |-> cmd_i.ctx < CtxW'(NumCtx))
  `ALR_ASSERT(arith_init_index, init_stage_q |-> init_wr_idx_q < CtxW'(NumCtx))
  `ALR_ASSERT(arith_no_first_carry, d_valid_q && d_lead_q[8] |-> held_count_q != '0)
  `ALR_ASSERT(arith_drain_has_byte, d_drain_q |-> held_count_q != '0)
  `ALR_ASSERT(arith_run_bound, d_valid_q |-> held_count_q < RunW'('1) - RunW'(1))
  `ALR_ASSERT(arith_row_end_term,
              a_valid_q && a_cmd_q.row_end |-> a_cmd_q.kind == CmdTerm && a_cmd_q.bin)
  `ALR_ASSERT(arith_init_quiet, init_stage_q |-> !(adv && b_ctx_we))
  `ALR_ASSERT_HANDSHAKE(arith_evt, evt_valid_o, evt_ready_i, evt_o, clk_i, rst_ni, clear_i)
  `ALR_ASSERT_KNOWN(arith_cmd_ready_known, cmd_ready_o)
  `ALR_COVER(arith_long_run, d_valid_q && d_lead_q == 9'h0FF && held_count_q > RunW'(8))
  `ALR_COVER(arith_carry_run, d_valid_q && d_lead_q[8] && held_count_q > RunW'(4))
  `ALR_COVER(arith_two_bytes, d_valid_q && d_two_q && d_first_out && d_second_out)
  `ALR_COVER(arith_pair, cmd_take && cmd_i.kind == CmdRegular && cmd_i.count == 3'd4)

endmodule
