// Residual coding of one transform block. A first pass reads every 4x4
// sub-block of the block once and keeps only whether it has a non-zero level.
// The last sub-block in scan order is then read again to find the last
// position (a 4x4 block is taken straight from its first-pass read), and the
// sub-blocks are coded from there back to the first: coded sub-block flag,
// significance flags, greater-1 and greater-2 flags, signs, and the remaining
// levels through a two-stage codeword pipeline that fills from the first
// greater-1 flag on. The last prefix bin carries the first group of the
// last-position suffix, and the last greater-1 or greater-2 flag of a
// sub-block carries its first group of signs.
`include "alr_assert.svh"

module alr_cabac_resid
  import alr_pkg::*;
  import alr_cabac_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       clear_i,
    input logic [1:0] bank_i,

    input  logic       req_valid_i,
    output logic       req_ready_o,
    input  resid_req_t req_i,
    output logic       done_o,

    output logic     coef_rd_valid_o,
    output coef_rd_t coef_rd_o,
    input  coef_sb_t coef_rd_data_i,

    output logic     cmd_valid_o,
    input  logic     cmd_ready_i,
    output bin_cmd_t cmd_o
);

  typedef enum logic [4:0] {
    RIdle,
    RScan,
    RFind,
    RLastWait,
    RLastRead,
    RLastLoad,
    RLastX,
    RLastY,
    RLastSuffix,
    RSbStart,
    RSig,
    RGt1,
    RGt2,
    RSign,
    RRem
  } resid_state_e;

  resid_state_e       state_q;
  resid_req_t         req_q;

  // Geometry
  logic         [1:0] log2_side;
  logic         [3:0] side;
  logic               chroma;

  assign log2_side = 2'(req_q.log2_size - 3'd2);
  assign side = 4'd1 << log2_side;
  assign chroma = (req_q.comp != CompY);

  // First pass
  logic [ 5:0] scan_count_q;
  logic [ 1:0] rd_pipe_valid_q;
  logic [11:0] rd_pipe_pos_q;
  logic [63:0] nz_q;
  logic [ 5:0] num_sb;
  logic        single_sb;
  logic        single_return;
  logic [ 2:0] scan_sx;
  logic [ 2:0] scan_sy;

  assign num_sb = 6'((7'd1 << (2 * log2_side)) - 7'd1);
  assign single_sb = (log2_side == '0);
  assign single_return = (state_q == RFind) && single_sb && rd_pipe_valid_q[1];
  assign scan_sx = 3'(scan_count_q & 6'(side - 4'd1));
  assign scan_sy = 3'(scan_count_q >> log2_side);

  // Sub-block scan position and neighbours
  logic [5:0] sb_i_q;
  logic [5:0] last_sb_q;
  logic [5:0] sb_pos;
  logic [2:0] sb_x;
  logic [2:0] sb_y;
  logic       sb_right;
  logic       sb_below;
  logic       sb_coded;

  assign sb_pos = sb_scan_pos(log2_side, req_q.scan_idx, sb_i_q);
  assign sb_x = sb_pos[2:0];
  assign sb_y = sb_pos[5:3];
  assign sb_right = ({1'b0, sb_x} + 4'd1 < side) ? nz_q[sb_pos+6'd1] : 1'b0;
  assign sb_below = ({1'b0, sb_y} + 4'd1 < side) ? nz_q[sb_pos+6'd8] : 1'b0;
  assign sb_coded = nz_q[sb_pos];

  // Prefetch of the next sub-block that needs its levels
  logic     [63:0] need_scan_q;
  logic     [ 5:0] next_need;
  logic     [ 1:0] pf_pending_q;
  logic            pf_valid_q;
  coef_sb_t        pf_data_q;
  logic            pf_issue;
  logic     [ 5:0] pf_pos;
  logic            pf_issue_q;
  logic     [ 2:0] pf_x_q;
  logic     [ 2:0] pf_y_q;

  always_comb begin
    next_need = '0;
    for (int i = 0; i < 64; i++) begin
      if ((6'(i) < sb_i_q) && need_scan_q[i]) next_need = 6'(i);
    end
  end

  assign pf_pos = sb_scan_pos(log2_side, req_q.scan_idx, next_need);

  // Last sub-block in scan order
  logic [ 5:0] find_last;
  logic        find_any;
  logic [63:0] find_need;

  always_comb begin
    find_last = '0;
    find_any  = 1'b0;
    find_need = '0;
    for (int i = 0; i < 64; i++) begin
      if ((6'(i) <= num_sb) && nz_q[sb_scan_pos(log2_side, req_q.scan_idx, 6'(i))]) begin
        find_last = 6'(i);
        find_any = 1'b1;
        find_need[i] = 1'b1;
      end
    end
  end

  // Sub-block levels in scan order
  logic     [15:0]       sig_q;
  logic     [15:0][15:0] abs_q;
  logic     [15:0]       sign_q;
  coef_sb_t              load_data;
  logic     [15:0]       load_sig;
  logic     [15:0][15:0] load_abs;
  logic     [15:0]       load_sign;
  logic     [ 3:0]       load_last;

  // Sub-blocks after the last one come from the prefetch buffer
  assign load_data = (state_q == RSbStart) ? pf_data_q : coef_rd_data_i;

  always_comb begin
    load_last = '0;
    for (int n = 0; n < 16; n++) begin
      logic signed [CoefW-1:0] level;
      level = signed'(load_data[scan4_pos(req_q.scan_idx, 4'(n))]);
      load_sig[n] = (level != '0);
      load_sign[n] = level[CoefW-1];
      load_abs[n] = level[CoefW-1] ? 16'(-level) : 16'(level);
      if (level != '0) begin
        load_last = 4'(n);
      end
    end
  end

  // Last position
  logic [3:0] last_n_q;
  logic [3:0] load_pos4;
  logic [2:0] load_sb_x;
  logic [2:0] load_sb_y;
  logic [4:0] load_last_x;
  logic [4:0] load_last_y;
  logic [4:0] last_x_q;
  logic [4:0] last_y_q;
  logic [3:0] last_group_x;
  logic [3:0] last_group_y;
  logic [3:0] prefix_max;
  logic [4:0] last_ctx_offset;
  logic [1:0] last_ctx_shift;
  logic [3:0] prefix_bin_q;

  function automatic logic [3:0] last_group(input logic [4:0] pos);
    logic [2:0] msb;
    msb = '0;
    for (int b = 0; b < 5; b++) begin
      if (pos[b]) msb = 3'(b);
    end
    if (pos < 5'd4) return 4'(pos);
    return {msb, 1'b0} + 4'((pos >> (msb - 3'd1)) & 5'd1);
  endfunction

  // The vertical scan codes the last position with x and y swapped
  assign load_pos4 = scan4_pos(req_q.scan_idx, load_last);
  assign load_sb_x = single_sb ? '0 : sb_x;
  assign load_sb_y = single_sb ? '0 : sb_y;
  assign load_last_x = (req_q.scan_idx == 2'd2) ? {load_sb_y, load_pos4[3:2]} :
                                                  {load_sb_x, load_pos4[1:0]};
  assign load_last_y = (req_q.scan_idx == 2'd2) ? {load_sb_x, load_pos4[1:0]} :
                                                  {load_sb_y, load_pos4[3:2]};

  assign last_group_x = last_group(last_x_q);
  assign last_group_y = last_group(last_y_q);
  assign prefix_max = {req_q.log2_size, 1'b0} - 4'd1;

  always_comb begin
    if (chroma) begin
      last_ctx_offset = 5'd15;
      last_ctx_shift  = 2'(req_q.log2_size - 3'd2);
    end else begin
      case (req_q.log2_size)
        3'd2: last_ctx_offset = 5'd0;
        3'd3: last_ctx_offset = 5'd3;
        3'd4: last_ctx_offset = 5'd6;
        default: last_ctx_offset = 5'd10;
      endcase
      last_ctx_shift = (req_q.log2_size == 3'd2) ? 2'd0 : 2'd1;
    end
  end

  // Significance context of scan position n in the current sub-block
  logic [3:0] sig_n_q;
  logic       sig_seen_q;
  logic       infer_dc;
  logic [3:0] sig_pos4;
  logic [4:0] sig_xc;
  logic [4:0] sig_yc;
  logic [5:0] sig_ctx;

  assign sig_pos4 = scan4_pos(req_q.scan_idx, sig_n_q);
  assign sig_xc   = {sb_x, sig_pos4[1:0]};
  assign sig_yc   = {sb_y, sig_pos4[3:2]};
  assign infer_dc = (sb_i_q != '0) && (sb_i_q != last_sb_q);

  always_comb begin
    logic [1:0] xp;
    logic [1:0] yp;
    logic [5:0] sig_base;
    xp = sig_pos4[1:0];
    yp = sig_pos4[3:2];
    if (req_q.log2_size == 3'd2) begin
      sig_ctx = 6'(SigCtx4x4[sig_pos4]);
    end else if ((sig_xc == '0) && (sig_yc == '0)) begin
      sig_ctx = '0;
    end else begin
      case ({
        sb_below, sb_right
      })
        2'b00: begin
          sig_base = (xp == 2'd0 && yp == 2'd0) ? 6'd2 :
                     ({1'b0, xp} + {1'b0, yp} < 3'd3) ? 6'd1 : 6'd0;
        end
        2'b01:   sig_base = (yp == 2'd0) ? 6'd2 : (yp == 2'd1) ? 6'd1 : 6'd0;
        2'b10:   sig_base = (xp == 2'd0) ? 6'd2 : (xp == 2'd1) ? 6'd1 : 6'd0;
        default: sig_base = 6'd2;
      endcase
      if (!chroma) begin
        if (sb_pos != '0) sig_base = sig_base + 6'd3;
        if (req_q.log2_size == 3'd3) begin
          sig_ctx = sig_base + ((req_q.scan_idx == 2'd0) ? 6'd9 : 6'd15);
        end else begin
          sig_ctx = sig_base + 6'd21;
        end
      end else begin
        sig_ctx = sig_base + ((req_q.log2_size == 3'd3) ? 6'd9 : 6'd12);
      end
    end
  end

  // Greater-1 state
  logic [15:0] gt1_left_q;
  logic [ 3:0] gt1_count_q;
  logic [ 1:0] gt1_ctx_q;
  logic        prev_any_gt1_q;
  logic        any_gt1_q;
  logic        gt2_valid_q;
  logic [ 3:0] gt2_n_q;
  logic [15:0] need_rem_q;
  logic [ 3:0] gt1_n;
  logic [ 2:0] ctx_set;

  always_comb begin
    gt1_n = '0;
    for (int n = 0; n < 16; n++) begin
      if (gt1_left_q[n]) gt1_n = 4'(n);
    end
  end

  assign ctx_set = ((sb_i_q == '0) || chroma) ? {2'd0, prev_any_gt1_q} :
                   3'd2 + {2'd0, prev_any_gt1_q};

  // Sign string
  logic [15:0] sign_str_q;
  logic [ 4:0] sign_len_q;

  // Which levels code a remaining value follows from the levels alone, so it
  // is set when the greater-1 flags start, and the codewords fill meanwhile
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
      if (sig_q[n] && (seen != 4'd8)) begin
        flag_visited[n] = 1'b1;
        seen = seen + 4'd1;
        if (!flag_gt2_valid && (abs_q[n] > 16'd1)) begin
          flag_gt2_valid = 1'b1;
          flag_gt2_n = 4'(n);
        end
      end
    end
    for (int n = 0; n < 16; n++) begin
      if (!flag_visited[n]) flag_need_rem[n] = sig_q[n];
      else if (flag_gt2_valid && (4'(n) == flag_gt2_n)) flag_need_rem[n] = (abs_q[n] > 16'd2);
      else flag_need_rem[n] = (abs_q[n] > 16'd1);
    end
  end

  // Remaining levels: select stage and codeword stage
  logic [     2:0] rice_q;
  logic            sel_valid_q;
  logic [     4:0] sel_ones_q;
  logic [     4:0] sel_suffix_len_q;
  logic [    16:0] sel_suffix_q;
  logic [StrW-1:0] rem_str_q;
  logic [     5:0] rem_len_q;
  logic [     3:0] rem_n;
  logic [    15:0] rem_base;
  logic [    15:0] rem_value;
  logic [     4:0] rem_ones;
  logic [     4:0] rem_suffix_len;
  logic [    16:0] rem_suffix;
  logic [     2:0] rice_next;
  logic            emit_take;
  logic            rem_str_free;
  logic            sel_take;
  logic            sel_fill;

  always_comb begin
    rem_n = '0;
    for (int n = 0; n < 16; n++) begin
      if (need_rem_q[n]) rem_n = 4'(n);
    end
    if (!rem_visited_q[rem_n]) rem_base = 16'd1;
    else if (rem_gt2_valid_q && (rem_n == rem_gt2_n_q)) rem_base = 16'd3;
    else rem_base = 16'd2;
    rem_value = abs_q[rem_n] - rem_base;
    rice_next = rice_q;
    if ((rice_q != 3'd4) && ({1'b0, abs_q[rem_n]} > (17'd3 << rice_q))) begin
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

  // Regular bins that carry the first group of the bypass string after them
  logic     y_final;
  logic     gt1_final;
  logic     gt1_to_sign;
  bin_str_t suffix_str;
  bin_str_t suffix_rest;
  bin_str_t sign_str;
  bin_str_t sign_rest;

  assign y_final = (prefix_bin_q == last_group_y) || (prefix_bin_q + 4'd1 == prefix_max);
  assign suffix_str.bits = last_suffix_string(last_x_q, last_group_x, last_y_q, last_group_y);
  assign suffix_str.len = last_suffix_length(last_group_x, last_group_y);
  assign suffix_rest = string_rest(suffix_str);
  assign sign_str.bits = {sign_str_q, (StrW - 16)'(0)};
  assign sign_str.len = StrLenW'(sign_len_q);
  assign sign_rest = string_rest(sign_str);

  // With no greater-1 flag equal to 1 there is no greater-2 flag, and the last
  // greater-1 flag carries the signs instead
  assign gt1_final = (gt1_count_q == 4'd7) || ((gt1_left_q & ~(16'd1 << gt1_n)) == '0);
  assign gt1_to_sign = gt1_final && !gt2_valid_q && (abs_q[gt1_n] <= 16'd1);

  // Bin command of the current state
  logic           emit_valid;
  bin_cmd_t       emit_cmd;
  logic     [2:0] emit_count;

  function automatic bin_cmd_t bypass(input logic [3:0] bypass_value, input logic [2:0] count);
    bin_cmd_t c;
    c = '0;
    c.kind = CmdBypass;
    c.bypass_value = bypass_value;
    c.count = count;
    return c;
  endfunction

  always_comb begin
    emit_valid = 1'b0;
    emit_cmd   = '0;
    emit_count = '0;
    case (state_q)
      RLastX: begin
        emit_valid = 1'b1;
        emit_cmd = regular_bin(
          CtxLastX + 32'(last_ctx_offset) + 32'(prefix_bin_q >> last_ctx_shift),
          prefix_bin_q < last_group_x
        );
      end
      RLastY: begin
        emit_valid = 1'b1;
        emit_cmd = regular_bin(
          CtxLastY + 32'(last_ctx_offset) + 32'(prefix_bin_q >> last_ctx_shift),
          prefix_bin_q < last_group_y
        );
        if (y_final) emit_cmd = regular_pair(emit_cmd, suffix_str);
      end
      RLastSuffix: begin
        emit_valid = (rem_len_q != '0);
        emit_count = (rem_len_q > 6'd4) ? 3'd4 : 3'(rem_len_q);
        emit_cmd   = bypass(4'(rem_str_q[StrW-1-:4] >> (3'd4 - emit_count)), emit_count);
      end
      RSbStart: begin
        // A coded sub-block sends its flag only once its levels are here
        emit_valid = (sb_i_q != '0) && (sb_i_q != last_sb_q) && (!sb_coded || pf_valid_q);
        emit_cmd   = regular_bin(CtxCsbf + 32'(sb_right || sb_below) + (chroma ? 2 : 0), sb_coded);
      end
      RSig: begin
        emit_valid = !((sig_n_q == '0) && infer_dc && !sig_seen_q);
        emit_cmd   = regular_bin(CtxSig + (chroma ? 27 : 0) + 32'(sig_ctx), sig_q[sig_n_q]);
      end
      RGt1: begin
        emit_valid = 1'b1;
        emit_cmd = regular_bin(CtxGt1 + 32'(ctx_set) * 4 + 32'(gt1_ctx_q) + (chroma ? 16 : 0),
                               abs_q[gt1_n] > 16'd1);
        if (gt1_to_sign) emit_cmd = regular_pair(emit_cmd, sign_str);
      end
      RGt2: begin
        emit_valid = gt2_valid_q;
        emit_cmd = regular_pair(regular_bin(CtxGt2 + 32'(ctx_set) + (chroma ? 4 : 0),
                                            abs_q[gt2_n_q] > 16'd2), sign_str);
      end
      RSign: begin
        emit_valid = (sign_len_q != '0);
        emit_count = (sign_len_q > 5'd4) ? 3'd4 : 3'(sign_len_q);
        emit_cmd   = bypass(4'(sign_str_q[15-:4] >> (3'd4 - emit_count)), emit_count);
      end
      RRem: begin
        emit_valid = (rem_len_q != '0);
        emit_count = (rem_len_q > 6'd4) ? 3'd4 : 3'(rem_len_q);
        emit_cmd   = bypass(4'(rem_str_q[StrW-1-:4] >> (3'd4 - emit_count)), emit_count);
      end
      default: ;
    endcase
  end

  assign cmd_valid_o = emit_valid;
  assign cmd_o = emit_cmd;
  assign emit_take = emit_valid && cmd_ready_i;

  // Remaining-level pipeline; it fills during the flags and signs
  logic rem_phase;

  assign rem_phase = (state_q == RGt1) || (state_q == RGt2) || (state_q == RSign) ||
                     (state_q == RRem);
  assign rem_str_free = (rem_len_q == '0) ||
                        ((state_q == RRem) && emit_take && (rem_len_q <= 6'd4));
  assign sel_take = rem_phase && sel_valid_q && rem_str_free;
  assign sel_fill = rem_phase && (need_rem_q != '0) && (!sel_valid_q || sel_take);

  // Coefficient reads
  always_comb begin
    coef_rd_valid_o = 1'b0;
    coef_rd_o = '0;
    coef_rd_o.bank = bank_i;
    coef_rd_o.comp = req_q.comp;
    case (state_q)
      RScan: begin
        coef_rd_valid_o = 1'b1;
        coef_rd_o.sb_x  = req_q.x[4:2] + scan_sx;
        coef_rd_o.sb_y  = req_q.y[4:2] + scan_sy;
      end
      // The last sub-block is read from registers, to keep the search off the port
      RLastWait: begin
        coef_rd_valid_o = 1'b1;
        coef_rd_o.sb_x  = req_q.x[4:2] + sb_x;
        coef_rd_o.sb_y  = req_q.y[4:2] + sb_y;
      end
      default: begin
        coef_rd_valid_o = pf_issue_q;
        coef_rd_o.sb_x  = pf_x_q;
        coef_rd_o.sb_y  = pf_y_q;
      end
    endcase
  end

  // A sub-block's levels are loaded when the state starts it, and the read
  // for the next one goes out a cycle later from registers, to keep the
  // priority search off the read port
  logic sb_load;

  assign sb_load = (state_q == RSbStart) && (sb_coded || (sb_i_q == '0)) && pf_valid_q &&
                   (!emit_valid || cmd_ready_i);
  assign pf_issue = ((state_q == RLastLoad) || sb_load) && (sb_i_q != '0);

  // Sequencer
  logic sb_done;
  logic last_done;
  logic rem_pending;
  logic sign_pair_take;
  logic gt1_start;
  logic rem_str_last;
  logic sb_end;

  // The sub-block ends after its last sign group, its last remaining level, or
  // its significance flags when it has no level (sub-block 0 only)
  assign rem_str_last = (need_rem_q == '0) && !sel_valid_q && rem_str_free;
  assign sb_end = ((state_q == RSig) && (emit_take || !emit_valid) && (sig_n_q == '0) &&
                   (sig_q == '0)) ||
                  ((state_q == RSign) && emit_take && (sign_len_q <= 5'd4) && !rem_pending) ||
                  ((state_q == RRem) && rem_str_last) ||
                  (sign_pair_take && (sign_rest.len == '0) && !rem_pending);

  assign gt1_start = ((state_q == RSig) && (emit_take || !emit_valid) && (sig_n_q == '0)) ||
                     (last_done && (last_n_q == '0));

  assign sign_pair_take = emit_take && (((state_q == RGt1) && gt1_to_sign) || (state_q == RGt2));

  // A fill in this cycle leaves need_rem_q set, so it counts as pending
  assign rem_pending = (need_rem_q != '0) || sel_valid_q || (rem_len_q != '0);

  assign last_done = ((state_q == RLastY) && emit_take && y_final && (suffix_rest.len == '0)) ||
                     ((state_q == RLastSuffix) && emit_take && (rem_len_q <= 6'd4));

  assign req_ready_o = (state_q == RIdle);
  assign sb_done = (sb_i_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RIdle;
      req_q <= '0;
      scan_count_q <= '0;
      rd_pipe_valid_q <= '0;
      rd_pipe_pos_q <= '0;
      nz_q <= '0;
      sb_i_q <= '0;
      last_sb_q <= '0;
      sig_q <= '0;
      abs_q <= '0;
      sign_q <= '0;
      last_n_q <= '0;
      last_x_q <= '0;
      last_y_q <= '0;
      prefix_bin_q <= '0;
      sig_n_q <= '0;
      sig_seen_q <= 1'b0;
      gt1_left_q <= '0;
      gt1_count_q <= '0;
      gt1_ctx_q <= '0;
      prev_any_gt1_q <= 1'b0;
      any_gt1_q <= 1'b0;
      gt2_valid_q <= 1'b0;
      gt2_n_q <= '0;
      need_rem_q <= '0;
      rem_visited_q <= '0;
      rem_gt2_valid_q <= 1'b0;
      rem_gt2_n_q <= '0;
      sign_str_q <= '0;
      sign_len_q <= '0;
      rice_q <= '0;
      sel_valid_q <= 1'b0;
      sel_ones_q <= '0;
      sel_suffix_len_q <= '0;
      sel_suffix_q <= '0;
      rem_str_q <= '0;
      rem_len_q <= '0;
      done_o <= 1'b0;
      need_scan_q <= '0;
      pf_pending_q <= '0;
      pf_valid_q <= 1'b0;
      pf_data_q <= '0;
      pf_issue_q <= 1'b0;
      pf_x_q <= '0;
      pf_y_q <= '0;
    end else if (clear_i) begin
      pf_pending_q <= '0;
      pf_valid_q <= 1'b0;
      pf_issue_q <= 1'b0;
      state_q <= RIdle;
      rd_pipe_valid_q <= '0;
      sel_valid_q <= 1'b0;
      rem_len_q <= '0;
      done_o <= 1'b0;
    end else begin
      done_o <= 1'b0;

      // First-pass read returns
      rd_pipe_valid_q <= {rd_pipe_valid_q[0], (state_q == RScan)};
      rd_pipe_pos_q <= {rd_pipe_pos_q[5:0], scan_sy, scan_sx};
      if (rd_pipe_valid_q[1]) begin
        nz_q[rd_pipe_pos_q[11:6]] <= (coef_rd_data_i != '0);
      end

      // Prefetched levels
      pf_issue_q <= pf_issue;
      pf_x_q <= req_q.x[4:2] + pf_pos[2:0];
      pf_y_q <= req_q.y[4:2] + pf_pos[5:3];
      pf_pending_q <= {pf_pending_q[0], pf_issue_q};
      if (pf_pending_q[1]) begin
        pf_valid_q <= 1'b1;
        pf_data_q  <= coef_rd_data_i;
      end else if (sb_load) begin
        pf_valid_q <= 1'b0;
      end

      case (state_q)
        RIdle: begin
          if (req_valid_i) begin
            state_q <= RScan;
            req_q <= req_i;
            scan_count_q <= '0;
            nz_q <= '0;
            prev_any_gt1_q <= 1'b0;
          end
        end

        RScan: begin
          scan_count_q <= scan_count_q + 6'd1;
          if (scan_count_q == num_sb) begin
            state_q <= RFind;
          end
        end

        // A single sub-block is loaded as its first-pass read returns. Larger
        // blocks wait for the last two reads of the first pass.
        RFind: begin
          if (single_return) begin
            last_sb_q <= '0;
            sb_i_q <= '0;
            need_scan_q <= 64'd1;
            sig_q <= load_sig;
            abs_q <= load_abs;
            sign_q <= load_sign;
            last_n_q <= load_last;
            last_x_q <= load_last_x;
            last_y_q <= load_last_y;
            prefix_bin_q <= '0;
            if (load_sig == '0) begin
              state_q <= RIdle;
              done_o  <= 1'b1;
            end else begin
              state_q <= RLastX;
            end
          end else if (!single_sb && !rd_pipe_valid_q[0] && !rd_pipe_valid_q[1]) begin
            last_sb_q <= find_last;
            sb_i_q <= find_last;
            need_scan_q <= find_need | 64'd1;
            if (!find_any) begin
              state_q <= RIdle;
              done_o  <= 1'b1;
            end else begin
              state_q <= RLastWait;
            end
          end
        end

        RLastWait: state_q <= RLastRead;
        RLastRead: state_q <= RLastLoad;

        RLastLoad: begin
          sig_q <= load_sig;
          abs_q <= load_abs;
          sign_q <= load_sign;
          last_n_q <= load_last;
          last_x_q <= load_last_x;
          last_y_q <= load_last_y;
          prefix_bin_q <= '0;
          state_q <= RLastX;
        end

        RLastX: begin
          if (emit_take) begin
            prefix_bin_q <= prefix_bin_q + 4'd1;
            if ((prefix_bin_q == last_group_x) || (prefix_bin_q + 4'd1 == prefix_max)) begin
              prefix_bin_q <= '0;
              state_q <= RLastY;
            end
          end
        end

        RLastY: begin
          if (emit_take) begin
            prefix_bin_q <= prefix_bin_q + 4'd1;
            if (y_final) begin
              state_q   <= RLastSuffix;
              rem_str_q <= suffix_rest.bits;
              rem_len_q <= suffix_rest.len;
            end
          end
        end

        RLastSuffix: begin
          if (emit_take) begin
            rem_str_q <= rem_str_q << 4;
            rem_len_q <= rem_len_q - 6'(emit_count);
          end
        end

        RSbStart: begin
          if (sb_load) begin
            sig_q <= load_sig;
            abs_q <= load_abs;
            sign_q <= load_sign;
            sig_n_q <= 4'd15;
            sig_seen_q <= 1'b0;
            sign_str_q <= '0;
            sign_len_q <= '0;
            state_q <= RSig;
          end else if (!(sb_coded || (sb_i_q == '0)) && (!emit_valid || cmd_ready_i)) begin
            sb_i_q <= sb_i_q - 6'd1;
          end
        end

        RSig: begin
          if (emit_take || !emit_valid) begin
            if (sig_q[sig_n_q]) begin
              sig_seen_q <= 1'b1;
              sign_str_q <= sign_str_q | (16'(sign_q[sig_n_q]) << (5'd15 - sign_len_q));
              sign_len_q <= sign_len_q + 5'd1;
            end
            if (sig_n_q != '0) begin
              sig_n_q <= sig_n_q - 4'd1;
            end else begin
              state_q <= RGt1;
            end
          end
        end

        RGt1: begin
          if (emit_take) begin
            gt1_left_q[gt1_n] <= 1'b0;
            gt1_count_q <= gt1_count_q + 4'd1;
            if (abs_q[gt1_n] > 16'd1) begin
              gt1_ctx_q <= '0;
              any_gt1_q <= 1'b1;
              if (!gt2_valid_q) begin
                gt2_valid_q <= 1'b1;
                gt2_n_q <= gt1_n;
              end
            end else if ((gt1_ctx_q != '0) && (gt1_ctx_q != 2'd3)) begin
              gt1_ctx_q <= gt1_ctx_q + 2'd1;
            end
            // With every flag so far equal to 0 there is no greater-2 flag
            if (gt1_final) begin
              state_q <= RGt2;
              if (gt1_to_sign) begin
                state_q <= RSign;
                prev_any_gt1_q <= 1'b0;
              end
            end
          end
        end

        RGt2: begin
          if (emit_take || !emit_valid) begin
            state_q <= RSign;
            prev_any_gt1_q <= any_gt1_q;
          end
        end

        // A sub-block with no remaining level ends with its last sign group
        RSign: begin
          if (emit_take) begin
            sign_str_q <= sign_str_q << 4;
            sign_len_q <= sign_len_q - 5'(emit_count);
            if (sign_len_q <= 5'd4) state_q <= RRem;
          end
        end

        RRem: begin
          if (emit_take) begin
            rem_str_q <= rem_str_q << 4;
            rem_len_q <= rem_len_q - 6'(emit_count);
          end
          if (rem_str_last) rem_len_q <= '0;
        end

        default: state_q <= RIdle;
      endcase

      // Remaining-level pipeline
      if (sel_take) begin
        rem_str_q   <= rem_string(sel_ones_q, sel_suffix_len_q, sel_suffix_q);
        rem_len_q   <= 6'(sel_ones_q) + 6'd1 + 6'(sel_suffix_len_q);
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

      // The regular bin took the first sign group
      if (sign_pair_take) begin
        sign_str_q <= sign_rest.bits[StrW-1-:16];
        sign_len_q <= 5'(sign_rest.len);
        if (sign_rest.len == '0) state_q <= RRem;
      end

      // The sub-block is done: the next one, or the end of the block
      if (sb_end) begin
        state_q <= RIdle;
        done_o  <= sb_done;
        if (!sb_done) begin
          state_q <= RSbStart;
          sb_i_q  <= sb_i_q - 6'd1;
        end
      end

      // The last position is complete: its sign opens the sign string
      if (last_done) begin
        rem_len_q <= '0;
        state_q <= RSig;
        sig_n_q <= last_n_q - 4'd1;
        sig_seen_q <= 1'b1;
        sign_str_q <= {sign_q[last_n_q], 15'd0};
        sign_len_q <= 5'd1;
        if (last_n_q == '0) state_q <= RGt1;
      end

      // The flags of a sub-block start, and with them the remaining levels
      if (gt1_start) begin
        gt1_left_q <= sig_q;
        gt1_count_q <= '0;
        gt1_ctx_q <= 2'd1;
        any_gt1_q <= 1'b0;
        gt2_valid_q <= 1'b0;
        need_rem_q <= flag_need_rem;
        rem_visited_q <= flag_visited;
        rem_gt2_valid_q <= flag_gt2_valid;
        rem_gt2_n_q <= flag_gt2_n;
        rice_q <= '0;
        sel_valid_q <= 1'b0;
        rem_len_q <= '0;
      end
    end
  end

  function automatic logic [StrW-1:0] rem_string(
      input logic [4:0] ones, input logic [4:0] suffix_len, input logic [16:0] suffix);
    logic [StrW-1:0] str;
    str = ~({StrW{1'b1}} >> ones);
    str = str | (StrW'(suffix) << (7'(StrW) - 7'(ones) - 7'd1 - 7'(suffix_len)));
    return str;
  endfunction

  function automatic logic [StrW-1:0] last_suffix_string(input logic [4:0] x, input logic [3:0] gx,
                                                         input logic [4:0] y, input logic [3:0] gy);
    logic [StrW-1:0] str;
    logic [2:0] len_x;
    logic [2:0] len_y;
    str   = '0;
    len_x = (gx > 4'd3) ? 3'((gx >> 1) - 4'd1) : 3'd0;
    len_y = (gy > 4'd3) ? 3'((gy >> 1) - 4'd1) : 3'd0;
    str   = StrW'(x & 5'((5'd1 << len_x) - 5'd1)) << (7'(StrW) - 7'(len_x));
    str   = str | (StrW'(y & 5'((5'd1 << len_y) - 5'd1)) << (7'(StrW) - 7'(len_x) - 7'(len_y)));
    return str;
  endfunction

  function automatic logic [5:0] last_suffix_length(input logic [3:0] gx, input logic [3:0] gy);
    logic [2:0] len_x;
    logic [2:0] len_y;
    len_x = (gx > 4'd3) ? 3'((gx >> 1) - 4'd1) : 3'd0;
    len_y = (gy > 4'd3) ? 3'((gy >> 1) - 4'd1) : 3'd0;
    return 6'(len_x) + 6'(len_y);
  endfunction

  `ALR_ASSERT(resid_found_level,
              state_q == RFind && !single_sb && rd_pipe_valid_q == '0 |-> find_any)
  `ALR_ASSERT(resid_found_single_level, single_return |-> load_sig != '0)
  `ALR_ASSERT(resid_prefetch_order, sb_load |-> !pf_pending_q[1] && !pf_issue_q)
  `ALR_ASSERT(resid_str_len, rem_len_q <= 6'(StrW))
  `ALR_ASSERT(resid_no_req_when_busy, req_valid_i |-> state_q == RIdle)
  `ALR_ASSERT(resid_suffix_sent, state_q == RLastSuffix |-> rem_len_q != '0)
  `ALR_ASSERT(resid_sign_sent, state_q == RSign |-> sign_len_q != '0)
  `ALR_ASSERT(resid_gt2_flag, state_q == RGt2 |-> gt2_valid_q)
  `ALR_COVER(resid_sign_pair_done,
             state_q == RGt1 && emit_take && gt1_to_sign && sign_rest.len == '0)
  // A soft reset clears both sides of these internal handshakes, so it may withdraw an offer
  `ALR_ASSERT_HANDSHAKE(resid_cmd, cmd_valid_o && !clear_i, cmd_ready_i, cmd_o)
  `ALR_COVER(resid_escape, sel_fill && rem_ones > 5'd4)
  `ALR_COVER(resid_rice_max, rice_q == 3'd4)

endmodule
