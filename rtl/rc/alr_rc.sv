// Rate control in S1. In CBR and capped VBR a virtual buffer, fed with the
// coded bits of CTUs up to four places back, sets each CTU QP around a frame
// QP that moves once per picture; fixed QP takes the configured QP. ROI and the
// adaptive offsets from the source activity are added last, under the clamps.
// The QP and lambdas leave six cycles after the slot pulse, and the group QPs
// with the bit allowance once the luma rows of the broadcast have passed.
`include "alr_assert.svh"

module alr_rc
  import alr_pkg::*;
  import alr_rc_tables_pkg::*;
(
    // Only part of the configuration, the token and the CTU facts is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  alr_pkg::frame_cfg_t cfg_i,
    input  logic                slot_start_i,
    input  alr_pkg::token_vec_t tokens_i,
    output logic                done_o,

    input  alr_pkg::ctu_info_t info_s1_i,
    input  logic               src_s1_valid_i,
    input  alr_pkg::src_row_t  src_s1_i,
    input  logic               ctu_bits_valid_i,
    input  alr_pkg::ctu_bits_t ctu_bits_i,
    input  logic               ctu_forced_valid_i,
    input  logic               ctu_forced_i,
    output logic               res_valid_o,
    output logic               qg_valid_o,
    output alr_pkg::rc_res_t   res_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Reset release
  logic rst_n;

  alr_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned QpW = 9;
  localparam int unsigned SumW = 48;
  localparam int unsigned ActW = 15;
  localparam int unsigned Levels = 8;
  localparam int unsigned PeakLevels = 4;

  typedef logic signed [QpW-1:0] rc_qp_t;
  typedef logic signed [SumW-1:0] sum_t;

  // Offsets by fullness level, frame steps and the cut offset
  localparam rc_qp_t CbrOffset[Levels+1] = '{-1, 0, 0, 1, 2, 3, 4, 5, 6};
  localparam rc_qp_t VbrOffset[PeakLevels+1] = '{0, 1, 2, 3, 5};
  localparam rc_qp_t FrameStep[Levels+1] = '{-3, -1, 0, 1, 2, 3, 4, 5, 6};
  localparam int unsigned RatioEighths[Levels] = '{4, 6, 9, 11, 16, 24, 32, 48};
  localparam rc_qp_t CutOffset = 9'sd6;
  localparam rc_qp_t MaxQp = 9'sd51;
  localparam sum_t BufferMax = sum_t'(32'hFFFF_FFFF);

  function automatic rc_qp_t clip(input rc_qp_t value, input rc_qp_t low, input rc_qp_t high);
    return (value > high) ? ((high < low) ? low : high) : (value < low) ? low : value;
  endfunction

  function automatic rc_qp_t legal(input rc_qp_t value, input rc_qp_t min_qp, input rc_qp_t max_qp,
                                   input rc_qp_t bd_offset);
    return clip(clip(value, min_qp, max_qp), -bd_offset, MaxQp);
  endfunction

  function automatic int unsigned level_of(input logic [Levels-1:0] above);
    int unsigned level;
    level = 0;
    for (int j = 0; j < Levels; j++) begin
      level += int'(above[j]);
    end
    return level;
  endfunction

  // AQ offset from a mean activity: clip(msb(M) - 8, -3, 3)
  function automatic rc_qp_t aq_offset(input logic [ActW-1:0] mean);
    if (mean >= ActW'(2048)) return 9'sd3;
    if (mean >= ActW'(1024)) return 9'sd2;
    if (mean >= ActW'(512)) return 9'sd1;
    if (mean >= ActW'(256)) return 9'sd0;
    if (mean >= ActW'(128)) return -9'sd1;
    if (mean >= ActW'(64)) return -9'sd2;
    return -9'sd3;
  endfunction

  // Configuration of the current picture
  /* verilator lint_off UNUSEDSIGNAL */
  ctu_token_t s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic start;
  logic first;
  logic cbr_mode;
  logic vbr_mode;
  logic fixed_mode;
  logic restart;
  rc_qp_t init_qp;
  rc_qp_t min_qp;
  rc_qp_t max_qp;
  rc_qp_t bd_offset;
  sum_t frame_bits;
  sum_t ctu_bits;

  assign s1 = tokens_i[1];
  assign start = slot_start_i && s1.valid;
  assign first = s1.frame_first;
  assign cbr_mode = (cfg_i.rc_mode == RcCbr);
  assign vbr_mode = (cfg_i.rc_mode == RcVbr);
  assign fixed_mode = !cbr_mode && !vbr_mode;
  assign restart = cfg_i.idr || fixed_mode;
  assign init_qp = QpW'(cfg_i.init_qp);
  assign min_qp = QpW'(cfg_i.min_qp);
  assign max_qp = QpW'(cfg_i.max_qp);
  assign bd_offset = (cfg_i.bit_depth == 4'd10) ? 9'sd12 : 9'sd0;
  assign frame_bits = sum_t'(cfg_i.rc_frame_bits);
  assign ctu_bits = sum_t'(cfg_i.rc_ctu_bits);

  // Fullness thresholds of the picture
  sum_t [Levels:1] full_thr_q;
  sum_t [PeakLevels:1] peak_thr_q;
  sum_t headroom_q;
  logic [CtuIdxW-1:0] last_idx_q;

  always_ff @(posedge clk_i) begin
    for (int j = 1; j <= Levels; j++) begin
      full_thr_q[j] <= (sum_t'(j) - sum_t'(2)) * (frame_bits >>> 3);
    end
    headroom_q <= (cfg_i.rc_peak_bits > cfg_i.rc_frame_bits) ?
                  (sum_t'(cfg_i.rc_peak_bits) - frame_bits) >>> 2 : '0;
    for (int j = 1; j <= PeakLevels; j++) begin
      peak_thr_q[j] <= sum_t'(j) * headroom_q;
    end
    last_idx_q <= CtuIdxW'(cfg_i.ctu_cols) * CtuIdxW'(cfg_i.ctu_rows) - 1'b1;
  end

  // Coded bits of the last four CTUs, slot m mod 4
  logic [3:0][31:0] bits_q;
  logic [3:0] bits_full_q;
  logic use_bits;
  logic [1:0] read_slot;
  logic [1:0] write_slot;
  logic [31:0] old_bits;

  assign use_bits   = start && (s1.ctu_idx >= CtuIdxW'(4));
  assign read_slot  = s1.ctu_idx[1:0];
  assign write_slot = ctu_bits_i.ctu_idx[1:0];
  assign old_bits   = bits_q[read_slot];

  // The difference to the CTU target is formed on arrival to keep one adder in stage 1
  sum_t [3:0] step_q;

  always_ff @(posedge clk_i) begin
    if (ctu_bits_valid_i) begin
      bits_q[write_slot] <= ctu_bits_i.bits;
      step_q[write_slot] <= sum_t'(ctu_bits_i.bits) - ctu_bits;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      bits_full_q <= '0;
    end else if (clear_i) begin
      bits_full_q <= '0;
    end else begin
      for (int s = 0; s < 4; s++) begin
        if (ctu_bits_valid_i && (write_slot == 2'(s))) begin
          bits_full_q[s] <= 1'b1;
        end else if (use_bits && (read_slot == 2'(s))) begin
          bits_full_q[s] <= 1'b0;
        end else if (start && first) begin
          bits_full_q[s] <= 1'b0;
        end
      end
    end
  end

  // Frame state: frame QP and buffer at the picture start, and the close
  rc_qp_t frame_qp_q;
  sum_t   start_fill_q;
  rc_qp_t next_qp_q;
  sum_t   next_fill_q;
  logic   closed_q;
  sum_t   close_sum_q;
  rc_qp_t frame_qp_new;
  sum_t   start_fill_new;

  assign frame_qp_new   = !first ? frame_qp_q : restart ? init_qp : next_qp_q;
  assign start_fill_new = !first ? start_fill_q : restart ? '0 : next_fill_q;

  // Stage 1: bits of CTU n-4 into the overrun
  logic [6:1] stage_q;
  sum_t overrun_q;
  sum_t picture_bits_q;
  logic first_q;
  logic row_first_q;
  sum_t bits_step;

  assign bits_step = use_bits ? step_q[read_slot] : '0;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      frame_qp_q <= '0;
      start_fill_q <= '0;
      overrun_q <= '0;
      close_sum_q <= '0;
      picture_bits_q <= '0;
    end else if (clear_i) begin
      frame_qp_q <= '0;
      start_fill_q <= '0;
      overrun_q <= '0;
      close_sum_q <= '0;
      picture_bits_q <= '0;
    end else begin
      if (start) begin
        frame_qp_q <= frame_qp_new;
        start_fill_q <= start_fill_new;
        overrun_q <= (first ? '0 : overrun_q) + bits_step;
      end
      close_sum_q <= ((start && first) ? start_fill_new : close_sum_q) -
                     (start ? ctu_bits : '0) +
                     (ctu_bits_valid_i ? sum_t'(ctu_bits_i.bits) : '0);
      picture_bits_q <= ((start && first) ? '0 : picture_bits_q) +
                        (ctu_bits_valid_i ? sum_t'(ctu_bits_i.bits) : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      first_q <= first;
      row_first_q <= s1.row_first;
    end
  end

  // Stage 2: overrun levels
  logic [Levels-1:0] full_above_q;
  logic [PeakLevels-1:0] peak_above_q;
  logic cut;

  always_ff @(posedge clk_i) begin
    if (stage_q[1]) begin
      for (int j = 1; j <= Levels; j++) begin
        full_above_q[j-1] <= (overrun_q >= full_thr_q[j]);
      end
      for (int j = 1; j <= PeakLevels; j++) begin
        peak_above_q[j-1] <= (overrun_q >= peak_thr_q[j]);
      end
    end
  end

  // Stage 3: target and step window
  rc_qp_t target_q;
  rc_qp_t low_q;
  rc_qp_t high_q;
  rc_qp_t prev_qp_q;
  logic   cut_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[1]) begin
      cut_q <= cut;
    end
    if (stage_q[2]) begin
      rc_qp_t offset;
      rc_qp_t step;
      offset = vbr_mode ? VbrOffset[level_of(Levels'(peak_above_q))] :
          CbrOffset[level_of(full_above_q)];
      step = row_first_q ? 9'sd2 : 9'sd1;
      target_q <= frame_qp_q + offset + (cut_q ? CutOffset : '0);
      low_q <= prev_qp_q - step;
      high_q <= cut_q ? MaxQp : prev_qp_q + step;
    end
  end

  // Stage 4: rate-control QP
  rc_qp_t rc_qp_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      prev_qp_q <= '0;
    end else if (clear_i) begin
      prev_qp_q <= '0;
    end else if (stage_q[4]) begin
      prev_qp_q <= rc_qp_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[3]) begin
      rc_qp_t qp;
      qp = first_q ? target_q : clip(target_q, low_q, high_q);
      rc_qp_q <= fixed_mode ? init_qp : legal(qp, min_qp, max_qp, bd_offset);
    end
  end

  // Stage 5: ROI
  rc_qp_t roi;
  rc_qp_t ctu_qp_q;

  assign roi = cfg_i.roi_en ? QpW'(info_s1_i.roi_offset) : '0;

  always_ff @(posedge clk_i) begin
    if (stage_q[4]) begin
      ctu_qp_q <= legal(rc_qp_q + roi, min_qp, max_qp, bd_offset);
    end
  end

  // Stage 6: lambdas. The record is kept in whole registers, one per field
  // group, because some simulators lose field writes to a struct register
  // that several processes share.
  logic [ 6:0] out_ctu_qp_q;
  logic [23:0] out_md_lambda_q;
  logic [15:0] out_ime_lambda_q;
  logic [ 5:0] lambda_index;

  assign lambda_index = 6'(ctu_qp_q + bd_offset);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      out_ctu_qp_q <= '0;
      out_md_lambda_q <= '0;
      out_ime_lambda_q <= '0;
    end else if (stage_q[5]) begin
      out_ctu_qp_q <= 7'(ctu_qp_q);
      out_md_lambda_q <= MdLambdaTable[lambda_index];
      out_ime_lambda_q <= ImeLambdaTable[lambda_index];
    end
  end

  // Picture close after the last CTU's bits
  logic close_start;
  logic [5:1] close_q;
  sum_t close_budget_q;
  logic close_vbr_q;
  logic close_restart_q;
  logic close_fixed_q;
  rc_qp_t close_min_q;
  rc_qp_t close_max_q;
  rc_qp_t close_bd_q;
  sum_t close_fill_q;
  sum_t close_bits_q;
  sum_t close_aim_q;
  sum_t [Levels:1] close_thr_q;
  logic [Levels-1:0] close_above_q;

  assign close_start = ctu_bits_valid_i && (ctu_bits_i.ctu_idx == last_idx_q);

  // CTUs that the frame-bit guard ended forced, cleared when the picture closes
  logic [CtuIdxW:0] forced_ctus_q;
  logic close_forced_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      forced_ctus_q <= '0;
    end else if (clear_i) begin
      forced_ctus_q <= '0;
    end else begin
      forced_ctus_q <= (close_start ? '0 : forced_ctus_q) +
          (CtuIdxW + 1)'(ctu_forced_valid_i && ctu_forced_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_start) begin
      close_budget_q <= frame_bits;
      close_vbr_q <= vbr_mode;
      close_restart_q <= restart;
      close_fixed_q <= fixed_mode;
      close_min_q <= min_qp;
      close_max_q <= max_qp;
      close_bd_q <= bd_offset;
      close_forced_q <= (forced_ctus_q << 1) >= ((CtuIdxW + 1)'(last_idx_q) + 1'b1);
    end
    if (close_q[1]) begin
      close_fill_q <= (close_sum_q < 0) ? '0 : (close_sum_q > BufferMax) ? BufferMax : close_sum_q;
      close_bits_q <= picture_bits_q <<< 3;
    end
    if (close_q[2]) begin
      close_aim_q <= close_budget_q - (close_vbr_q ? (close_fill_q >>> 3) : (close_fill_q >>> 1));
    end
    if (close_q[3]) begin
      for (int j = 1; j <= Levels; j++) begin
        close_thr_q[j] <= sum_t'(RatioEighths[j-1]) * close_aim_q;
      end
    end
    if (close_q[4]) begin
      for (int j = 1; j <= Levels; j++) begin
        close_above_q[j-1] <= (close_aim_q <= 0) || (close_bits_q >= close_thr_q[j]) ||
            close_forced_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      close_q <= '0;
      closed_q <= 1'b0;
      next_qp_q <= '0;
      next_fill_q <= '0;
    end else if (clear_i) begin
      close_q <= '0;
      closed_q <= 1'b0;
      next_qp_q <= '0;
      next_fill_q <= '0;
    end else begin
      close_q <= {close_q[4:1], close_start};
      if (close_q[5]) begin
        next_qp_q <= close_fixed_q ? frame_qp_q : legal(
            frame_qp_q + FrameStep[level_of(close_above_q)], close_min_q, close_max_q, close_bd_q
        );
        next_fill_q <= close_restart_q ? '0 : close_fill_q;
        closed_q <= 1'b1;
      end else if (start && first) begin
        closed_q <= 1'b0;
      end
    end
  end

  // Scene cuts
  logic act_valid;
  logic [NumQg-1:0][ActW-1:0] mean8;
  logic [3:0][ActW-1:0] mean16;
  logic [ActW-1:0] mean32;

  alr_rc_activity #(
      .ActW(ActW)
  ) u_activity (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .clear_i    (clear_i),
      .bit_depth_i(cfg_i.bit_depth),
      .src_valid_i(src_s1_valid_i),
      .src_i      (src_s1_i),
      .valid_o    (act_valid),
      .mean8_o    (mean8),
      .mean16_o   (mean16),
      .mean32_o   (mean32)
  );

  alr_rc_scene #(
      .ActW(ActW)
  ) u_scene (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .clear_i    (clear_i),
      .start_i    (start),
      .first_i    (first),
      .ctu_idx_i  (s1.ctu_idx),
      .detect_i   (!restart),
      .ctu_cols_i (cfg_i.ctu_cols),
      .ctu_rows_i (cfg_i.ctu_rows),
      .act_valid_i(act_valid),
      .mean32_i   (mean32),
      .cut_o      (cut)
  );

  // Frame-bit allowance
  logic [31:0] allow;
  guard_terms_t terms;
  logic guard_busy;

  alr_rc_guard u_guard (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .clear_i   (clear_i),
      .cfg_i     (cfg_i),
      .start_i   (start),
      .first_i   (first),
      .fill_i    (start_fill_new),
      .ctu_idx_i (s1.ctu_idx),
      .ctu_x_i   (s1.ctu_x),
      .ctu_y_i   (s1.ctu_y),
      .use_bits_i(use_bits),
      .bits_i    (old_bits),
      .busy_o    (guard_busy),
      .allow_o   (allow),
      .terms_o   (terms)
  );

  // Group QPs once the activity is in
  logic aq_valid_q;
  logic qg_valid_q;
  rc_qp_t [NumQg-1:0] aq_q;
  rc_qp_t roi_q;

  always_ff @(posedge clk_i) begin
    if (act_valid) begin
      for (int g = 0; g < NumQg; g++) begin
        logic [ActW-1:0] mean;
        unique case (cfg_i.qg_depth)
          2'd0: mean = mean32;
          2'd1: mean = mean16[g>>2];
          default: mean = mean8[g];
        endcase
        aq_q[g] <= cfg_i.aq_en ? aq_offset(mean) : '0;
      end
      roi_q <= roi;
    end
  end

  qp_t [NumQg-1:0] out_qg_qp_q;
  logic [31:0] out_allow_q;
  guard_terms_t out_terms_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      out_qg_qp_q <= '0;
      out_allow_q <= '0;
      out_terms_q <= '0;
    end else if (aq_valid_q) begin
      for (int g = 0; g < NumQg; g++) begin
        out_qg_qp_q[g] <= 7'(legal(rc_qp_q + roi_q + aq_q[g], min_qp, max_qp, bd_offset));
      end
      out_allow_q <= allow;
      out_terms_q <= terms;
    end
  end

  // Pipeline valids
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
      aq_valid_q <= 1'b0;
      qg_valid_q <= 1'b0;
    end else if (clear_i) begin
      stage_q <= '0;
      aq_valid_q <= 1'b0;
      qg_valid_q <= 1'b0;
    end else begin
      stage_q <= {stage_q[5:1], start};
      aq_valid_q <= act_valid;
      qg_valid_q <= aq_valid_q;
    end
  end

  always_comb begin
    res_o = '0;
    res_o.ctu_qp = out_ctu_qp_q;
    res_o.qg_qp = out_qg_qp_q;
    res_o.md_lambda = out_md_lambda_q;
    res_o.ime_lambda = out_ime_lambda_q;
    res_o.bit_allow = out_allow_q;
    res_o.bit_terms = out_terms_q;
  end
  assign res_valid_o = stage_q[6];
  assign qg_valid_o = qg_valid_q;
  assign done_o = qg_valid_q;

  `ALR_ASSERT(rc_depth_supported, start |-> cfg_i.bit_depth inside {4'd8, 4'd10})
  `ALR_ASSERT(rc_qp_legal, res_valid_o |-> (res_o.ctu_qp <= 51) && (res_o.ctu_qp >= -7'(bd_offset)))
  `ALR_ASSERT(rc_one_record, res_valid_o |=> !res_valid_o)
  `ALR_ASSERT(rc_bits_slot_free, ctu_bits_valid_i |-> !bits_full_q[write_slot])
  `ALR_ASSERT(rc_bits_slot_filled, use_bits |-> bits_full_q[read_slot])
  `ALR_ASSERT(rc_closed_before_start, start && first && !restart |-> closed_q && !(|close_q))
  `ALR_ASSERT(rc_activity_after_qp, act_valid |-> !(|stage_q[4:1]) && !start)
  `ALR_ASSERT(rc_group_after_record, qg_valid_o |-> !(|stage_q))
  `ALR_ASSERT(rc_allow_before_record, aq_valid_q |-> !guard_busy)
  `ALR_ASSERT_KNOWN(rc_valid_known, res_valid_o)
  `ALR_ASSERT_KNOWN(rc_qg_valid_known, qg_valid_o)

endmodule
