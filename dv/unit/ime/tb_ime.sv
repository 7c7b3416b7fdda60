// Integer search against a model written from the search specification, and
// the fixed-QP rate control against the rules of the rate control page
`timescale 1ns / 1ps

module tb_ime;
  import alr_pkg::*;
  import alr_ime_pkg::*;

  localparam int unsigned PicW = 200;
  localparam int unsigned PicH = 1080;
  localparam int unsigned Budget = 2300;
  localparam int unsigned TimeoutCycles = 6000;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned errors = 0;
  int unsigned seed = 1;

  always #1 clk = ~clk;

  // DUT
  logic clear;
  frame_cfg_t cfg;
  logic slot_start;
  token_vec_t tokens;
  logic done;
  logic src_valid;
  src_row_t src_row;
  ctu_info_t info;
  logic rc_valid;
  rc_res_t rc;
  logic rd_valid;
  ringa_rd_t rd;
  logic data_valid;
  ringa_seg_t data;
  logic release_pulse;
  logic res_valid;
  ime_res_t res;

  alr_ime u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .clear_i           (clear),
      .cfg_i             (cfg),
      .slot_start_i      (slot_start),
      .tokens_i          (tokens),
      .done_o            (done),
      .src_s1_valid_i    (src_valid),
      .src_s1_i          (src_row),
      .info_s1_i         (info),
      .rc_valid_i        (rc_valid),
      .rc_i              (rc),
      .ringa_rd_valid_o  (rd_valid),
      .ringa_rd_o        (rd),
      .ringa_data_valid_i(data_valid),
      .ringa_data_i      (data),
      .ringa_release_o   (release_pulse),
      .res_valid_o       (res_valid),
      .res_o             (res)
  );

  // Pictures
  int ref_pic[PicH][PicW];
  int src_pic[PicH][PicW];
  int ctu_x, ctu_y;

  function automatic int clampi(int v, int lo, int hi);
    return (v < lo) ? lo : (v > hi) ? hi : v;
  endfunction

  function automatic int ref_at(int x, int y);
    return ref_pic[clampi(y, 0, PicH-1)][clampi(x, 0, PicW-1)];
  endfunction

  function automatic int src_at(int x, int y);
    return src_pic[clampi(y, 0, PicH-1)][clampi(x, 0, PicW-1)];
  endfunction

  // Ring A: data two cycles after the request, window clamped into the picture
  ringa_seg_t data_pipe[2];
  logic valid_pipe[2];

  always @(posedge clk) begin
    ringa_seg_t seg;
    if (rd_valid && !rst_n) begin
      $error("ring A read during reset");
      errors++;
    end
    if (rd_valid) begin
      if (int'(rd.x) + 32 > 103 || int'(rd.y) > 71) begin
        $error("ring A read outside the window: x %0d y %0d", rd.x, rd.y);
        errors++;
      end
      for (int i = 0; i < 33; i++) begin
        seg[i] = PixW'(ref_at(int'(info.win_x) + int'(rd.x) + i, int'(info.win_y) + int'(rd.y)));
      end
    end else begin
      seg = 'x;
    end
    data_pipe[0]  <= seg;
    valid_pipe[0] <= rd_valid;
    data_pipe[1]  <= data_pipe[0];
    valid_pipe[1] <= valid_pipe[0];
  end

  assign data = data_pipe[1];
  assign data_valid = valid_pipe[1];

  // Source broadcast of the S1 CTU
  task automatic broadcast();
    int x0, y0;
    src_row_t row;
    x0 = ctu_x * 32;
    y0 = ctu_y * 32;
    repeat ($urandom_range(4, 1)) @(posedge clk);

    // Each record is built whole, then driven with one nonblocking assignment
    row = '0;
    row.kind = SrcRowAbove;
    for (int i = 0; i < SrcAboveLen; i++) begin
      row.pix[i]   = PixW'(src_at(x0 - 1 + i, y0 - 1));
      row.avail[i] = (y0 > 0) && (x0 - 1 + i >= 0) && (x0 - 1 + i < PicW);
    end
    src_row   <= row;
    src_valid <= 1'b1;
    @(posedge clk);
    for (int r = 0; r < 32; r++) begin
      row = '0;
      row.kind = SrcRowY;
      row.row = 5'(r);
      for (int i = 0; i < 32; i++) begin
        row.pix[i]   = PixW'(src_at(x0 + i, y0 + r));
        row.avail[i] = (x0 + i < PicW) && (y0 + r < PicH);
      end
      src_row <= row;
      @(posedge clk);
    end
    for (int r = 0; r < 32; r++) begin
      row = '0;
      row.kind = (r < 16) ? SrcRowCb : SrcRowCr;
      row.row = 5'(r % 16);
      src_row <= row;
      @(posedge clk);
    end
    src_valid <= 1'b0;
  endtask

  // Model: search points and PU costs
  typedef struct {
    int cost;
    int dx;
    int dy;
  } best_m_t;

  best_m_t best_m[NumCuNodes][13];
  int lambda;
  int center_x, center_y;
  int cols8, rows8;
  int sample_col[4] = '{0, 2, 1, 3};

  function automatic int mvd_bits_m(int v);
    int a, k;
    if (v == 0) return 1;
    a = (v < 0) ? -v : v;
    k = 0;
    while ((a >> (k + 1)) != 0) k++;
    return 3 + 2 * k;
  endfunction

  // Node position and size in 4x4 units
  function automatic void node_geom(int n, output int x4, output int y4, output int s4);
    if (n == 0) begin
      x4 = 0;
      y4 = 0;
      s4 = 8;
    end else if (n < 5) begin
      x4 = 4 * ((n - 1) % 2);
      y4 = 4 * ((n - 1) / 2);
      s4 = 4;
    end else begin
      int q, sub;
      q   = (n - 5) / 4;
      sub = (n - 5) % 4;
      x4  = 4 * (q % 2) + 2 * (sub % 2);
      y4  = 4 * (q / 2) + 2 * (sub / 2);
      s4  = 2;
    end
  endfunction

  // PU rectangle relative to its CU, in 4x4 units
  function automatic void pu_rect(int pu, int s, output int x, output int y, output int w,
                                  output int h);
    int q;
    q = s / 4;
    case (pu)
      0: begin
        x = 0;
        y = 0;
        w = s;
        h = s;
      end
      1: begin
        x = 0;
        y = 0;
        w = s;
        h = s / 2;
      end
      2: begin
        x = 0;
        y = s / 2;
        w = s;
        h = s / 2;
      end
      3: begin
        x = 0;
        y = 0;
        w = s / 2;
        h = s;
      end
      4: begin
        x = s / 2;
        y = 0;
        w = s / 2;
        h = s;
      end
      5: begin
        x = 0;
        y = 0;
        w = s;
        h = q;
      end
      6: begin
        x = 0;
        y = q;
        w = s;
        h = s - q;
      end
      7: begin
        x = 0;
        y = 0;
        w = s;
        h = s - q;
      end
      8: begin
        x = 0;
        y = s - q;
        w = s;
        h = q;
      end
      9: begin
        x = 0;
        y = 0;
        w = q;
        h = s;
      end
      10: begin
        x = q;
        y = 0;
        w = s - q;
        h = s;
      end
      11: begin
        x = 0;
        y = 0;
        w = s - q;
        h = s;
      end
      default: begin
        x = s - q;
        y = 0;
        w = q;
        h = s;
      end
    endcase
  endfunction

  function automatic int pus_of(int n);
    return (n >= 5) ? 5 : 13;
  endfunction

  // Refresh limit of the next slot, 0 when the CTU is not in the refreshed area
  int refresh_limit = 0;

  task automatic model_search(int pmv_x, int pmv_y);
    int sad4[8][8];
    for (int n = 0; n < NumCuNodes; n++) begin
      for (int p = 0; p < 13; p++) begin
        best_m[n][p].cost = 32'h7fffffff;
      end
    end
    for (int k = 0; k < 65; k++) begin
      for (int j = 0; j < 33; j++) begin
        int dx, dy, bits, mv_cost;
        dx = k - 32;
        dy = (k % 2 == 0) ? j - 16 : 16 - j;
        for (int by = 0; by < 8; by++) begin
          for (int bx = 0; bx < 8; bx++) begin
            sad4[by][bx] = 0;
            if (ctu_x * 32 + 4 * bx < PicW && ctu_y * 32 + 4 * by < PicH) begin
              for (int s = 0; s < 4; s++) begin
                int x, y, a, b;
                x = 4 * bx + sample_col[s];
                y = 4 * by + s;
                a = src_at(ctu_x * 32 + x, ctu_y * 32 + y);
                b = ref_at(int'(info.win_x) + 36 + dx + x, int'(info.win_y) + 20 + dy + y);
                sad4[by][bx] += (a > b) ? a - b : b - a;
              end
            end
          end
        end
        if (refresh_limit != 0 && int'(info.win_x) + 71 + dx >= refresh_limit) continue;
        bits = mvd_bits_m(4 * (center_x + dx) - pmv_x) + mvd_bits_m(4 * (center_y + dy) - pmv_y);
        mv_cost = (lambda * bits) >> 4;
        for (int n = 0; n < NumCuNodes; n++) begin
          int x4, y4, s4;
          node_geom(n, x4, y4, s4);
          for (int p = 0; p < pus_of(n); p++) begin
            int px, py, pw, ph, sad, cost;
            pu_rect(p, s4, px, py, pw, ph);
            sad = 0;
            for (int yy = 0; yy < ph; yy++) begin
              for (int xx = 0; xx < pw; xx++) begin
                sad += sad4[y4+py+yy][x4+px+xx];
              end
            end
            cost = sad + mv_cost;
            if (cost < best_m[n][p].cost) begin
              best_m[n][p].cost = cost;
              best_m[n][p].dx   = dx;
              best_m[n][p].dy   = dy;
            end
          end
        end
      end
    end
  endtask

  // Model: split and PartMode
  int part_m[NumCuNodes];
  int split16_m[4];
  int split32_m;

  function automatic int bitcost(int b);
    return (lambda * b) >> 4;
  endfunction

  task automatic model_decide(bit amp_en);
    int first_pu[7] = '{0, 1, 3, 5, 7, 9, 11};
    int j_cu[NumCuNodes];
    bit outside[NumCuNodes], crossing[NumCuNodes];
    int j16[4];
    for (int n = 0; n < NumCuNodes; n++) begin
      int x4, y4, s4, x8, y8, s8, s, best_j, best_p;
      node_geom(n, x4, y4, s4);
      x8 = x4 / 2;
      y8 = y4 / 2;
      s8 = s4 / 2;
      outside[n] = (x8 >= cols8) || (y8 >= rows8);
      crossing[n] = !outside[n] && (x8 + s8 > cols8 || y8 + s8 > rows8);
      s = (n < 5 && !crossing[n]) ? 1 : 0;
      best_j = 0;
      best_p = 0;
      if (!outside[n]) begin
        for (int p = 0; p < 7; p++) begin
          int pb, j;
          if (p >= 3 && (n >= 5 || !amp_en)) continue;
          pb = (p == 0) ? 1 : (p < 3) ? ((n >= 5 || !amp_en) ? 2 : 3) : 4;
          j  = best_m[n][first_pu[p]].cost + bitcost(pb + s);
          if (p != 0) j += best_m[n][first_pu[p]+1].cost;
          if (p == 0 || j < best_j) begin
            best_j = j;
            best_p = p;
          end
        end
      end
      j_cu[n]   = best_j;
      part_m[n] = best_p;
    end
    for (int i = 0; i < 4; i++) begin
      int js;
      js = bitcost(crossing[1+i] ? 0 : 1);
      for (int c = 0; c < 4; c++) js += j_cu[5+4*i+c];
      if (outside[1+i]) begin
        split16_m[i] = 0;
        j16[i] = 0;
      end else if (crossing[1+i] || js < j_cu[1+i]) begin
        split16_m[i] = 1;
        j16[i] = js;
      end else begin
        split16_m[i] = 0;
        j16[i] = j_cu[1+i];
      end
    end
    begin
      int js;
      js = bitcost(crossing[0] ? 0 : 1) + j16[0] + j16[1] + j16[2] + j16[3];
      split32_m = (crossing[0] || js < j_cu[0]) ? 1 : 0;
    end
    for (int n = 0; n < NumCuNodes; n++) begin
      if (outside[n]) part_m[n] = -1;
    end
  endtask

  // Checks
  function automatic int part_enum(int p);
    return (p < 3) ? p : p + 1;
  endfunction

  task automatic check_best(string name);
    int first_pu[7] = '{0, 1, 3, 5, 7, 9, 11};
    for (int n = 0; n < NumCuNodes; n++) begin
      for (int p = 0; p < pus_of(n); p++) begin
        best_t got;
        if (n == 0) got = u_dut.best32[p];
        else if (n < 5) got = u_dut.best16[n-1][p];
        else got = u_dut.best8[n-5][p];
        if (int'(got.cost) != best_m[n][p].cost || int'(got.point.dx) != best_m[n][p].dx ||
            int'(got.point.dy) != best_m[n][p].dy) begin
          if (errors < 20) begin
            $display("%s: node %0d PU %0d got cost %0d (%0d,%0d) expected %0d (%0d,%0d)", name, n,
                     p, int'(got.cost), int'(got.point.dx), int'(got.point.dy), best_m[n][p].cost,
                     best_m[n][p].dx, best_m[n][p].dy);
          end
          errors++;
        end
      end
    end
    if (res.split32 !== 1'(split32_m)) begin
      $display("%s: split32 got %0d expected %0d", name, res.split32, split32_m);
      errors++;
    end
    for (int i = 0; i < 4; i++) begin
      if (res.split16[i] !== 1'(split16_m[i])) begin
        $display("%s: split16[%0d] got %0d expected %0d", name, i, res.split16[i], split16_m[i]);
        errors++;
      end
    end
    for (int n = 0; n < NumCuNodes; n++) begin
      part_mode_e want_part;
      mv_t want_mv[2];
      want_mv[0] = '0;
      want_mv[1] = '0;
      want_part  = Part2Nx2N;
      if (part_m[n] >= 0) begin
        int p;
        p = part_m[n];
        want_part = part_mode_e'(part_enum(p));
        want_mv[0].x = 16'(4 * (center_x + best_m[n][first_pu[p]].dx));
        want_mv[0].y = 16'(4 * (center_y + best_m[n][first_pu[p]].dy));
        if (p != 0) begin
          want_mv[1].x = 16'(4 * (center_x + best_m[n][first_pu[p]+1].dx));
          want_mv[1].y = 16'(4 * (center_y + best_m[n][first_pu[p]+1].dy));
        end
      end
      if (res.part[n] !== want_part || res.pu_mv[n][0] !== want_mv[0] ||
          res.pu_mv[n][1] !== want_mv[1]) begin
        $display("%s: node %0d got %s (%0d,%0d) (%0d,%0d) expected %s (%0d,%0d) (%0d,%0d)", name,
                 n, res.part[n].name(), int'(res.pu_mv[n][0].x), int'(res.pu_mv[n][0].y),
                 int'(res.pu_mv[n][1].x), int'(res.pu_mv[n][1].y), want_part.name(),
                 int'(want_mv[0].x), int'(want_mv[0].y), int'(want_mv[1].x), int'(want_mv[1].y));
        errors++;
      end
    end
    if (res.ctu_mv.x !== 16'(4 * (center_x + best_m[0][0].dx)) ||
        res.ctu_mv.y !== 16'(4 * (center_y + best_m[0][0].dy))) begin
      $display("%s: ctu_mv mismatch", name);
      errors++;
    end
  endtask

  // Rate control beside the search
  frame_cfg_t rc_cfg;
  ctu_info_t rc_info;
  logic rc_slot;
  logic rc_done;
  logic rc_res_valid;
  rc_res_t rc_res;

  alr_rc u_rc (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .clear_i         (clear),
      .cfg_i           (rc_cfg),
      .slot_start_i    (rc_slot),
      .tokens_i        (tokens),
      .done_o          (rc_done),
      .info_s1_i       (rc_info),
      .src_s1_valid_i  (1'b0),
      .src_s1_i        ('0),
      .ctu_bits_valid_i(1'b0),
      .ctu_bits_i      ('0),
      .res_valid_o     (rc_res_valid),
      .qg_valid_o      (),
      .res_o           (rc_res)
  );

  // Lambdas straight from the formulas of the rate control page
  function automatic int md_lambda_m(int q);
    real value;
    value = 0.57 * (2.0 ** ((q - 12) / 3.0));
    return int'($floor(value * 64.0 + 0.5));
  endfunction

  function automatic int ime_lambda_m(int q);
    real target, best_error;
    int best;
    target = 16.0 * $sqrt(0.57 * (2.0 ** ((q - 12) / 3.0)));
    best = 1;
    best_error = 1.0e9;
    for (int a = 0; a < 16; a++) begin
      for (int b = 0; b <= a; b++) begin
        int  value;
        real error;
        value = (1 << a) | (1 << b);
        error = (value > target) ? value - target : target - value;
        if (error < best_error || (error == best_error && value < best)) begin
          best = value;
          best_error = error;
        end
      end
    end
    return best;
  endfunction

  task automatic check_rc(int depth, int init_qp, int min_qp, int max_qp, bit roi_en, int roi);
    int qp, offset, cycles;
    offset = 6 * (depth - 8);
    qp = init_qp + (roi_en ? roi : 0);
    // Rate control page: the lower bound wins when the window crosses
    qp = (qp > max_qp) ? max_qp : qp;
    qp = (qp < min_qp) ? min_qp : qp;
    qp = clampi(qp, -offset, 51);
    rc_cfg <= '0;
    rc_cfg.bit_depth <= 4'(depth);
    rc_cfg.init_qp <= 7'(init_qp);
    rc_cfg.min_qp <= 7'(min_qp);
    rc_cfg.max_qp <= 7'(max_qp);
    rc_cfg.roi_en <= roi_en;
    rc_info <= '0;
    rc_info.roi_offset <= 8'(roi);
    tokens <= '0;
    tokens[1].valid <= 1'b1;
    @(posedge clk);
    rc_slot <= 1'b1;
    @(posedge clk);
    rc_slot <= 1'b0;
    cycles = 1;
    while (!rc_res_valid && cycles < 20) begin
      @(posedge clk);
      cycles++;
    end
    // qg_qp and done follow the source broadcast, which this bench does not
    // drive, so only the early lambdas are checked here and alr_rc's own
    // testbench checks the rest
    if (cycles > 8) begin
      $display("rc: record after %0d cycles", cycles);
      errors++;
    end
    if (int'(rc_res.ctu_qp) != qp || int'(rc_res.md_lambda) != md_lambda_m(
            qp + offset
        ) || int'(rc_res.ime_lambda) != ime_lambda_m(
            qp + offset
        )) begin
      $display(
          "rc: depth %0d qp %0d (%0d..%0d) roi %0d/%0d got qp %0d lambdas %0d %0d, expected %0d %0d %0d",
          depth, init_qp, min_qp, max_qp, roi_en, roi, rc_res.ctu_qp, rc_res.md_lambda,
          rc_res.ime_lambda, qp, md_lambda_m(qp + offset), ime_lambda_m(qp + offset));
      errors++;
    end
  endtask

  // Rate control cases and search slots. They run from these tables through one call of
  // each task, because Verilator inlines every call, and a call per case made this bench
  // the longest compile of the suite.
  typedef struct {
    int depth;
    int init_qp;
    int min_qp;
    int max_qp;
    bit roi_en;
    int roi;
  } rc_case_t;

  rc_case_t rc_cases[$];

  typedef enum int {
    FillKeep,
    FillRandom,
    FillSmooth,
    FillTwoMotions,
    FillFlat
  } fill_kind_e;

  typedef enum int {
    StepSlot,
    StepBubble,
    StepCleared
  } step_kind_e;

  // Fill arguments in order: random (max, pan x, pan y, noise), smooth (max, pan x, pan y),
  // two motions (rows, band x, band y, rest x, rest y), flat (value)
  typedef struct packed {
    step_kind_e kind;
    int ctu_x;
    int ctu_y;
    int refresh_limit;
    fill_kind_e fill;
    int fill_a;
    int fill_b;
    int fill_c;
    int fill_d;
    int fill_e;
    bit intra;
    bit amp_en;
    int pmv_x;
    int pmv_y;
    int win_dx;
    int win_dy;
    int ime_lambda;
    int pan_x;
    int pan_y;
    int clear_at;
  } step_t;

  localparam int NumSteps = 21;

  localparam step_t Steps[NumSteps] = '{
      // Random 10-bit window, centered integer predictor
      '{StepSlot, 2, 5, 0, FillRandom, 1023, 0, 0, 0, 0, 0, 1, 8, -12, 0, 0, 128, 0, 0, 0},
      // Panned 8-bit source with noise, true vector inside the range
      '{StepSlot, 3, 10, 0, FillRandom, 255, 5, -3, 2, 0, 0, 1, 0, 0, 0, 0, 96, 5, -3, 0},
      // Right edge of a 200-wide picture, AMP off, fractional predictor
      '{StepSlot, 6, 0, 0, FillSmooth, 255, -7, 4, 0, 0, 0, 0, -27, 6, 0, 0, 64, -7, 4, 0},
      // Last row of a 1080-line picture (24 lines)
      '{StepSlot, 1, 33, 0, FillRandom, 1023, 11, 2, 4, 0, 0, 1, 40, 8, 0, 0, 160, 11, 2, 0},
      // Bottom-right corner, 8x24 inside the picture
      '{StepSlot, 6, 33, 0, FillRandom, 255, -2, -9, 0, 0, 0, 1, 0, 0, 0, 0, 32, -2, -9, 0},
      // Flat picture: every SAD is zero, so the vector cost and tie-breaks decide
      '{StepSlot, 4, 17, 0, FillFlat, 300, 0, 0, 0, 0, 0, 1, 6, -10, 1, -1, 4352, 0, 0, 0},
      // I picture: no search, then a bubble
      '{StepSlot, 4, 17, 0, FillKeep, 0, 0, 0, 0, 0, 1, 1, 0, 0, 0, 0, 128, 0, 0, 0},
      '{StepBubble, 4, 17, 0, FillKeep, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      // Window placed off the predictor, large lambda
      '{StepSlot, 5, 20, 0, FillSmooth, 1023, 20, -14, 0, 0, 0, 1, -64, 36, 3, -2, 1088, 20, -14, 0},
      // A band of 8 rows or columns with its own motion, so AMP shapes can win
      '{StepSlot, 3, 7, 0, FillTwoMotions, 1, -6, 3, 4, -2, 0, 1, 0, 0, 0, 0, 32, 4, -2, 0},
      '{StepSlot, 3, 7, 0, FillTwoMotions, 0, 9, -5, -3, 2, 0, 1, 0, 0, 0, 0, 32, -3, 2, 0},
      '{StepSlot, 3, 7, 0, FillKeep, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 32, -3, 2, 0},
      // Refreshed CTUs: the true vector lies past the refresh limit. Column 0 with
      // refresh column 1 keeps dx up to 16, column 3 with refresh column 5 up to 20.
      '{StepSlot, 0, 4, 24, FillRandom, 255, 2, 2, 2, 0, 0, 1, -112, 0, 0, 0, 96, 2, 2, 0},
      '{StepSlot, 3, 6, 152, FillRandom, 1023, 25, -4, 3, 0, 0, 1, 0, 0, 0, 0, 64, 25, -4, 0},
      '{StepSlot, 3, 6, 152, FillSmooth, 255, 14, 1, 0, 0, 0, 0, 0, 0, 0, 0, 64, 14, 1, 0},
      // Soft reset in the fill, the search and the decision, each followed by a normal CTU
      '{StepCleared, 2, 3, 0, FillRandom, 255, 3, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 20},
      '{StepSlot, 2, 3, 0, FillKeep, 0, 0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 64, 3, 1, 0},
      '{StepCleared, 2, 3, 0, FillKeep, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1200},
      '{StepSlot, 2, 3, 0, FillKeep, 0, 0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 64, 3, 1, 0},
      '{StepCleared, 2, 3, 0, FillKeep, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 2205},
      '{StepSlot, 2, 3, 0, FillKeep, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 64, 3, 1, 0}
  };

  localparam string StepNames[NumSteps] = '{
      "random",
      "pan",
      "right-edge",
      "bottom-row",
      "corner",
      "flat",
      "intra",
      "bubble",
      "offset-window",
      "band-rows",
      "band-columns",
      "band-columns-no-amp",
      "refresh-column-0",
      "refresh-cut",
      "refresh-inside",
      "clear-fill",
      "after-clear-fill",
      "clear-search",
      "after-clear-search",
      "clear-decide",
      "after-clear-decide"
  };

  // One S1 slot
  int unsigned max_cycles = 0;
  int unsigned releases;
  int unsigned results;

  always @(posedge clk) begin
    if (release_pulse) releases++;
    if (res_valid) results++;
    if (res_valid !== done) begin
      $error("res_valid and done differ");
      errors++;
    end
  end

  task automatic run_slot(string name, bit intra, bit amp_en, int pmv_x, int pmv_y, int win_dx,
                          int win_dy, int ime_lambda, int pan_x, int pan_y);
    int unsigned cycles;
    cfg <= '0;
    cfg.width <= PicDimW'(PicW);
    cfg.height <= PicDimW'(PicH);
    cfg.amp_en <= amp_en;
    cfg.slice_type <= intra ? SliceI : SliceP;
    info <= '0;
    info.pmv.x <= 16'(pmv_x);
    info.pmv.y <= 16'(pmv_y);
    info.win_x <= 13'(ctu_x * 32 + (pmv_x >>> 2) + win_dx - 36);
    info.win_y <= 13'(ctu_y * 32 + (pmv_y >>> 2) + win_dy - 20);
    info.refresh_limited <= (refresh_limit != 0);
    info.refresh_limit_x <= 13'(refresh_limit);
    tokens <= '0;
    tokens[1].valid <= 1'b1;
    tokens[1].ctu_x <= CtuColW'(ctu_x);
    tokens[1].ctu_y <= CtuRowW'(ctu_y);
    releases = 0;
    results  = 0;
    @(posedge clk);
    slot_start <= 1'b1;
    @(posedge clk);
    slot_start <= 1'b0;
    cycles = 1;
    fork
      broadcast();
      begin
        repeat ($urandom_range(7, 0)) @(posedge clk);
        rc <= '0;
        rc.ime_lambda <= 16'(ime_lambda);
        rc_valid <= 1'b1;
        @(posedge clk);
        rc_valid <= 1'b0;
      end
      begin
        while (!done && cycles < TimeoutCycles) begin
          @(posedge clk);
          cycles++;
        end
      end
    join
    if (cycles >= TimeoutCycles) begin
      $display("%s: time-out", name);
      errors++;
      return;
    end
    repeat (3) @(posedge clk);
    if (releases != 1 || results != 1) begin
      $display("%s: %0d releases and %0d results", name, releases, results);
      errors++;
    end
    if (cycles > max_cycles) max_cycles = cycles;
    if (intra) begin
      if (res !== '0) begin
        $display("%s: I picture record not zero", name);
        errors++;
      end
    end else begin
      center_x = int'(info.win_x) + 36 - 32 * ctu_x;
      center_y = int'(info.win_y) + 20 - 32 * ctu_y;
      lambda = ime_lambda;
      cols8 = clampi((PicW - 32 * ctu_x) / 8, 0, 4);
      rows8 = clampi((PicH - 32 * ctu_y) / 8, 0, 4);
      model_search(pmv_x, pmv_y);
      model_decide(amp_en);
      check_best(name);
      $display("%s: %0d cycles, 32x32 vector (%0d,%0d), pan (%0d,%0d), split32 %0d, parts %s %s",
               name, cycles, int'(res.ctu_mv.x), int'(res.ctu_mv.y), pan_x, pan_y, res.split32,
               res.part[0].name(), res.part[1].name());
    end
  endtask

  // A slot whose S1 token is a bubble: the unit must stay silent
  task automatic run_bubble();
    tokens <= '0;
    results = 0;
    @(posedge clk);
    slot_start <= 1'b1;
    @(posedge clk);
    slot_start <= 1'b0;
    repeat (100) begin
      @(posedge clk);
      if (done || rd_valid) begin
        $display("bubble slot: the unit answered");
        errors++;
      end
    end
  endtask

  // Soft reset part way through a slot: nothing may come out of it afterwards
  task automatic run_cleared(int unsigned clear_at);
    int unsigned cycles;
    cfg <= '0;
    cfg.width <= PicDimW'(PicW);
    cfg.height <= PicDimW'(PicH);
    cfg.slice_type <= SliceP;
    info <= '0;
    info.win_x <= 13'(ctu_x * 32 - 36);
    info.win_y <= 13'(ctu_y * 32 - 20);
    tokens <= '0;
    tokens[1].valid <= 1'b1;
    tokens[1].ctu_x <= CtuColW'(ctu_x);
    tokens[1].ctu_y <= CtuRowW'(ctu_y);
    @(posedge clk);
    slot_start <= 1'b1;
    @(posedge clk);
    slot_start <= 1'b0;
    fork
      broadcast();
      begin
        rc <= '0;
        rc.ime_lambda <= 16'd64;
        rc_valid <= 1'b1;
        @(posedge clk);
        rc_valid <= 1'b0;
      end
      begin
        repeat (clear_at) @(posedge clk);
        clear <= 1'b1;
        @(posedge clk);
        clear <= 1'b0;
      end
    join
    releases = 0;
    results  = 0;
    cycles   = 0;
    while (cycles < 3000) begin
      @(posedge clk);
      cycles++;
      if (rd_valid) begin
        $display("clear at %0d: ring still read after the soft reset", clear_at);
        errors++;
        break;
      end
    end
    if (releases != 0 || results != 0) begin
      $display("clear at %0d: %0d releases and %0d results after the soft reset", clear_at,
               releases, results);
      errors++;
    end
  endtask

  // Scenes
  task automatic fill_random(int max_value, int pan_x, int pan_y, int noise);
    for (int y = 0; y < PicH; y++) begin
      for (int x = 0; x < PicW; x++) begin
        ref_pic[y][x] = $urandom_range(max_value, 0);
      end
    end
    for (int y = 0; y < PicH; y++) begin
      for (int x = 0; x < PicW; x++) begin
        int v;
        v = ref_at(x + pan_x, y + pan_y) + ((noise > 0) ? $urandom_range(2 * noise, 0) - noise : 0);
        src_pic[y][x] = clampi(v, 0, max_value);
      end
    end
  endtask

  task automatic fill_smooth(int max_value, int pan_x, int pan_y);
    for (int y = 0; y < PicH; y++) begin
      for (int x = 0; x < PicW; x++) begin
        ref_pic[y][x] = ((x * 7 + y * 3) % 64) * max_value / 64 + $urandom_range(3, 0);
      end
    end
    for (int y = 0; y < PicH; y++) begin
      for (int x = 0; x < PicW; x++) begin
        src_pic[y][x] = ref_at(x + pan_x, y + pan_y);
      end
    end
  endtask

  // Two motions inside each CTU: a band of 8 columns or rows moves apart from the rest
  task automatic fill_two_motions(bit rows, int band_x, int band_y, int rest_x, int rest_y);
    for (int y = 0; y < PicH; y++) begin
      for (int x = 0; x < PicW; x++) begin
        ref_pic[y][x] = $urandom_range(255, 0);
      end
    end
    for (int y = 0; y < PicH; y++) begin
      for (int x = 0; x < PicW; x++) begin
        bit in_band;
        in_band = rows ? ((y % 32) < 8) : ((x % 32) >= 24);
        src_pic[y][x] = in_band ? ref_at(x + band_x, y + band_y) : ref_at(x + rest_x, y + rest_y);
      end
    end
  endtask

  task automatic fill_flat(int value);
    for (int y = 0; y < PicH; y++) begin
      for (int x = 0; x < PicW; x++) begin
        ref_pic[y][x] = value;
        src_pic[y][x] = value;
      end
    end
  endtask

  initial begin
    // Reset falls just after time zero, so the asynchronous reset of every
    // flop sees an edge even when the simulator starts it from a random value
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    clear = 1'b0;
    slot_start = 1'b0;
    tokens = '0;
    cfg = '0;
    info = '0;
    src_valid = 1'b0;
    src_row = '0;
    rc_valid = 1'b0;
    rc = '0;
    rc_cfg = '0;
    rc_info = '0;
    rc_slot = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Rate control: every QP of both depths, then random windows and ROI offsets
    for (int q = -12; q <= 51; q++) rc_cases.push_back('{10, q, -12, 51, 0, 0});
    for (int q = 0; q <= 51; q++) rc_cases.push_back('{8, q, 0, 51, 0, 0});
    rc_cases.push_back('{8, 30, -20, 60, 1, -40});
    rc_cases.push_back('{10, 30, -20, 60, 1, -51});
    rc_cases.push_back('{8, 20, 40, 30, 0, 0});
    rc_cases.push_back('{8, 50, 0, 51, 1, 51});
    for (int i = 0; i < 200; i++) begin
      rc_case_t drawn;
      drawn.depth = $urandom_range(1, 0) ? 10 : 8;
      drawn.init_qp = $urandom_range(63, 0) - 12;
      drawn.min_qp = $urandom_range(63, 0) - 12;
      drawn.max_qp = $urandom_range(63, 0) - 12;
      drawn.roi_en = 1'($urandom_range(1, 0));
      drawn.roi = $urandom_range(102, 0) - 51;
      rc_cases.push_back(drawn);
    end
    foreach (rc_cases[i]) begin
      check_rc(rc_cases[i].depth, rc_cases[i].init_qp, rc_cases[i].min_qp, rc_cases[i].max_qp,
               rc_cases[i].roi_en, rc_cases[i].roi);
    end

    // Search slots
    for (int i = 0; i < NumSteps; i++) begin
      step_t step;
      step = Steps[i];
      ctu_x = step.ctu_x;
      ctu_y = step.ctu_y;
      refresh_limit = step.refresh_limit;
      case (step.fill)
        FillRandom: fill_random(step.fill_a, step.fill_b, step.fill_c, step.fill_d);
        FillSmooth: fill_smooth(step.fill_a, step.fill_b, step.fill_c);
        FillTwoMotions:
        fill_two_motions(step.fill_a != 0, step.fill_b, step.fill_c, step.fill_d, step.fill_e);
        FillFlat: fill_flat(step.fill_a);
        default: ;
      endcase
      case (step.kind)
        StepSlot:
        run_slot(StepNames[i], step.intra, step.amp_en, step.pmv_x, step.pmv_y, step.win_dx,
                 step.win_dy, step.ime_lambda, step.pan_x, step.pan_y);
        StepBubble: run_bubble();
        default: run_cleared(step.clear_at);
      endcase
    end
    $display("IME worst case %0d cycles per CTU (budget %0d)", max_cycles, Budget);
    if (max_cycles > Budget) begin
      $display("budget exceeded");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
