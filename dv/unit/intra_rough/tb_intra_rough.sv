// Rough intra search against a model written from the intra search specification
`timescale 1ns / 1ps

module tb_intra_rough;
  import alr_pkg::*;

  localparam int unsigned PicW = 200;
  localparam int unsigned PicH = 1080;
  localparam int unsigned Budget = 2300;
  localparam int unsigned TimeoutCycles = 5000;
  localparam int MaxCost = (1 << 20) - 1;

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
  logic res_valid;
  intra_res_t res;

  alr_intra_rough u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .clear_i       (clear),
      .cfg_i         (cfg),
      .slot_start_i  (slot_start),
      .tokens_i      (tokens),
      .done_o        (done),
      .src_s1_valid_i(src_valid),
      .src_s1_i      (src_row),
      .info_s1_i     (info),
      .rc_valid_i    (rc_valid),
      .rc_i          (rc),
      .res_valid_o   (res_valid),
      .res_o         (res)
  );

  // Source picture
  int pic[PicH][PicW];
  int ctu_x, ctu_y;
  int bit_depth;

  function automatic int clampi(int v, int lo, int hi);
    return (v < lo) ? lo : (v > hi) ? hi : v;
  endfunction

  function automatic int pix_at(int x, int y);
    return pic[clampi(y, 0, PicH-1)][clampi(x, 0, PicW-1)];
  endfunction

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
      row.pix[i]   = PixW'(pix_at(x0 - 1 + i, y0 - 1));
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
        row.pix[i]   = PixW'(pix_at(x0 + i, y0 + r));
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

  // Model: neighbour availability, CTU-relative coordinates
  function automatic bit nbr_avail(int x, int y);
    int gx, gy;
    gx = ctu_x * 32 + x;
    gy = ctu_y * 32 + y;
    if (gx < 0 || gy < 0 || gx >= PicW || gy >= PicH) return 0;
    if (y == -1) return (ctu_y > 0) && (x >= -1) && (x <= 63);
    if (x == -1) return (ctu_x > 0) && (y >= 0) && (y <= 31);
    return (x >= 0) && (x <= 31) && (y >= 0) && (y <= 31);
  endfunction

  // Neighbours of a PU after substitution: left[0..2N-1], corner, top[0..2N-1]
  int left_n[64], top_n[64], corner_n;

  task automatic gather(int px, int py, int n);
    int value [129];
    bit avail [129];
    int count;
    count = 4 * n + 1;
    // Scan order: p[-1][2N-1] up to p[-1][-1], then p[0][-1] to p[2N-1][-1]
    for (int s = 0; s < count; s++) begin
      int x, y;
      if (s < 2 * n) begin
        x = px - 1;
        y = py + 2 * n - 1 - s;
      end else begin
        x = px - 1 + (s - 2 * n);
        y = py - 1;
      end
      avail[s] = nbr_avail(x, y) && !(s < n);
      value[s] = pix_at(ctu_x * 32 + x, ctu_y * 32 + y);
    end
    begin
      bit any;
      any = 0;
      for (int s = 0; s < count; s++) any |= avail[s];
      if (!any) begin
        for (int s = 0; s < count; s++) value[s] = 1 << (bit_depth - 1);
      end else begin
        if (!avail[0]) begin
          for (int s = 1; s < count; s++) begin
            if (avail[s]) begin
              value[0] = value[s];
              break;
            end
          end
        end
        for (int s = 1; s < count; s++) begin
          if (!avail[s]) value[s] = value[s-1];
        end
      end
    end
    for (int i = 0; i < 2 * n; i++) begin
      left_n[i] = value[2*n-1-i];
      top_n[i]  = value[2*n+1+i];
    end
    corner_n = value[2*n];
  endtask

  int angle_table[35] = '{
      0,
      0,
      32,
      26,
      21,
      17,
      13,
      9,
      5,
      2,
      0,
      -2,
      -5,
      -9,
      -13,
      -17,
      -21,
      -26,
      -32,
      -26,
      -21,
      -17,
      -13,
      -9,
      -5,
      -2,
      0,
      2,
      5,
      9,
      13,
      17,
      21,
      26,
      32
  };

  function automatic int inv_angle(int angle);
    case (angle)
      -2: return -4096;
      -5: return -1638;
      -9: return -910;
      -13: return -630;
      -17: return -482;
      -21: return -390;
      -26: return -315;
      default: return -256;
    endcase
  endfunction

  // Prediction of one mode into pred[y][x]
  int pred[32][32];

  task automatic predict(int mode, int n, int log2n);
    if (mode == 0) begin
      for (int y = 0; y < n; y++) begin
        for (int x = 0; x < n; x++) begin
          pred[y][x] = ((n - 1 - x) * left_n[y] + (x + 1) * top_n[n] + (n - 1 - y) * top_n[x] +
                        (y + 1) * left_n[n] + n) >> (log2n + 1);
        end
      end
    end else if (mode == 1) begin
      int sum;
      sum = n;
      for (int i = 0; i < n; i++) sum += top_n[i] + left_n[i];
      for (int y = 0; y < n; y++) for (int x = 0; x < n; x++) pred[y][x] = sum >> (log2n + 1);
    end else begin
      int ref_a[-32:64];
      int angle;
      bit vertical;
      angle = angle_table[mode];
      vertical = (mode >= 18);
      ref_a[0] = corner_n;
      for (int x = 1; x <= 2 * n; x++) ref_a[x] = vertical ? top_n[x-1] : left_n[x-1];
      if (angle < 0 && ((n * angle) >>> 5) < -1) begin
        for (int x = (n * angle) >>> 5; x <= -1; x++) begin
          int idx;
          idx = -1 + ((x * inv_angle(angle) + 128) >> 8);
          ref_a[x] = (idx < 0) ? corner_n : vertical ? left_n[idx] : top_n[idx];
        end
      end
      for (int y = 0; y < n; y++) begin
        for (int x = 0; x < n; x++) begin
          int line, pos, i_idx, fact, p;
          line = vertical ? y : x;
          p = vertical ? x : y;
          i_idx = ((line + 1) * angle) >>> 5;
          fact = ((line + 1) * angle) & 31;
          if (fact != 0) begin
            pos = ((32 - fact) * ref_a[p+i_idx+1] + fact * ref_a[p+i_idx+2] + 16) >> 5;
          end else begin
            pos = ref_a[p+i_idx+1];
          end
          pred[y][x] = pos;
        end
      end
    end
  endtask

  // Model: three candidates per PU in raster order, and the best SAD
  int cand_m[4][64][3];
  int cost_m[4][64][3];
  int sad_m[4][64];
  bit inside_m[4][64];

  task automatic model_search();
    int coarse[11] = '{0, 1, 2, 6, 10, 14, 18, 22, 26, 30, 34};
    for (int level = 0; level < 4; level++) begin
      int n, log2n, slots;
      log2n = 5 - level;
      n = 1 << log2n;
      slots = 32 / n;
      for (int p = 0; p < slots * slots; p++) begin
        int px, py, modes[15], costs[15], evaluated, best_ang, best_ang_cost;
        px = (p % slots) * n;
        py = (p / slots) * n;
        inside_m[level][p] = (ctu_x * 32 + px + n <= PicW) && (ctu_y * 32 + py + n <= PicH);
        if (!inside_m[level][p]) begin
          cand_m[level][p] = '{0, 1, 26};
          cost_m[level][p] = '{MaxCost, MaxCost, MaxCost};
          continue;
        end
        gather(px, py, n);
        evaluated = 0;
        best_ang = 0;
        best_ang_cost = 32'h7fffffff;
        for (int e = 0; e < 15; e++) begin
          int mode, sad;
          if (e < 11) begin
            mode = coarse[e];
          end else begin
            int offsets[4] = '{-2, -1, 1, 2};
            mode = best_ang + offsets[e-11];
            if (mode < 2 || mode > 34) continue;
          end
          predict(mode, n, log2n);
          sad = 0;
          for (int y = 0; y < n; y++) begin
            for (int x = 0; x < n; x++) begin
              int d;
              d = pix_at(ctu_x * 32 + px + x, ctu_y * 32 + py + y) - pred[y][x];
              sad += (d < 0) ? -d : d;
            end
          end
          if (e < 11 && mode >= 2 && sad < best_ang_cost) begin
            best_ang = mode;
            best_ang_cost = sad;
          end
          modes[evaluated] = mode;
          costs[evaluated] = sad;
          evaluated++;
        end
        // Three best, earlier evaluation first on a tie
        for (int r = 0; r < 3; r++) begin
          int pick;
          pick = -1;
          for (int e = 0; e < evaluated; e++) begin
            if (costs[e] >= 0 && (pick < 0 || costs[e] < costs[pick])) pick = e;
          end
          cand_m[level][p][r] = modes[pick];
          cost_m[level][p][r] = costs[pick];
          if (r == 0) sad_m[level][p] = costs[pick];
          costs[pick] = -1;
        end
      end
    end
  endtask

  // Model: corner PUs of a band-edge CTU, as the Rough intra search page lists them
  bit edge_next = 1'b0;
  int edge_hits = 0;

  function automatic bit excluded(int size, int mode);
    if (size == 32) return !(mode == 1 || mode == 10 || mode == 26);
    if (size == 16 && mode >= 19 && mode <= 24) return 1'b1;
    return mode == 0 || mode >= 27;
  endfunction

  task automatic restrict_pu(int level, int p);
    int size, kept[$], fills[3];
    bit first;
    size = 32 >> level;
    fills = '{1, 26, 10};
    first = 1'b1;
    for (int r = 0; r < 3; r++) begin
      if (!excluded(size, cand_m[level][p][r])) begin
        kept.push_back(cand_m[level][p][r]);
        if (first) sad_m[level][p] = cost_m[level][p][r];
        first = 1'b0;
      end else begin
        edge_hits++;
      end
    end
    if (first) sad_m[level][p] = cost_m[level][p][2];
    foreach (fills[f]) begin
      bit present;
      present = 1'b0;
      foreach (kept[k]) if (kept[k] == fills[f]) present = 1'b1;
      if (!present && kept.size() < 3) kept.push_back(fills[f]);
    end
    for (int r = 0; r < 3; r++) cand_m[level][p][r] = kept[r];
  endtask

  task automatic model_edge();
    restrict_pu(0, 0);
    restrict_pu(1, 1);
    restrict_pu(2, 3);
    restrict_pu(3, 6);
    restrict_pu(3, 7);
  endtask

  // Model: split and NxN
  int split32_m, split16_m[4], nxn_m[16];
  int lambda;

  function automatic int bitcost(int b);
    return (lambda * b) >> 4;
  endfunction

  task automatic model_decide();
    int cols8, rows8, cost8[16], cost16[4];
    cols8 = clampi((PicW - 32 * ctu_x) / 8, 0, 4);
    rows8 = clampi((PicH - 32 * ctu_y) / 8, 0, 4);
    for (int p = 0; p < 16; p++) begin
      int x8, y8, whole, quarter;
      x8 = p % 4;
      y8 = p / 4;
      nxn_m[p] = 0;
      cost8[p] = 0;
      if (x8 < cols8 && y8 < rows8) begin
        whole   = sad_m[2][p] + bitcost(4);
        quarter = bitcost(13);
        for (int s = 0; s < 4; s++) quarter += sad_m[3][(2*y8+s/2)*8+2*x8+s%2];
        nxn_m[p] = (quarter < whole);
        cost8[p] = (quarter < whole) ? quarter : whole;
      end
    end
    for (int q = 0; q < 4; q++) begin
      int x8, y8, split, whole;
      bit outside, crossing;
      x8 = 2 * (q % 2);
      y8 = 2 * (q / 2);
      outside = (x8 >= cols8) || (y8 >= rows8);
      crossing = !outside && (x8 + 2 > cols8 || y8 + 2 > rows8);
      split = bitcost(crossing ? 0 : 1) + cost8[y8*4+x8] + cost8[y8*4+x8+1] + cost8[y8*4+x8+4] +
          cost8[y8*4+x8+5];
      whole = sad_m[1][q] + bitcost(4);
      if (outside) begin
        split16_m[q] = 0;
        cost16[q] = 0;
      end else if (crossing || split < whole) begin
        split16_m[q] = 1;
        cost16[q] = split;
      end else begin
        split16_m[q] = 0;
        cost16[q] = whole;
      end
    end
    begin
      bit crossing;
      int split;
      crossing = (cols8 < 4) || (rows8 < 4);
      split = bitcost(crossing ? 0 : 1) + cost16[0] + cost16[1] + cost16[2] + cost16[3];
      split32_m = (crossing || split < sad_m[0][0] + bitcost(4)) ? 1 : 0;
    end
  endtask

  // Checks, PUs of the record in z-order
  task automatic check(string name);
    for (int c = 0; c < 3; c++) begin
      if (int'(res.cand32[c]) != cand_m[0][0][c]) begin
        $display("%s: cand32[%0d] got %0d expected %0d", name, c, res.cand32[c], cand_m[0][0][c]);
        errors++;
      end
      for (int z = 0; z < 4; z++) begin
        if (int'(res.cand16[z][c]) != cand_m[1][z][c]) begin
          $display("%s: cand16[%0d][%0d] got %0d expected %0d", name, z, c, res.cand16[z][c],
                   cand_m[1][z][c]);
          errors++;
        end
      end
      for (int z = 0; z < 16; z++) begin
        int p;
        p = ((z >> 3) & 1) * 8 + ((z >> 1) & 1) * 4 + ((z >> 2) & 1) * 2 + (z & 1);
        if (int'(res.cand8[z][c]) != cand_m[2][p][c]) begin
          $display("%s: cand8[%0d][%0d] got %0d expected %0d", name, z, c, res.cand8[z][c],
                   cand_m[2][p][c]);
          errors++;
        end
      end
      for (int z = 0; z < 64; z++) begin
        int x4, y4, p;
        x4 = ((z >> 4) & 1) * 4 + ((z >> 2) & 1) * 2 + (z & 1);
        y4 = ((z >> 5) & 1) * 4 + ((z >> 3) & 1) * 2 + ((z >> 1) & 1);
        p  = y4 * 8 + x4;
        if (int'(res.cand4[z][c]) != cand_m[3][p][c]) begin
          if (errors < 40) begin
            $display("%s: cand4[%0d][%0d] got %0d expected %0d", name, z, c, res.cand4[z][c],
                     cand_m[3][p][c]);
          end
          errors++;
        end
      end
    end
    if (res.split32 !== 1'(split32_m)) begin
      $display("%s: split32 got %0d expected %0d", name, res.split32, split32_m);
      errors++;
    end
    for (int q = 0; q < 4; q++) begin
      if (res.split16[q] !== 1'(split16_m[q])) begin
        $display("%s: split16[%0d] got %0d expected %0d", name, q, res.split16[q], split16_m[q]);
        errors++;
      end
    end
    for (int z = 0; z < 16; z++) begin
      int p;
      p = ((z >> 3) & 1) * 8 + ((z >> 1) & 1) * 4 + ((z >> 2) & 1) * 2 + (z & 1);
      if (res.nxn[z] !== 1'(nxn_m[p])) begin
        $display("%s: nxn[%0d] got %0d expected %0d", name, z, res.nxn[z], nxn_m[p]);
        errors++;
      end
    end
  endtask

  // One S1 slot
  int unsigned max_cycles = 0;
  int unsigned results;

  always @(posedge clk) begin
    if (res_valid) results++;
    if (res_valid !== done) begin
      $error("res_valid and done differ");
      errors++;
    end
  end

  task automatic run_slot(int x, int y, int ime_lambda);
    int unsigned cycles;
    string name;
    name  = $sformatf("ctu(%0d,%0d)", x, y);
    ctu_x = x;
    ctu_y = y;
    cfg <= '0;
    cfg.width <= PicDimW'(PicW);
    cfg.height <= PicDimW'(PicH);
    cfg.bit_depth <= 4'(bit_depth);
    cfg.slice_type <= SliceI;
    info <= '0;
    info.refresh_edge <= edge_next;
    tokens <= '0;
    tokens[1].valid <= 1'b1;
    tokens[1].ctu_x <= CtuColW'(x);
    tokens[1].ctu_y <= CtuRowW'(y);
    results = 0;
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
    repeat (2) @(posedge clk);
    if (results != 1) begin
      $display("%s: %0d results", name, results);
      errors++;
    end
    if (cycles > max_cycles) max_cycles = cycles;
    lambda = ime_lambda;
    model_search();
    if (edge_next) model_edge();
    model_decide();
    check(name);
    $display("%s: %0d cycles, split32 %0d split16 %b nxn %h best32 %0d", name, cycles, res.split32,
             res.split16, res.nxn, res.cand32[0]);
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
      if (done) begin
        $display("bubble slot: the unit answered");
        errors++;
      end
    end
  endtask

  // Soft reset part way through a slot: nothing may come out of it afterwards
  task automatic run_cleared(int x, int y, int unsigned clear_at);
    ctu_x = x;
    ctu_y = y;
    tokens <= '0;
    tokens[1].valid <= 1'b1;
    tokens[1].ctu_x <= CtuColW'(x);
    tokens[1].ctu_y <= CtuRowW'(y);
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
    results = 0;
    repeat (1000) @(posedge clk);
    if (results != 0) begin
      $display("clear at %0d: a result came after the soft reset", clear_at);
      errors++;
    end
  endtask

  // Stripes along the up-right diagonal, best predicted from above-right
  task automatic fill_diagonal(int max_value);
    for (int y = 0; y < PicH; y++) begin
      for (int x = 0; x < PicW; x++) begin
        pic[y][x] = ((x + y) / 3 % 3) * max_value / 2;
      end
    end
  endtask

  // Pictures: directional stripes, gradients and noise in patches
  task automatic fill_picture(int max_value);
    for (int y = 0; y < PicH; y++) begin
      for (int x = 0; x < PicW; x++) begin
        int v;
        case (((x / 16) + (y / 16) * 3) % 5)
          0: v = ((x * 5 + y * 2) % 40) * max_value / 40;
          1: v = ((x + 3 * y) / 4 % 2) ? max_value * 3 / 4 : max_value / 4;
          2: v = (x * max_value) / PicW;
          3: v = $urandom_range(max_value, 0);
          default: v = ((y * 7) % 32) * max_value / 32;
        endcase
        pic[y][x] = clampi(v + $urandom_range(2, 0), 0, max_value);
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
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Row 0 across to the right edge of a 200-wide picture, 8-bit
    bit_depth = 8;
    fill_picture(255);
    for (int x = 0; x < 7; x++) run_slot(x, 0, 64 + 16 * x);

    run_bubble();

    // Row 1 from column 0, 10-bit
    bit_depth = 10;
    fill_picture(1023);
    for (int x = 0; x < 3; x++) run_slot(x, 1, 128);

    // Soft reset in the source load, the search and the decision
    run_cleared(3, 1, 10);
    run_slot(4, 1, 128);
    run_cleared(5, 1, 300);
    run_slot(6, 1, 128);
    run_cleared(0, 2, 560);
    run_slot(1, 2, 128);

    // Last column of a refresh band, on diagonal stripes that favour the modes
    // reading above-right samples, and on the usual picture
    fill_diagonal(255);
    bit_depth = 8;
    for (int x = 0; x < 7; x++) begin
      edge_next = (x == 2 || x == 5);
      run_slot(x, 3, 64);
    end
    fill_picture(255);
    for (int x = 0; x < 7; x++) begin
      edge_next = (x == 1 || x == 4);
      run_slot(x, 4, 96);
    end
    edge_next = 1'b0;
    $display("%0d candidates removed in band-edge CTUs", edge_hits);
    if (edge_hits == 0) begin
      $display("no band-edge candidate was removed");
      errors++;
    end
    bit_depth = 10;
    fill_picture(1023);

    // Last row of a 1080-line picture, and the corner
    run_slot(0, 33, 96);
    run_slot(1, 33, 4);
    for (int x = 2; x < 7; x++) run_slot(x, 33, 1088);

    $display("Rough intra worst case %0d cycles per CTU (budget %0d)", max_cycles, Budget);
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
