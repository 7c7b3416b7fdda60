// Unit testbench of alr_rc against a reference written from the Rate control rules
`timescale 1ns / 1ps
`include "alr_assert.svh"

module tb_rc;
  import alr_pkg::*;
  import alr_rc_tables_pkg::*;

  localparam int SlotWatchdog = 400;
  localparam int RecordDeadline = 8;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1.25 clk_i = ~clk_i;

  int unsigned cyc = 0;
  always @(posedge clk_i) cyc <= cyc + 1;

  // DUT ports
  logic       clear = 1'b0;
  frame_cfg_t cfg = '0;
  logic       slot_start = 1'b0;
  token_vec_t tokens = '0;
  logic       done;
  ctu_info_t  info = '0;
  logic       src_valid = 1'b0;
  src_row_t   src = '0;
  logic       bits_valid = 1'b0;
  logic       forced_valid = 1'b0;
  logic       forced = 1'b0;
  ctu_bits_t  bits = '0;
  logic       res_valid;
  logic       qg_valid;
  rc_res_t    res;

  alr_rc u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear),
      .cfg_i             (cfg),
      .slot_start_i      (slot_start),
      .tokens_i          (tokens),
      .done_o            (done),
      .info_s1_i         (info),
      .src_s1_valid_i    (src_valid),
      .src_s1_i          (src),
      .ctu_bits_valid_i  (bits_valid),
      .ctu_bits_i        (bits),
      .ctu_forced_valid_i(forced_valid),
      .ctu_forced_i      (forced),
      .res_valid_o       (res_valid),
      .qg_valid_o        (qg_valid),
      .res_o             (res)
  );

  int errors = 0;
  int checked_ctus = 0;

  function automatic void fail(input string msg);
    errors++;
    if (errors < 40) $display("ERROR [%0d] %s", cyc, msg);
  endfunction

  // Pictures to run
  typedef struct {
    rc_mode_e mode;
    int       width;
    int       height;
    bit       p010;
    bit       idr;
    longint   frame_bits;
    longint   ctu_bits;
    longint   peak_bits;
    int       init_qp;
    int       min_qp;
    int       max_qp;
    bit       aq_en;
    bit       roi_en;
    int       qg_depth;
    int       scene;
    int       bits_permille;
    int       clear_at;
    bit       exact_bits;
    bit       sao_en;
  } pic_t;

  pic_t   pics                   [   $];

  // Coverage counters
  int     seen_level             [   9];
  int     seen_peak_level        [   5];
  int     seen_aq                [   7];
  int     seen_cut_ctus = 0;
  int     seen_mode              [   3];
  int     seen_depth             [   3];
  int     seen_roi_low = 0;
  int     seen_roi_high = 0;
  int     seen_clamped_allow = 0;
  int     seen_room_cap = 0;
  int     seen_forced_step = 0;
  int     seen_step_limited = 0;
  int     seen_ratio             [   9];
  int     seen_soft_resets = 0;
  int     record_delay = -1;
  int     group_delay = -1;

  // Reference state, named as in the rules
  longint ref_v0;
  int     ref_qf;
  longint ref_next_v0;
  int     ref_next_qf;
  bit     ref_closed;
  bit     ref_seen;
  int     ref_prev_cols;
  int     ref_prev_rows;
  int     ref_table              [2048];
  longint ref_bits               [2048];
  longint ref_sum;
  int     ref_prev_q;
  bit     ref_active;
  bit     ref_cut;
  int     ref_count;
  int     ref_forced_ctus;
  bit     ref_fresh;

  // Expected record of the CTU in S1
  int     exp_ctu_qp;
  int     exp_qg_qp              [  16];
  longint exp_allow;
  guard_terms_t exp_terms;

  // Forced form of a CTU, from the table of the Frame-bit guard section
  function automatic longint ref_forced_bins(input int w, input int h, input bit intra);
    int short_side;
    int long_side;
    int p_bits;
    short_side = (w < h) ? w : h;
    long_side = (w < h) ? h : w;
    case (short_side * 100 + long_side)
      3232, 1616, 808: p_bits = 53;
      816, 1632: p_bits = 106;
      824, 1624: p_bits = 159;
      832: p_bits = 212;
      2424, 2432: p_bits = 318;
      default: p_bits = -1;
    endcase
    if (p_bits < 0) fail($sformatf("reference: no forced form for %0dx%0d", w, h));
    // The I-picture column of the table
    return intra ? ((p_bits == 53) ? 41 : (p_bits == 106) ? 82 : (p_bits == 159) ? 123 :
                    (p_bits == 212) ? 164 : 246) : p_bits;
  endfunction

  function automatic longint ref_end(input pic_t p, input int n);
    int cols;
    cols = (p.width + 31) / 32;
    return (n % cols == cols - 1) ? 16 : 1;
  endfunction

  function automatic longint ref_header(input pic_t p, input int n);
    int cols;
    cols = (p.width + 31) / 32;
    if (n % cols != 0) return 0;
    if (n != 0) return 64;
    return p.idr ? 800 : 96;
  endfunction

  function automatic longint ref_forced_ctu(input pic_t p, input int n);
    int cols;
    int rows;
    int w;
    int h;
    cols = (p.width + 31) / 32;
    rows = (p.height + 31) / 32;
    w = (n % cols == cols - 1) ? p.width - 32 * (cols - 1) : 32;
    h = (n / cols == rows - 1) ? p.height - 32 * (rows - 1) : 32;
    return ref_forced_bins(w, h, p.idr) + (p.sao_en ? 24 : 0) + ref_end(p, n) + ref_header(p, n);
  endfunction

  function automatic int clip(input int x, input int lo, input int hi);
    int y;
    y = (x < hi) ? x : hi;
    return (y > lo) ? y : lo;
  endfunction

  function automatic longint clip_long(input longint x, input longint lo, input longint hi);
    longint y;
    y = (x < hi) ? x : hi;
    return (y > lo) ? y : lo;
  endfunction

  function automatic int bd_offset(input pic_t p);
    return p.p010 ? 12 : 0;
  endfunction

  function automatic int legal(input pic_t p, input int x);
    return clip(clip(x, p.min_qp, p.max_qp), -bd_offset(p), 51);
  endfunction

  function automatic int level(input longint x, input longint unit, input int count);
    int l;
    l = 0;
    for (int j = 1; j <= count; j++) begin
      if (x >= j * unit) l++;
    end
    return l;
  endfunction

  function automatic int ctus_of(input pic_t p);
    return ((p.width + 31) / 32) * ((p.height + 31) / 32);
  endfunction

  function automatic int msb(input longint m);
    int b;
    b = 0;
    for (int i = 0; i < 62; i++) begin
      if (m >= (longint'(1) << i)) b = i;
    end
    return b;
  endfunction

  // Tables of the rules
  int cbr_offset[9] = '{-1, 0, 0, 1, 2, 3, 4, 5, 6};
  int vbr_offset[5] = '{0, 1, 2, 3, 5};
  int frame_step[9] = '{-3, -1, 0, 1, 2, 3, 4, 5, 6};

  function automatic void ref_reset();
    ref_v0 = 0;
    ref_qf = 0;
    ref_next_v0 = 0;
    ref_next_qf = 0;
    ref_closed = 0;
    ref_seen = 0;
    ref_prev_cols = 0;
    ref_prev_rows = 0;
    ref_forced_ctus = 0;
  endfunction

  // Close of a picture once its last CTU has reported
  function automatic void ref_close(input pic_t p);
    longint v1;
    longint b;
    longint aim;
    int r;
    int eighths[8] = '{4, 6, 9, 11, 16, 24, 32, 48};
    int n;
    n = ctus_of(p);
    b = 0;
    for (int m = 0; m < n; m++) b += ref_bits[m];
    v1  = clip_long(ref_v0 + b - p.ctu_bits * n, 0, 64'hFFFF_FFFF);
    aim = p.frame_bits - ((p.mode == RcVbr) ? (v1 >> 3) : (v1 >> 1));
    r   = 0;
    for (int j = 0; j < 8; j++) if (aim <= 0 || 8 * b >= eighths[j] * aim) r++;
    if (2 * ref_forced_ctus >= n) begin
      r = 8;
      seen_forced_step++;
    end
    ref_forced_ctus = 0;
    seen_ratio[r]++;
    ref_next_qf = (p.mode == RcFixed) ? ref_qf : legal(p, ref_qf + frame_step[r]);
    ref_next_v0 = (p.idr || p.mode == RcFixed) ? 0 : v1;
    ref_closed  = 1;
  endfunction

  // Activity of the 8x8 blocks in z-order
  function automatic void ref_activity(input int luma[32][32], input pic_t p,
                                       output longint act[16]);
    for (int by = 0; by < 4; by++) begin
      for (int bx = 0; bx < 4; bx++) begin
        longint sum;
        int g;
        sum = 0;
        for (int y = 0; y < 8; y++) begin
          for (int x = 0; x < 8; x++) begin
            int s;
            s = luma[8*by+y][8*bx+x];
            if (x < 7)
              sum += (luma[8*by+y][8*bx+x+1] > s) ? luma[8*by+y][8*bx+x+1] - s :
                                                              s - luma[8*by+y][8*bx+x+1];
            if (y < 7)
              sum += (luma[8*by+y+1][8*bx+x] > s) ? luma[8*by+y+1][8*bx+x] - s :
                                                              s - luma[8*by+y+1][8*bx+x];
          end
        end
        g = (by / 2) * 8 + (bx / 2) * 4 + (by % 2) * 2 + (bx % 2);
        act[g] = sum >> (p.p010 ? 2 : 0);
      end
    end
  endfunction

  function automatic int aq_of(input longint m);
    return clip(msb(m) - 8, -3, 3);
  endfunction

  // Record of CTU n, then the scene table update
  function automatic void ref_ctu(input pic_t p, input int n, input int roi,
                                  input int luma[32][32]);
    int cols;
    int rows;
    int big_n;
    int q;
    int roi_used;
    longint overrun;
    longint act[16];
    longint m16[4];
    longint m32;
    longint cap;
    longint reserve;
    longint free_bits;
    longint spent;
    longint a;
    int target;
    int offset;
    bit row_first;
    int row;

    cols = (p.width + 31) / 32;
    rows = (p.height + 31) / 32;
    big_n = cols * rows;
    row = n / cols;
    row_first = (n % cols) == 0;

    // Picture start
    if (n == 0) begin
      if (p.idr || p.mode == RcFixed) begin
        ref_qf = p.init_qp;
        ref_v0 = 0;
      end else begin
        if (!ref_closed) fail("reference: P picture without a closed picture before it");
        ref_qf = ref_next_qf;
        ref_v0 = ref_next_v0;
      end
      ref_closed = 0;
      ref_active = !p.idr && p.mode != RcFixed && ref_seen && ref_prev_cols == cols &&
                   ref_prev_rows == rows;
      ref_fresh = !ref_seen;
      ref_seen = 1;
      ref_prev_cols = cols;
      ref_prev_rows = rows;
      ref_cut = 0;
      ref_count = 0;
    end

    // Buffer
    spent = 0;
    for (int m = 0; m <= n - 4; m++) spent += ref_bits[m];
    overrun = spent - p.ctu_bits * ((n > 3) ? n - 3 : 0);

    // Scene cut
    if (n > 0) ref_cut = ref_active && (ref_cut || (ref_count >= 2 && 4 * ref_count >= 3 * n));

    // Rate-control QP
    if (p.mode == RcFixed) begin
      q = p.init_qp;
    end else begin
      if (p.mode == RcCbr) begin
        int l;
        l = level(overrun + 2 * (p.frame_bits >> 3), p.frame_bits >> 3, 8);
        offset = cbr_offset[l];
        seen_level[l]++;
      end else begin
        longint h;
        int l;
        h = (p.peak_bits > p.frame_bits) ? (p.peak_bits - p.frame_bits) >> 2 : 0;
        l = level(overrun, h, 4);
        offset = vbr_offset[l];
        seen_peak_level[l]++;
      end
      target = ref_qf + offset + (ref_cut ? 6 : 0);
      if (n == 0) begin
        q = target;
      end else begin
        int s;
        s = row_first ? 2 : 1;
        q = clip(target, ref_prev_q - s, ref_cut ? 51 : ref_prev_q + s);
        if (q != target) seen_step_limited++;
      end
      q = legal(p, q);
    end
    ref_prev_q = q;
    if (ref_cut) seen_cut_ctus++;

    roi_used   = p.roi_en ? roi : 0;
    exp_ctu_qp = legal(p, q + roi_used);

    // Adaptive offsets
    ref_activity(luma, p, act);
    for (int k = 0; k < 4; k++) m16[k] = (act[4*k] + act[4*k+1] + act[4*k+2] + act[4*k+3]) >> 2;
    m32 = 0;
    for (int g = 0; g < 16; g++) m32 += act[g];
    m32 = m32 >> 4;
    for (int g = 0; g < 16; g++) begin
      int aq;
      aq = 0;
      if (p.aq_en) begin
        aq = (p.qg_depth == 0) ? aq_of(m32) : (p.qg_depth == 1) ? aq_of(m16[g/4]) : aq_of(act[g]);
        seen_aq[aq+3]++;
      end
      exp_qg_qp[g] = legal(p, q + roi_used + aq);
    end

    // Allowance
    if (p.mode == RcFixed || ref_fresh) begin
      exp_allow = 64'hFFFF_FFFF;
    end else begin
      longint room;
      cap  = (p.mode == RcVbr) ? p.peak_bits : p.frame_bits + (p.frame_bits >> 2);
      room = p.frame_bits + p.ctu_bits * big_n - ref_v0;
      if (p.mode == RcCbr && room < cap) begin
        cap = room;
        seen_room_cap++;
      end
      reserve = 0;
      for (int m = n + 1; m < big_n; m++) reserve += ref_forced_ctu(p, m);
      free_bits = cap - spent - reserve;
      if (free_bits < 0) seen_clamped_allow++;
      exp_allow = (free_bits < 0) ? 0 : (free_bits > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : free_bits;
    end
    exp_terms.forced_ctu = GuardTermW'(ref_forced_ctu(p, n));
    exp_terms.fixed = GuardTermW'(ref_end(p, n) + ref_header(p, n));
    exp_terms.sao_max = GuardTermW'(!p.sao_en ? 0 : p.p010 ? 425 : 137);
    exp_terms.sao_off = GuardTermW'(p.sao_en ? 24 : 0);
    exp_terms.forced_cu = GuardTermW'(p.idr ? 41 : 53);

    // Scene table
    begin
      longint prev;
      prev = ref_table[n];
      if (ref_active && ((m32 >= 2 * prev + 64) || (prev >= 2 * m32 + 64))) ref_count++;
      ref_table[n] = int'(m32);
    end
  endfunction

  // Source of one CTU: noise of a chosen amplitude per 8x8 block
  int amp_table[9] = '{0, 1, 3, 6, 12, 25, 50, 100, 255};

  function automatic void make_ctu(input pic_t p, input int n, output int luma[32][32]);
    for (int by = 0; by < 4; by++) begin
      for (int bx = 0; bx < 4; bx++) begin
        int amp;
        int base;
        amp  = amp_table[clip((p.scene*5)%9+(n+by*5+bx*3)%4-1, 0, 8)];
        base = 16 + ((p.scene * 37 + n * 5) % 200);
        for (int y = 0; y < 8; y++) begin
          for (int x = 0; x < 8; x++) begin
            int v;
            v = base + ((amp > 0) ? int'($urandom_range(0, amp)) : 0);
            if (v > 255) v = 255;
            luma[8*by+y][8*bx+x] = p.p010 ? 4 * v + int'($urandom_range(0, 3)) : v;
          end
        end
      end
    end
  endfunction

  function automatic frame_cfg_t cfg_of(input pic_t p);
    frame_cfg_t c;
    c = '0;
    c.width = PicDimW'(p.width);
    c.height = PicDimW'(p.height);
    c.ctu_cols = CtuColW'((p.width + 31) / 32);
    c.ctu_rows = CtuRowW'((p.height + 31) / 32);
    c.fmt = p.p010 ? FmtP010 : FmtNv12;
    c.bit_depth = p.p010 ? 4'd10 : 4'd8;
    c.slice_type = p.idr ? SliceI : SliceP;
    c.idr = p.idr;
    c.init_qp = 7'(p.init_qp);
    c.min_qp = 7'(p.min_qp);
    c.max_qp = 7'(p.max_qp);
    c.rc_mode = p.mode;
    c.aq_en = p.aq_en;
    c.roi_en = p.roi_en;
    c.qg_depth = 2'(p.qg_depth);
    c.rc_frame_bits = 32'(p.frame_bits);
    c.rc_ctu_bits = 24'(p.ctu_bits);
    c.rc_peak_bits = 32'(p.peak_bits);
    c.sao_en = p.sao_en;
    return c;
  endfunction

  // Pipeline of the test: picture and CTU per stage, -1 for a bubble
  int stage_pic[5];
  int stage_ctu[5];
  bit abandon;

  task automatic run_slot();
    int s1_pic;
    int s1_ctu;
    int s4_pic;
    int s4_ctu;
    int luma[32][32];
    int roi;
    int first_row;
    int report_at;
    int clear_at;
    int record_seen;
    int group_seen;
    int end_at;
    longint report_bits;
    pic_t p;

    s1_pic = stage_pic[1];
    s1_ctu = stage_ctu[1];
    s4_pic = stage_pic[4];
    s4_ctu = stage_ctu[4];
    first_row = 1 + int'($urandom_range(0, 3));
    report_at = (s4_ctu >= 0) ? 2 + int'($urandom_range(0, 70)) : -1;
    clear_at = -1;
    record_seen = -1;
    group_seen = -1;
    roi = 0;

    // S1 token, CTU facts and the reference record
    tokens = '0;
    info = '0;
    if (s1_ctu >= 0) begin
      int cols;
      p = pics[s1_pic];
      cols = (p.width + 31) / 32;
      case ($urandom_range(
          0, 5
      ))
        0: roi = -51;
        1: roi = 51;
        default: roi = int'($urandom_range(0, 40)) - 20;
      endcase
      if (p.roi_en && roi == -51) seen_roi_low++;
      if (p.roi_en && roi == 51) seen_roi_high++;
      make_ctu(p, s1_ctu, luma);
      ref_ctu(p, s1_ctu, roi, luma);
      tokens[1].valid = 1'b1;
      tokens[1].ctu_idx = CtuIdxW'(s1_ctu);
      tokens[1].ctu_x = CtuColW'(s1_ctu % cols);
      tokens[1].ctu_y = CtuRowW'(s1_ctu / cols);
      tokens[1].row_first = (s1_ctu % cols) == 0;
      tokens[1].row_last = (s1_ctu % cols) == cols - 1;
      tokens[1].frame_first = s1_ctu == 0;
      tokens[1].frame_last = s1_ctu == ctus_of(p) - 1;
      info.roi_offset = 8'(roi);
      if (p.clear_at == s1_ctu) clear_at = 2 + int'($urandom_range(0, 60));
    end
    if (s4_ctu >= 0) begin
      pic_t p4;
      p4 = pics[s4_pic];
      tokens[4].valid = 1'b1;
      tokens[4].ctu_idx = CtuIdxW'(s4_ctu);
      report_bits = (p4.ctu_bits * p4.bits_permille * (p4.idr ? 6 : 1)) / 1000;
      if (!p4.exact_bits)
        report_bits = report_bits / 2 + longint'($urandom_range(0, 32'(report_bits)));
    end

    // Slot pulse
    slot_start = 1'b1;
    @(posedge clk_i);
    #0.1;
    slot_start = 1'b0;

    // Inputs set in step k are sampled at the k-th edge after the pulse, so they
    // are present in cycle k, and outputs read after that edge belong to cycle k + 1
    end_at = 0;
    for (int k = 1; k < SlotWatchdog; k++) begin
      int row;
      // Source broadcast: above line, 32 luma rows, 16 Cb and 16 Cr rows
      src_valid = 1'b0;
      src = '0;
      row = k - first_row;
      if (s1_ctu >= 0 && row >= 0 && row < 65 && (clear_at < 0 || k < clear_at)) begin
        src_valid = 1'b1;
        for (int x = 0; x < SrcAboveLen; x++) src.pix[x] = PixW'($urandom_range(0, 1023));
        if (row == 0) begin
          src.kind = SrcRowAbove;
          src.row  = '0;
        end else if (row <= 32) begin
          src.kind = SrcRowY;
          src.row  = 5'(row - 1);
          for (int x = 0; x < 32; x++) src.pix[x] = PixW'(luma[row-1][x]);
        end else if (row <= 48) begin
          src.kind = SrcRowCb;
          src.row  = 5'(row - 33);
        end else begin
          src.kind = SrcRowCr;
          src.row  = 5'(row - 49);
        end
      end

      // Frame-bit guard verdict of the CTU, the cycle before its bits
      forced_valid = 1'b0;
      forced = 1'b0;
      if (k + 1 == report_at && (clear_at < 0 || k < clear_at)) begin
        forced_valid = 1'b1;
        // Dear pictures are mostly forced; pictures with exact bits never are
        forced = !pics[s4_pic].exact_bits &&
            ($urandom_range(0, 99) < ((pics[s4_pic].bits_permille >= 2500) ? 85 : 15));
        if (forced) ref_forced_ctus++;
      end

      // Coded bits of the CTU in S4
      bits_valid = 1'b0;
      bits = '0;
      if (k == report_at && (clear_at < 0 || k < clear_at)) begin
        pic_t p4;
        p4 = pics[s4_pic];
        bits_valid = 1'b1;
        bits.ctu_idx = CtuIdxW'(s4_ctu);
        bits.bits = 32'(report_bits);
        ref_bits[s4_ctu] = report_bits;
        if (s4_ctu == ctus_of(p4) - 1) ref_close(p4);
      end

      clear = (k == clear_at);

      @(posedge clk_i);
      #0.1;

      if (clear_at >= 0 && k >= clear_at) begin
        if (res_valid || qg_valid || done) fail("output after the soft reset");
        if (k > clear_at + 4) begin
          abandon = 1;
          clear   = 1'b0;
          break;
        end
        continue;
      end

      // Records
      if (res_valid) begin
        if (s1_ctu < 0) fail("res_valid without a CTU in S1");
        if (record_seen >= 0) fail("second res_valid in one slot");
        record_seen  = k;
        record_delay = k + 1;
        if (k + 1 > RecordDeadline)
          fail($sformatf("res_valid %0d cycles after the slot pulse", k + 1));
        if (int'(res.ctu_qp) != exp_ctu_qp)
          fail(
              $sformatf(
              "picture %0d CTU %0d ctu_qp %0d, expected %0d", s1_pic, s1_ctu, res.ctu_qp, exp_ctu_qp
              ));
        if (res.md_lambda != MdLambdaTable[exp_ctu_qp+bd_offset(
                pics[s1_pic]
            )] || res.ime_lambda != ImeLambdaTable[exp_ctu_qp+bd_offset(
                pics[s1_pic]
            )])
          fail($sformatf("picture %0d CTU %0d lambdas", s1_pic, s1_ctu));
      end
      if (qg_valid != done) fail("done differs from qg_valid");
      if (qg_valid) begin
        if (s1_ctu < 0) fail("qg_valid without a CTU in S1");
        if (record_seen < 0) fail("qg_valid before res_valid");
        if (group_seen >= 0) fail("second qg_valid in one slot");
        group_seen = k;
        if (k + 1 - (first_row + 32) != group_delay) begin
          if (group_delay >= 0)
            fail($sformatf("qg_valid %0d cycles after the last luma row", k + 1 - (first_row + 32)
                 ));
          group_delay = k + 1 - (first_row + 32);
        end
        if (int'(res.ctu_qp) != exp_ctu_qp) fail("ctu_qp changed before qg_valid");
        for (int g = 0; g < 16; g++) begin
          if (int'(res.qg_qp[g]) != exp_qg_qp[g])
            fail($sformatf(
                 "picture %0d CTU %0d qg_qp[%0d] %0d, expected %0d",
                 s1_pic,
                 s1_ctu,
                 g,
                 res.qg_qp[g],
                 exp_qg_qp[g]
                 ));
        end
        if (longint'(res.bit_allow) != exp_allow)
          fail($sformatf(
               "picture %0d CTU %0d bit_allow %0d, expected %0d",
               s1_pic,
               s1_ctu,
               res.bit_allow,
               exp_allow
               ));
        if (res.bit_terms != exp_terms)
          fail($sformatf(
               "picture %0d CTU %0d bit_terms %p, expected %p", s1_pic, s1_ctu, res.bit_terms,
               exp_terms
               ));
        checked_ctus++;
      end

      // Slot end once every stage is done, after a random gap
      if (end_at == 0 && (s1_ctu < 0 || group_seen >= 0) && k >= report_at &&
          (s1_ctu < 0 || k > first_row + 65)) begin
        end_at = k + 1 + int'($urandom_range(0, 6));
      end
      if (end_at != 0 && k >= end_at) break;
      if (k == SlotWatchdog - 1) fail("slot watchdog");
    end
    src_valid = 1'b0;
    bits_valid = 1'b0;
    forced_valid = 1'b0;
    clear = 1'b0;
    if (!abandon && s1_ctu >= 0 && group_seen < 0) fail("no qg_valid in the slot");
  endtask

  // Runs every picture in order, with bubbles and soft resets
  task automatic run_all(input int bubble_percent);
    int next_pic;
    int next_ctu;
    for (int s = 0; s < 5; s++) begin
      stage_pic[s] = -1;
      stage_ctu[s] = -1;
    end
    next_pic = -1;
    next_ctu = 0;
    forever begin
      bit empty;
      for (int s = 4; s > 0; s--) begin
        stage_pic[s] = stage_pic[s-1];
        stage_ctu[s] = stage_ctu[s-1];
      end
      stage_pic[0] = -1;
      stage_ctu[0] = -1;
      empty = 1;
      for (int s = 1; s < 5; s++) if (stage_ctu[s] >= 0) empty = 0;
      if (next_pic >= 0 && next_ctu < ctus_of(pics[next_pic])) begin
        if (int'($urandom_range(0, 99)) >= bubble_percent) begin
          stage_pic[0] = next_pic;
          stage_ctu[0] = next_ctu;
          next_ctu++;
        end
      end else if (empty && next_pic + 1 < pics.size()) begin
        // Picture start: new configuration, then its first CTU enters S0
        next_pic++;
        next_ctu = 1;
        @(posedge clk_i);
        #0.1;
        cfg = cfg_of(pics[next_pic]);
        seen_mode[int'(pics[next_pic].mode)]++;
        seen_depth[pics[next_pic].qg_depth]++;
        repeat (2) @(posedge clk_i);
        #0.1;
        stage_pic[0] = next_pic;
        stage_ctu[0] = 0;
      end else if (empty) begin
        break;
      end
      abandon = 0;
      run_slot();
      if (abandon) begin
        // Soft reset: the rest of the picture is dropped and the next is IDR
        ref_reset();
        seen_soft_resets++;
        for (int s = 0; s < 5; s++) begin
          stage_pic[s] = -1;
          stage_ctu[s] = -1;
        end
        next_ctu = ctus_of(pics[next_pic]);
        if (next_pic + 1 < pics.size()) pics[next_pic+1].idr = 1;
      end
      repeat (int'($urandom_range(0, 2))) @(posedge clk_i);
      #0.1;
    end
  endtask

  function automatic pic_t pic(input rc_mode_e mode, input int width, input int height,
                               input bit p010, input bit idr, input int scene,
                               input int bits_permille);
    pic_t p;
    int   n;
    p.mode = mode;
    p.width = width;
    p.height = height;
    p.p010 = p010;
    p.idr = idr;
    p.init_qp = p010 ? 28 : 34;
    p.min_qp = p010 ? -12 : 10;
    p.max_qp = 51;
    p.aq_en = 1;
    p.roi_en = 0;
    p.qg_depth = 1;
    p.scene = scene;
    p.bits_permille = bits_permille;
    p.clear_at = -1;
    p.exact_bits = 0;
    p.sao_en = (scene % 2) == 1;
    n = ((width + 31) / 32) * ((height + 31) / 32);
    p.ctu_bits = 40 + int'($urandom_range(0, 400));
    p.frame_bits = p.ctu_bits * n + int'($urandom_range(0, 31));
    p.peak_bits = p.frame_bits * 2;
    return p;
  endfunction

  initial begin
    int   seed;
    pic_t p;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    ref_reset();
    for (int i = 0; i < 2048; i++) ref_table[i] = 0;

    // Fixed QP: ROI extremes, every QG depth, Main and Main 10, crossed clamps
    for (int i = 0; i < 6; i++) begin
      p = pic(RcFixed, 64 + 32 * (i % 2), 64, i >= 3, i == 0, i % 3, 1000);
      p.roi_en = 1;
      p.qg_depth = i % 3;
      p.aq_en = (i != 4);
      if (i == 2) begin
        p.min_qp = 40;
        p.max_qp = 30;
      end
      if (i == 5) begin
        p.init_qp = -12;
        p.min_qp  = -12;
        p.max_qp  = 0;
      end
      pics.push_back(p);
    end

    // CBR, 6x3 CTUs: steady, cheap, dear, then a scene cut and recovery. Pictures
    // 15, 16, 18 and 20 report exact bits from an empty buffer, so that the frame
    // steps of levels 1, 6, 7 and 5 are reached whatever the seed
    for (int i = 0; i < 22; i++) begin
      int permille;
      permille = (i < 4) ? 1000 : (i < 6) ? 300 : (i < 8) ? 2500 : (i == 9) ? 6000 :
          (i == 15) ? 650 : (i == 16) ? 1900 : (i == 18) ? 2100 : (i == 20) ? 1650 : 1100;
      p = pic(RcCbr, 192, 96, 0, i == 0 || i == 14 || i == 17 || i == 19, (i < 9) ? 1 : 4,
              permille);
      p.ctu_bits = 200;
      p.frame_bits = 200 * 18;
      p.qg_depth = i % 3;
      p.roi_en = (i % 4) == 3;
      p.exact_bits = (i == 15 || i == 16 || i == 18 || i == 20);
      pics.push_back(p);
    end

    // Capped VBR in Main 10 with a cut, then a picture with the peak below the target
    for (int i = 0; i < 10; i++) begin
      p = pic(RcVbr, 160, 96, 1, i == 0, (i < 5) ? 2 : 7, (i == 5) ? 5000 : (i == 3) ? 1700 : 1200);
      p.ctu_bits = 300;
      p.frame_bits = 300 * 15;
      p.peak_bits = (i == 8) ? p.frame_bits - 100 : p.frame_bits * 3 / 2;
      p.qg_depth = 2;
      p.roi_en = 1;
      p.exact_bits = (i == 3);
      pics.push_back(p);
    end

    // Switch to fixed QP and back to CBR, then a size change in P pictures
    p = pic(RcFixed, 160, 96, 1, 0, 7, 1000);
    pics.push_back(p);
    p = pic(RcCbr, 160, 96, 1, 0, 7, 1000);
    pics.push_back(p);
    p = pic(RcCbr, 96, 64, 1, 0, 3, 900);
    pics.push_back(p);

    // Edge CTUs of every width and height class, SAO on, then a lean IDR in Main
    for (int i = 0; i < 4; i++) begin
      p = pic(RcCbr, 200 - 8 * i, 88 - 8 * i, 1, i == 0, 3, 1000);
      p.sao_en = 1;
      pics.push_back(p);
    end
    p = pic(RcCbr, 72, 40, 0, 1, 3, 1000);
    p.sao_en = 1;
    p.frame_bits = 400;
    p.ctu_bits = 40;
    pics.push_back(p);
    p = pic(RcCbr, 72, 40, 0, 0, 3, 1000);
    pics.push_back(p);

    // Soft reset in mid-picture, then CBR again from an IDR
    p = pic(RcCbr, 128, 96, 0, 0, 3, 1000);
    p.clear_at = 5;
    pics.push_back(p);
    for (int i = 0; i < 4; i++) begin
      p = pic(RcCbr, 128, 96, 0, i == 0, 3, 1000 + 300 * i);
      pics.push_back(p);
    end

    // A larger CBR picture for the in-picture control, with tiny and huge reports
    for (int i = 0; i < 3; i++) begin
      p = pic(RcCbr, 320, 160, 0, i == 0, 5 + (i == 2), (i == 1) ? 20 : 1000);
      p.ctu_bits = 64;
      p.frame_bits = 64 * 50;
      p.aq_en = (i != 1);
      pics.push_back(p);
    end
    p = pic(RcCbr, 320, 160, 0, 0, 6, 400000);
    p.ctu_bits = 64;
    p.frame_bits = 64 * 50;
    pics.push_back(p);
    p = pic(RcVbr, 320, 160, 0, 0, 6, 1000);
    p.ctu_bits = 24'hFFFFFF;
    p.frame_bits = 32'hFFFF_FFFF;
    p.peak_bits = 32'hFFFF_FFFF;
    pics.push_back(p);

    cfg = cfg_of(pics[0]);
    repeat (5) @(posedge clk_i);
    #0.1;
    rst_ni = 1'b1;
    repeat (3) @(posedge clk_i);
    #0.1;

    run_all(15);

    $display("checked %0d CTUs in %0d pictures", checked_ctus, pics.size());
    $display("CTUs per CBR level 0..8: %0d %0d %0d %0d %0d %0d %0d %0d %0d", seen_level[0],
             seen_level[1], seen_level[2], seen_level[3], seen_level[4], seen_level[5],
             seen_level[6], seen_level[7], seen_level[8]);
    $display("pictures per frame step level 0..8: %0d %0d %0d %0d %0d %0d %0d %0d %0d",
             seen_ratio[0], seen_ratio[1], seen_ratio[2], seen_ratio[3], seen_ratio[4],
             seen_ratio[5], seen_ratio[6], seen_ratio[7], seen_ratio[8]);
    $display("CTUs per VBR level 0..4: %0d %0d %0d %0d %0d", seen_peak_level[0],
             seen_peak_level[1], seen_peak_level[2], seen_peak_level[3], seen_peak_level[4]);
    $display("groups per AQ offset -3..3: %0d %0d %0d %0d %0d %0d %0d", seen_aq[0], seen_aq[1],
             seen_aq[2], seen_aq[3], seen_aq[4], seen_aq[5], seen_aq[6]);
    $display("pictures per QG depth 0..2: %0d %0d %0d, per mode fixed, CBR, VBR: %0d %0d %0d",
             seen_depth[0], seen_depth[1], seen_depth[2], seen_mode[0], seen_mode[1], seen_mode[2]);
    $display("cut CTUs %0d, step-limited CTUs %0d, allowances at the floor %0d", seen_cut_ctus,
             seen_step_limited, seen_clamped_allow);
    $display("CTUs capped by the buffer room %0d, pictures forced to the largest step %0d",
             seen_room_cap, seen_forced_step);
    $display("ROI -51 %0d, ROI +51 %0d, soft resets %0d", seen_roi_low, seen_roi_high,
             seen_soft_resets);
    $display("res_valid %0d cycles after the slot pulse, qg_valid %0d after the last luma row",
             record_delay, group_delay);
    for (int l = 0; l < 9; l++)
    if (seen_level[l] == 0) fail($sformatf("CBR level %0d not reached", l));
    for (int l = 0; l < 5; l++)
    if (seen_peak_level[l] == 0) fail($sformatf("VBR level %0d not reached", l));
    for (int a = 0; a < 7; a++)
    if (seen_aq[a] == 0) fail($sformatf("AQ offset %0d not reached", a - 3));
    for (int r = 0; r < 9; r++)
    if (seen_ratio[r] == 0) fail($sformatf("frame step level %0d not reached", r));
    if (seen_cut_ctus == 0) fail("no scene cut detected");
    if (seen_step_limited == 0) fail("no step limit applied");
    if (seen_clamped_allow == 0) fail("no allowance at its floor");
    if (seen_room_cap == 0) fail("no cap from the buffer room");
    if (seen_forced_step == 0) fail("no frame step forced by the frame-bit guard");
    if (seen_roi_low == 0 || seen_roi_high == 0) fail("ROI extremes not driven");
    if (seen_soft_resets == 0) fail("no soft reset in mid-picture");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #5ms;
    $display("TEST FAILED: time-out");
    $finish;
  end

endmodule
