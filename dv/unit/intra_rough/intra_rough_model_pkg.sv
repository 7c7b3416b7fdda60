// Model of the rough intra search, written from the Rough intra search page
package intra_rough_model_pkg;

  localparam int unsigned PicW = 200;
  localparam int unsigned PicH = 1080;
  localparam int MaxCost = (1 << 20) - 1;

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
    /* verilator unroll_disable */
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
        /* verilator unroll_disable */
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
  int edge_hits = 0;

  function automatic bit excluded(int size, int mode);
    if (size == 32) return !(mode == 1 || mode == 10 || mode == 26);
    if (size == 16 && mode >= 19 && mode <= 24) return 1'b1;
    return mode == 0 || mode >= 27;
  endfunction

  task automatic restrict_pu(int level, int p);
    int size, kept[$], fills[3];
    bit first;
    size  = 32 >> level;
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

endpackage
