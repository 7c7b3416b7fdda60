// Residual coding of one transform block. After the first pass of the
// sub-block map, the last sub-block in scan order is read again to find the
// last position (a 4x4 block is taken straight from its first-pass read), and
// the sub-blocks are coded from there back to the first: coded sub-block flag,
// significance flags, greater-1 and greater-2 flags, signs, and the remaining
// levels through a two-stage codeword pipeline that fills from the first
// greater-1 flag on. The last prefix bin carries the first group of the
// last-position suffix, and the last greater-1 or greater-2 flag of a
// sub-block carries its first group of signs.
`include "alr_assert.svh"

module alr_cabac_resid
  import alr_pkg::*;
  import alr_cabac_pkg::*;
  import alr_cabac_resid_pkg::*;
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

  resid_state_e state_q;
  resid_req_t   req_q;

  logic         chroma;

  assign chroma = (req_q.comp != CompY);

  // Sub-block map, first pass and prefetch
  logic     [5:0] sb_i_q;
  logic     [5:0] last_sb_q;
  logic           single_sb;
  logic           single_return;
  logic           scan_pipe_busy;
  logic           scan_last;
  logic     [5:0] find_last;
  logic           find_any;
  logic     [5:0] sb_pos;
  logic           sb_right;
  logic           sb_below;
  logic           sb_coded;
  logic           pf_valid;
  coef_sb_t       pf_data;
  logic           sb_load;

  alr_cabac_resid_map u_map (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .bank_i          (bank_i),
      .state_i         (state_q),
      .start_i         (req_valid_i),
      .req_i           (req_q),
      .sb_i_i          (sb_i_q),
      .sb_load_i       (sb_load),
      .coef_rd_valid_o (coef_rd_valid_o),
      .coef_rd_o       (coef_rd_o),
      .coef_rd_data_i  (coef_rd_data_i),
      .single_sb_o     (single_sb),
      .single_return_o (single_return),
      .scan_pipe_busy_o(scan_pipe_busy),
      .scan_last_o     (scan_last),
      .find_last_o     (find_last),
      .find_any_o      (find_any),
      .sb_pos_o        (sb_pos),
      .sb_right_o      (sb_right),
      .sb_below_o      (sb_below),
      .sb_coded_o      (sb_coded),
      .pf_valid_o      (pf_valid),
      .pf_data_o       (pf_data)
  );

  // Sub-block levels in scan order, last position and contexts
  logic [15:0]       sig_q;
  logic [15:0][15:0] abs_q;
  logic [15:0]       sign_q;
  logic [15:0]       load_sig;
  logic [15:0][15:0] load_abs;
  logic [15:0]       load_sign;
  logic [ 3:0]       load_last;
  logic [ 4:0]       load_last_x;
  logic [ 4:0]       load_last_y;
  logic [ 3:0]       last_n_q;
  logic [ 4:0]       last_x_q;
  logic [ 4:0]       last_y_q;
  logic [ 3:0]       last_group_x;
  logic [ 3:0]       last_group_y;
  logic [ 3:0]       prefix_max;
  logic [ 4:0]       last_ctx_offset;
  logic [ 1:0]       last_ctx_shift;
  logic [ 3:0]       prefix_bin_q;
  logic [ 3:0]       sig_n_q;
  logic              sig_seen_q;
  logic [ 5:0]       sig_ctx;

  alr_cabac_resid_ctx u_ctx (
      .req_i            (req_q),
      // Sub-blocks after the last one come from the prefetch buffer
      .data_i           ((state_q == RSbStart) ? pf_data : coef_rd_data_i),
      .single_sb_i      (single_sb),
      .sb_pos_i         (sb_pos),
      .sb_right_i       (sb_right),
      .sb_below_i       (sb_below),
      .load_sig_o       (load_sig),
      .load_abs_o       (load_abs),
      .load_sign_o      (load_sign),
      .load_last_o      (load_last),
      .load_last_x_o    (load_last_x),
      .load_last_y_o    (load_last_y),
      .last_x_i         (last_x_q),
      .last_y_i         (last_y_q),
      .last_group_x_o   (last_group_x),
      .last_group_y_o   (last_group_y),
      .prefix_max_o     (prefix_max),
      .last_ctx_offset_o(last_ctx_offset),
      .last_ctx_shift_o (last_ctx_shift),
      .sig_n_i          (sig_n_q),
      .sig_ctx_o        (sig_ctx)
  );

  // Between the first and the last sub-block, a DC flag with no significant
  // level before it is inferred
  logic infer_dc;

  assign infer_dc = (sb_i_q != '0) && (sb_i_q != last_sb_q);

  // Greater-1 state
  logic [15:0] gt1_left_q;
  logic [ 3:0] gt1_count_q;
  logic [ 1:0] gt1_ctx_q;
  logic        prev_any_gt1_q;
  logic        any_gt1_q;
  logic        gt2_valid_q;
  logic [ 3:0] gt2_n_q;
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
  logic     [    15:0] sign_str_q;
  logic     [     4:0] sign_len_q;

  // Remaining-level codeword and the last-position suffix
  logic     [StrW-1:0] rem_str_q;
  logic     [     5:0] rem_len_q;
  logic                emit_take;
  logic                rem_str_free;

  // Regular bins that carry the first group of the bypass string after them
  logic                y_final;
  logic                gt1_final;
  logic                gt1_to_sign;
  bin_str_t            suffix_str;
  bin_str_t            suffix_rest;
  bin_str_t            sign_str;
  bin_str_t            sign_rest;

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
        emit_valid = (sb_i_q != '0) && (sb_i_q != last_sb_q) && (!sb_coded || pf_valid);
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

  // The codeword stage waits for the string before it to leave
  logic            rem_need;
  logic            sel_valid;
  logic            sel_take;
  logic [StrW-1:0] sel_str;
  logic [     5:0] sel_len;
  logic            gt1_start;

  alr_cabac_resid_rem u_rem (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .sig_i      (sig_q),
      .abs_i      (abs_q),
      .start_i    (gt1_start),
      .phase_i    (rem_phase),
      .str_free_i (rem_str_free),
      .pending_o  (rem_need),
      .sel_valid_o(sel_valid),
      .sel_take_o (sel_take),
      .sel_str_o  (sel_str),
      .sel_len_o  (sel_len)
  );

  // A sub-block's levels are loaded when the state starts it, and the map
  // reads the next one
  assign sb_load = (state_q == RSbStart) && (sb_coded || (sb_i_q == '0)) && pf_valid &&
                   (!emit_valid || cmd_ready_i);

  // Sequencer
  logic sb_done;
  logic last_done;
  logic rem_pending;
  logic sign_pair_take;
  logic rem_str_last;
  logic sb_end;

  // The sub-block ends after its last sign group, its last remaining level, or
  // its significance flags when it has no level (sub-block 0 only)
  assign rem_str_last = !rem_need && !sel_valid && rem_str_free;
  assign sb_end = ((state_q == RSig) && (emit_take || !emit_valid) && (sig_n_q == '0) &&
                   (sig_q == '0)) ||
                  ((state_q == RSign) && emit_take && (sign_len_q <= 5'd4) && !rem_pending) ||
                  ((state_q == RRem) && rem_str_last) ||
                  (sign_pair_take && (sign_rest.len == '0) && !rem_pending);

  assign gt1_start = ((state_q == RSig) && (emit_take || !emit_valid) && (sig_n_q == '0)) ||
                     (last_done && (last_n_q == '0));

  assign sign_pair_take = emit_take && (((state_q == RGt1) && gt1_to_sign) || (state_q == RGt2));

  // A fill in this cycle leaves its level still needed, so it counts as pending
  assign rem_pending = rem_need || sel_valid || (rem_len_q != '0);

  assign last_done = ((state_q == RLastY) && emit_take && y_final && (suffix_rest.len == '0)) ||
                     ((state_q == RLastSuffix) && emit_take && (rem_len_q <= 6'd4));

  assign req_ready_o = (state_q == RIdle);
  assign sb_done = (sb_i_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RIdle;
      req_q <= '0;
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
      sign_str_q <= '0;
      sign_len_q <= '0;
      rem_str_q <= '0;
      rem_len_q <= '0;
      done_o <= 1'b0;
    end else if (clear_i) begin
      state_q <= RIdle;
      rem_len_q <= '0;
      done_o <= 1'b0;
    end else begin
      done_o <= 1'b0;

      case (state_q)
        RIdle: begin
          if (req_valid_i) begin
            state_q <= RScan;
            req_q <= req_i;
            prev_any_gt1_q <= 1'b0;
          end
        end

        RScan: begin
          if (scan_last) begin
            state_q <= RFind;
          end
        end

        // A single sub-block is loaded as its first-pass read returns. Larger
        // blocks wait for the last two reads of the first pass.
        RFind: begin
          if (single_return) begin
            last_sb_q <= '0;
            sb_i_q <= '0;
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
          end else if (!single_sb && !scan_pipe_busy) begin
            last_sb_q <= find_last;
            sb_i_q <= find_last;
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

      // Remaining-level codeword
      if (sel_take) begin
        rem_str_q <= sel_str;
        rem_len_q <= sel_len;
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
        gt1_left_q  <= sig_q;
        gt1_count_q <= '0;
        gt1_ctx_q   <= 2'd1;
        any_gt1_q   <= 1'b0;
        gt2_valid_q <= 1'b0;
        rem_len_q   <= '0;
      end
    end
  end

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

  `ALR_ASSERT(resid_found_level, state_q == RFind && !single_sb && !scan_pipe_busy |-> find_any)
  `ALR_ASSERT(resid_found_single_level, single_return |-> load_sig != '0)
  `ALR_ASSERT(resid_str_len, rem_len_q <= 6'(StrW))
  `ALR_ASSERT(resid_no_req_when_busy, req_valid_i |-> state_q == RIdle)
  `ALR_ASSERT(resid_suffix_sent, state_q == RLastSuffix |-> rem_len_q != '0)
  `ALR_ASSERT(resid_sign_sent, state_q == RSign |-> sign_len_q != '0)
  `ALR_ASSERT(resid_gt2_flag, state_q == RGt2 |-> gt2_valid_q)
  `ALR_COVER(resid_sign_pair_done,
             state_q == RGt1 && emit_take && gt1_to_sign && sign_rest.len == '0)
  `ALR_ASSERT_HANDSHAKE(resid_cmd, cmd_valid_o, cmd_ready_i, cmd_o, clk_i, rst_ni, clear_i)

endmodule
