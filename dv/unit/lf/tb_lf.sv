// Unit testbench of alr_lf against a picture-level deblocking and SAO model
`timescale 1ns / 1ps
`include "alr_assert.svh"

module tb_lf;
  import alr_pkg::*;
  import alr_rc_tables_pkg::MdLambdaTable;

  localparam int unsigned BudgetCycles = 2000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1.25 clk_i = ~clk_i;

  int unsigned cyc = 0;
  always @(posedge clk_i) cyc <= cyc + 1;

  // DUT ports
  logic                        clear = 1'b0;
  frame_cfg_t                  cfg = '0;
  logic                        slot_start = 1'b0;
  token_vec_t                  tokens = '0;
  logic                        done;
  logic                        rec_rd_valid;
  rec_rd_t                     rec_rd;
  pix_row_t                    rec_rd_data;
  dbk_edge_t    [RecBanks-1:0] dbk_edge = '0;
  logic                        src_rd_valid;
  src_rd_t                     src_rd;
  logic                        src_data_valid;
  pix_row_t                    src_data;
  sao_param_t   [SaoBanks-1:0] sao_param;
  logic                        req_valid;
  logic                        req_ready = 1'b0;
  mem_wr_req_t                 req;
  logic                        beat_valid;
  logic                        beat_ready = 1'b0;
  mem_wr_beat_t                beat;
  logic                        resp_valid = 1'b0;

  alr_lf u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear),
      .cfg_i              (cfg),
      .slot_start_i       (slot_start),
      .tokens_i           (tokens),
      .done_o             (done),
      .rec_rd_valid_o     (rec_rd_valid),
      .rec_rd_o           (rec_rd),
      .rec_rd_data_i      (rec_rd_data),
      .dbk_edge_i         (dbk_edge),
      .src_rd_valid_o     (src_rd_valid),
      .src_rd_o           (src_rd),
      .src_data_valid_i   (src_data_valid),
      .src_data_i         (src_data),
      .sao_param_o        (sao_param),
      .rec_wr_req_valid_o (req_valid),
      .rec_wr_req_ready_i (req_ready),
      .rec_wr_req_o       (req),
      .rec_wr_beat_valid_o(beat_valid),
      .rec_wr_beat_ready_i(beat_ready),
      .rec_wr_beat_o      (beat),
      .rec_wr_resp_valid_i(resp_valid),
      .rec_wr_resp_err_i  (1'b0)
  );

  int errors = 0;
  int unsigned checks = 0;

  function automatic void fail(input string msg);
    errors++;
    if (errors < 40) $display("ERROR [%0d] %s", cyc, msg);
  endfunction

  // Picture under test
  int width;
  int height;
  int bit_depth;
  bit p010;
  bit dbk_on;
  bit sao_on;
  int ctu_cols;
  int ctu_rows;
  longint y_base;
  longint c_base;
  int stride;

  int rec_y[][];
  int rec_cb[][];
  int rec_cr[][];
  int ref_y[][];
  int ref_cb[][];
  int ref_cr[][];
  int src_y[][];
  int src_cb[][];
  int src_cr[][];
  int out_y[][];
  int out_cb[][];
  int out_cr[][];
  int bs_ver[][];
  int bs_hor[][];
  int qp_map[][];

  // Content: flat or textured 8x8 blocks with steps between them, so that
  // strong, weak and unfiltered edges all occur
  task automatic make_picture(input int qp_lo, input int qp_hi);
    int max_value;
    int blocks_x;
    int blocks_y;
    int base_y[][];
    int base_c[][];
    max_value = (1 << bit_depth) - 1;
    blocks_x = ctu_cols * 4;
    blocks_y = ctu_rows * 4;
    rec_y = new[ctu_rows * 32];
    foreach (rec_y[y]) rec_y[y] = new[ctu_cols * 32];
    rec_cb = new[ctu_rows * 16];
    rec_cr = new[ctu_rows * 16];
    foreach (rec_cb[y]) begin
      rec_cb[y] = new[ctu_cols * 16];
      rec_cr[y] = new[ctu_cols * 16];
    end
    base_y = new[blocks_y];
    base_c = new[blocks_y];
    foreach (base_y[i]) begin
      base_y[i] = new[blocks_x];
      base_c[i] = new[blocks_x];
      foreach (base_y[i][j]) begin
        base_y[i][j] = $urandom_range(max_value / 8, max_value - max_value / 8);
        base_c[i][j] = $urandom_range(max_value / 4, max_value - max_value / 4);
      end
    end
    foreach (rec_y[y, x]) begin
      int by;
      int bx;
      int noise;
      by = y / 8;
      bx = x / 8;
      noise = ((bx + by) % 3 == 0) ? $urandom_range(0, 2) : ((bx + by) % 3 == 1) ?
          $urandom_range(0, max_value / 40) : $urandom_range(0, 1);
      rec_y[y][x] = base_y[by][bx] + noise + ((x % 8) * ((by % 2) ? 1 : 0));
      if (rec_y[y][x] > max_value) rec_y[y][x] = max_value;
      if (y >= height || x >= width) rec_y[y][x] = $urandom_range(0, max_value);
    end
    foreach (rec_cb[y, x]) begin
      rec_cb[y][x] = base_c[y/4][x/4] + $urandom_range(0, 3);
      rec_cr[y][x] = max_value - base_c[y/4][x/4] - $urandom_range(0, 3);
      if (rec_cb[y][x] > max_value) rec_cb[y][x] = max_value;
      if (rec_cr[y][x] < 0) rec_cr[y][x] = 0;
      if (2 * y >= height || 2 * x >= width) begin
        rec_cb[y][x] = $urandom_range(0, max_value);
        rec_cr[y][x] = $urandom_range(0, max_value);
      end
    end

    // bS per 4-sample segment of each 8x8 grid edge, zero on the picture edge
    bs_ver = new[blocks_x];
    bs_hor = new[blocks_y];
    foreach (bs_ver[i]) begin
      bs_ver[i] = new[blocks_y * 2];
      foreach (bs_ver[i][j]) bs_ver[i][j] = (i == 0) ? 0 : $urandom_range(0, 2);
    end
    foreach (bs_hor[i]) begin
      bs_hor[i] = new[blocks_x * 2];
      foreach (bs_hor[i][j]) bs_hor[i][j] = (i == 0) ? 0 : $urandom_range(0, 2);
    end
    qp_map = new[blocks_y];
    foreach (qp_map[i]) begin
      qp_map[i] = new[blocks_x];
      foreach (qp_map[i][j]) qp_map[i][j] = $urandom_range(0, qp_hi - qp_lo) + qp_lo;
    end

    // Source: the reconstruction with a bias per 16x16 area, a bias on local
    // extremes and noise, so that band and edge offsets both pay off
    src_y = new[ctu_rows * 32];
    foreach (src_y[y]) src_y[y] = new[ctu_cols * 32];
    src_cb = new[ctu_rows * 16];
    src_cr = new[ctu_rows * 16];
    foreach (src_cb[y]) begin
      src_cb[y] = new[ctu_cols * 16];
      src_cr[y] = new[ctu_cols * 16];
    end
    begin
      int bias[][];
      int edge_bias[][];
      int scale;
      scale = 1 << (bit_depth - 8);
      bias  = new[ctu_rows * 2];
      foreach (bias[i]) begin
        bias[i] = new[ctu_cols * 2];
        foreach (bias[i][j]) bias[i][j] = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, 16) - 8;
      end
      edge_bias = new[ctu_rows];
      foreach (edge_bias[i]) begin
        edge_bias[i] = new[ctu_cols];
        foreach (edge_bias[i][j]) edge_bias[i][j] = $urandom_range(0, 1) ? 8 : 2;
      end
      foreach (src_y[y, x]) begin
        int v;
        v = rec_y[y][x] + scale * (bias[y/16][x/16] + $urandom_range(0, 4) - 2);
        if (x > 0 && x + 1 < ctu_cols * 32 && rec_y[y][x] < rec_y[y][x-1] &&
            rec_y[y][x] < rec_y[y][x+1]) begin
          v += scale * edge_bias[y/32][x/32];
        end
        if (y > 0 && y + 1 < ctu_rows * 32 && rec_y[y][x] > rec_y[y-1][x] &&
            rec_y[y][x] > rec_y[y+1][x]) begin
          v -= scale * edge_bias[y/32][x/32];
        end
        src_y[y][x] = clip3(0, (1 << bit_depth) - 1, v);
      end
      foreach (src_cb[y, x]) begin
        src_cb[y][x] = clip3(
            0,
            (1 << bit_depth) - 1,
            rec_cb[y][x] + scale * (bias[y/8][x/8] + $urandom_range(
                0, 2) - 1)
        );
        src_cr[y][x] = clip3(
            0,
            (1 << bit_depth) - 1,
            rec_cr[y][x] - scale * (bias[y/8][x/8] + $urandom_range(
                0, 2) - 1)
        );
      end
    end
  endtask

  // SAO model, written from the SAO rules of the Loop filter page
  sao_param_t model_sao[];
  int sao_type_stat[3];
  int sao_merge_stat[3];

  // Offset of the record as a signed value, taken apart by hand because a cast
  // of a signed element select was seen to zero-extend in one simulator
  function automatic int offset_value(input logic [5:0] raw);
    return raw[5] ? int'(raw) - 64 : int'(raw);
  endfunction

  function automatic int plane_value(input int comp, input bit source, input int x, input int y);
    if (comp == 0) return source ? src_y[y][x] : ref_y[y][x];
    if (comp == 1) return source ? src_cb[y][x] : ref_cb[y][x];
    return source ? src_cr[y][x] : ref_cr[y][x];
  endfunction

  function automatic int edge_cat(input int v, input int a, input int b);
    int s;
    s = ((v > a) ? 1 : (v < a) ? -1 : 0) + ((v > b) ? 1 : (v < b) ? -1 : 0);
    case (s)
      -2: return 1;
      -1: return 2;
      1: return 3;
      2: return 4;
      default: return 0;
    endcase
  endfunction

  int eo_dx[4][2] = '{'{-1, 1}, '{0, 0}, '{-1, 1}, '{1, -1}};
  int eo_dy[4][2] = '{'{0, 0}, '{-1, 1}, '{-1, 1}, '{-1, 1}};

  // Category of sample (x, y) in class e, 0 where a neighbour is outside
  function automatic int sample_cat(input int comp, input int e, input int x, input int y,
                                    input int w, input int h);
    int ax, ay, bx, by;
    ax = x + eo_dx[e][0];
    ay = y + eo_dy[e][0];
    bx = x + eo_dx[e][1];
    by = y + eo_dy[e][1];
    if (ax < 0 || ay < 0 || bx < 0 || by < 0 || ax >= w || bx >= w || ay >= h || by >= h) return 0;
    return edge_cat(
        plane_value(comp, 0, x, y), plane_value(comp, 0, ax, ay), plane_value(comp, 0, bx, by)
    );
  endfunction

  // Magnitude search of one category: kind 0 band, 1 positive edge, 2 negative edge
  function automatic void category_offset(input longint n, input longint s, input int kind,
                                          input longint lam, input int om, output longint cost,
                                          output int offset);
    longint t;
    int best_m;
    t = (kind == 0) ? ((s < 0) ? -s : s) : (kind == 1) ? ((s > 0) ? s : 0) : ((s < 0) ? -s : 0);
    best_m = 0;
    cost = 0;
    for (int m = 0; m <= om; m++) begin
      longint c;
      c = 64 * (n * m * m - 2 * m * t) + lam * ((m < om) ? m + 1 : om) +
          ((kind == 0 && m > 0) ? lam : 0);
      if (m == 0 || c < cost) begin
        cost   = c;
        best_m = m;
      end
    end
    offset = (kind == 2 || (kind == 0 && s < 0)) ? -best_m : best_m;
  endfunction

  function automatic longint merge_dist(input sao_param_t p, input longint n[3][48],
                                        input longint s[3][48]);
    longint d;
    d = 0;
    for (int c = 0; c < 3; c++) begin
      if (p.comp[c].type_idx == SaoOff) continue;
      for (int i = 0; i < 4; i++) begin
        int k;
        longint o;
        o = longint'(offset_value(p.comp[c].offset[i]));
        k = (p.comp[c].type_idx == SaoBand) ? (int'(p.comp[c].band_pos) + i) % 32 :
            32 + 4 * int'(p.comp[c].eo_class) + i;
        d += n[c][k] * o * o - 2 * o * s[c][k];
      end
    end
    return d;
  endfunction

  task automatic sao_model();
    int om;
    model_sao = new[ctu_cols * ctu_rows];
    om = (1 << (bit_depth - 5)) - 1;
    for (int cy = 0; cy < ctu_rows; cy++) begin
      for (int cx = 0; cx < ctu_cols; cx++) begin
        longint n[3][48];
        longint s[3][48];
        longint cat_cost[3][48];
        int cat_off[3][48];
        longint band_cost[3];
        int band_pos[3];
        longint eo_cost[3][4];
        longint lam;
        longint jt[2][6];
        int best_t[2];
        longint new_cost;
        sao_param_t p;
        sao_param_t chosen;
        int q;
        bit left_ok;
        bit up_ok;
        q = qp_map[4*cy][4*cx] + ((bit_depth == 10) ? 12 : 0);
        lam = longint'(MdLambdaTable[q]);
        left_ok = (cx > 0);
        up_ok = (cy > 0);
        for (int c = 0; c < 3; c++) begin
          int size, w, h, xl, yl;
          size = (c == 0) ? 32 : 16;
          w = (c == 0) ? width : width / 2;
          h = (c == 0) ? height : height / 2;
          xl = (cx == ctu_cols - 1) ? size - 1 : size - 6 + ((c == 0) ? 0 : 2);
          yl = (cy == ctu_rows - 1) ? size - 1 : size - 6 + ((c == 0) ? 0 : 2);
          for (int k = 0; k < 48; k++) begin
            n[c][k] = 0;
            s[c][k] = 0;
          end
          for (int y = 0; y <= yl; y++) begin
            for (int x = 0; x <= xl; x++) begin
              int px, py, v, d;
              px = cx * size + x;
              py = cy * size + y;
              if (px >= w || py >= h) continue;
              v = plane_value(c, 0, px, py);
              d = plane_value(c, 1, px, py) - v;
              n[c][v>>(bit_depth-5)]++;
              s[c][v>>(bit_depth-5)] += d;
              for (int e = 0; e < 4; e++) begin
                int cat;
                cat = sample_cat(c, e, px, py, w, h);
                if (cat != 0) begin
                  n[c][32+4*e+cat-1]++;
                  s[c][32+4*e+cat-1] += d;
                end
              end
            end
          end
          for (int k = 0; k < 48; k++) begin
            int kind;
            kind = (k < 32) ? 0 : (((k - 32) % 4) < 2) ? 1 : 2;
            category_offset(n[c][k], s[c][k], kind, lam, om, cat_cost[c][k], cat_off[c][k]);
          end
          band_pos[c]  = 0;
          band_cost[c] = 0;
          for (int pos = 0; pos < 32; pos++) begin
            longint w4;
            w4 = 0;
            for (int i = 0; i < 4; i++) w4 += cat_cost[c][(pos+i)%32];
            if (pos == 0 || w4 < band_cost[c]) begin
              band_cost[c] = w4;
              band_pos[c]  = pos;
            end
          end
          band_cost[c] += 5 * lam;
          for (int e = 0; e < 4; e++) begin
            eo_cost[c][e] = 0;
            for (int k = 0; k < 4; k++) eo_cost[c][e] += cat_cost[c][32+4*e+k];
          end
        end

        // Types: luma, then chroma with Cb and Cr together
        for (int g = 0; g < 2; g++) begin
          for (int t = 0; t < 6; t++) begin
            longint type_bins;
            type_bins = (t == 0) ? 1 : (t == 1) ? 2 : 4;
            jt[g][t]  = type_bins * lam;
            for (int c = (g == 0) ? 0 : 1; c <= ((g == 0) ? 0 : 2); c++) begin
              if (t == 1) jt[g][t] += band_cost[c];
              if (t >= 2) jt[g][t] += eo_cost[c][t-2];
            end
          end
          best_t[g] = 0;
          for (int t = 1; t < 6; t++) if (jt[g][t] < jt[g][best_t[g]]) best_t[g] = t;
        end
        new_cost = jt[0][best_t[0]] + jt[1][best_t[1]] + (left_ok ? lam : 0) + (up_ok ? lam : 0);
        p = '0;
        for (int c = 0; c < 3; c++) begin
          int t;
          t = best_t[(c==0)?0 : 1];
          if (t == 1) begin
            p.comp[c].type_idx = SaoBand;
            p.comp[c].band_pos = 5'(band_pos[c]);
            for (int i = 0; i < 4; i++) p.comp[c].offset[i] = 6'(cat_off[c][(band_pos[c]+i)%32]);
          end else if (t >= 2) begin
            p.comp[c].type_idx = SaoEdge;
            p.comp[c].eo_class = 2'(t - 2);
            for (int i = 0; i < 4; i++) p.comp[c].offset[i] = 6'(cat_off[c][32+4*(t-2)+i]);
          end
        end
        chosen = p;
        sao_merge_stat[0]++;
        if (left_ok) begin
          longint jl;
          jl = 64 * merge_dist(model_sao[cy*ctu_cols+cx-1], n, s) + lam;
          if (jl < new_cost) begin
            new_cost = jl;
            chosen = model_sao[cy*ctu_cols+cx-1];
            chosen.merge_left = 1'b1;
            chosen.merge_up = 1'b0;
          end
        end
        if (up_ok) begin
          longint ju;
          ju = 64 * merge_dist(model_sao[(cy-1)*ctu_cols+cx], n, s) + lam * (left_ok ? 2 : 1);
          if (ju < new_cost) begin
            chosen = model_sao[(cy-1)*ctu_cols+cx];
            chosen.merge_left = 1'b0;
            chosen.merge_up = 1'b1;
          end
        end
        if (!sao_on) chosen = '0;
        if (chosen.merge_left) sao_merge_stat[1]++;
        if (chosen.merge_up) sao_merge_stat[2]++;
        for (int c = 0; c < 3; c++) sao_type_stat[int'(chosen.comp[c].type_idx)]++;
        model_sao[cy*ctu_cols+cx] = chosen;
      end
    end

    // Application on the whole picture
    out_y  = new[height];
    out_cb = new[height / 2];
    out_cr = new[height / 2];
    foreach (out_y[y]) out_y[y] = new[width];
    foreach (out_cb[y]) begin
      out_cb[y] = new[width / 2];
      out_cr[y] = new[width / 2];
    end
    for (int c = 0; c < 3; c++) begin
      int size, w, h;
      size = (c == 0) ? 32 : 16;
      w = (c == 0) ? width : width / 2;
      h = (c == 0) ? height : height / 2;
      for (int y = 0; y < h; y++) begin
        for (int x = 0; x < w; x++) begin
          sao_comp_t p;
          int v, o;
          p = model_sao[(y/size)*ctu_cols+x/size].comp[c];
          v = plane_value(c, 0, x, y);
          o = 0;
          if (p.type_idx == SaoBand) begin
            int slot;
            slot = ((v >> (bit_depth - 5)) - int'(p.band_pos) + 32) % 32;
            if (slot < 4) o = offset_value(p.offset[slot]);
          end else if (p.type_idx == SaoEdge) begin
            int cat;
            cat = sample_cat(c, int'(p.eo_class), x, y, w, h);
            if (cat != 0) o = offset_value(p.offset[cat-1]);
          end
          v = clip3(0, (1 << bit_depth) - 1, v + o);
          if (c == 0) out_y[y][x] = v;
          else if (c == 1) out_cb[y][x] = v;
          else out_cr[y][x] = v;
        end
      end
    end
  endtask

  // Deblocking model, written from the HEVC deblocking process: every
  // vertical edge of the picture, then every horizontal edge
  int strong_or_weak_stat[3];
  int chroma_filtered;

  function automatic int iabs(input int v);
    return (v < 0) ? -v : v;
  endfunction

  function automatic int clip3(input int lo, input int hi, input int v);
    return (v < lo) ? lo : (v > hi) ? hi : v;
  endfunction

  function automatic int beta_table(input int q);
    int t[52] = '{
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        6,
        7,
        8,
        9,
        10,
        11,
        12,
        13,
        14,
        15,
        16,
        17,
        18,
        20,
        22,
        24,
        26,
        28,
        30,
        32,
        34,
        36,
        38,
        40,
        42,
        44,
        46,
        48,
        50,
        52,
        54,
        56,
        58,
        60,
        62,
        64
    };
    return t[q];
  endfunction

  function automatic int tc_table(input int q);
    int t[54] = '{
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        1,
        1,
        1,
        1,
        1,
        1,
        1,
        1,
        1,
        2,
        2,
        2,
        2,
        3,
        3,
        3,
        3,
        4,
        4,
        4,
        5,
        5,
        6,
        6,
        7,
        8,
        9,
        10,
        11,
        13,
        14,
        16,
        18,
        20,
        22,
        24
    };
    return t[q];
  endfunction

  function automatic int qpc_table(input int qpi);
    int t[14] = '{29, 30, 31, 32, 33, 33, 34, 34, 35, 35, 36, 36, 37, 37};
    if (qpi < 30) return qpi;
    if (qpi > 43) return qpi - 6;
    return t[qpi-30];
  endfunction

  function automatic int floor_shift(input int v, input int n);
    return v >>> n;
  endfunction

  // One luma edge segment; s[line][i] with i = 0..7 for p3..q3
  function automatic void luma_segment(ref int s[4][8], input int bs, input int qp_p,
                                       input int qp_q);
    int qpl;
    int beta;
    int tc;
    int dp0, dp3, dq0, dq3, dpq0, dpq3, dp, dq, d;
    int de;
    bit dep;
    bit deq;
    int max_value;
    max_value = (1 << bit_depth) - 1;
    qpl = floor_shift(qp_q + qp_p + 1, 1);
    beta = beta_table(clip3(0, 51, qpl)) * (1 << (bit_depth - 8));
    tc = tc_table(clip3(0, 53, qpl + 2 * (bs - 1))) * (1 << (bit_depth - 8));
    dp0 = iabs(s[0][1] - 2 * s[0][2] + s[0][3]);
    dp3 = iabs(s[3][1] - 2 * s[3][2] + s[3][3]);
    dq0 = iabs(s[0][6] - 2 * s[0][5] + s[0][4]);
    dq3 = iabs(s[3][6] - 2 * s[3][5] + s[3][4]);
    dpq0 = dp0 + dq0;
    dpq3 = dp3 + dq3;
    dp = dp0 + dp3;
    dq = dq0 + dq3;
    d = dpq0 + dpq3;
    if (d >= beta) return;
    de = 1;
    if (strong_line(s[0], 2 * dpq0, beta, tc) && strong_line(s[3], 2 * dpq3, beta, tc)) de = 2;
    dep = dp < ((beta + (beta >> 1)) >> 3);
    deq = dq < ((beta + (beta >> 1)) >> 3);
    strong_or_weak_stat[de]++;
    for (int k = 0; k < 4; k++) begin
      int p3, p2, p1, p0, q0, q1, q2, q3;
      p3 = s[k][0];
      p2 = s[k][1];
      p1 = s[k][2];
      p0 = s[k][3];
      q0 = s[k][4];
      q1 = s[k][5];
      q2 = s[k][6];
      q3 = s[k][7];
      if (de == 2) begin
        s[k][3] = clip3(p0 - 2 * tc, p0 + 2 * tc, (p2 + 2 * p1 + 2 * p0 + 2 * q0 + q1 + 4) >> 3);
        s[k][2] = clip3(p1 - 2 * tc, p1 + 2 * tc, (p2 + p1 + p0 + q0 + 2) >> 2);
        s[k][1] = clip3(p2 - 2 * tc, p2 + 2 * tc, (2 * p3 + 3 * p2 + p1 + p0 + q0 + 4) >> 3);
        s[k][4] = clip3(q0 - 2 * tc, q0 + 2 * tc, (p1 + 2 * p0 + 2 * q0 + 2 * q1 + q2 + 4) >> 3);
        s[k][5] = clip3(q1 - 2 * tc, q1 + 2 * tc, (p0 + q0 + q1 + q2 + 2) >> 2);
        s[k][6] = clip3(q2 - 2 * tc, q2 + 2 * tc, (p0 + q0 + q1 + 3 * q2 + 2 * q3 + 4) >> 3);
      end else begin
        int delta;
        delta = floor_shift(9 * (q0 - p0) - 3 * (q1 - p1) + 8, 4);
        if (iabs(delta) < tc * 10) begin
          delta   = clip3(-tc, tc, delta);
          s[k][3] = clip3(0, max_value, p0 + delta);
          s[k][4] = clip3(0, max_value, q0 - delta);
          if (dep) begin
            int delta_p;
            delta_p = clip3(-(tc >> 1), tc >> 1, floor_shift(((p2 + p0 + 1) >> 1) - p1 + delta, 1));
            s[k][2] = clip3(0, max_value, p1 + delta_p);
          end
          if (deq) begin
            int delta_q;
            delta_q = clip3(-(tc >> 1), tc >> 1, floor_shift(((q2 + q0 + 1) >> 1) - q1 - delta, 1));
            s[k][5] = clip3(0, max_value, q1 + delta_q);
          end
        end
      end
    end
  endfunction

  function automatic bit strong_line(input int l[8], input int dpq, input int beta, input int tc);
    return (dpq < (beta >> 2)) && (iabs(l[0] - l[3]) + iabs(l[4] - l[7]) < (beta >> 3)) &&
        (iabs(l[3] - l[4]) < ((5 * tc + 1) >> 1));
  endfunction

  function automatic void chroma_line(input int p1, input int p0, input int q0, input int q1,
                                      input int qp_p, input int qp_q, output int new_p0,
                                      output int new_q0);
    int tc;
    int delta;
    int max_value;
    max_value = (1 << bit_depth) - 1;
    tc = tc_table(clip3(0, 53, qpc_table(floor_shift(qp_q + qp_p + 1, 1)) + 2)) *
        (1 << (bit_depth - 8));
    delta = clip3(-tc, tc, floor_shift(((q0 - p0) << 2) + p1 - q1 + 4, 3));
    new_p0 = clip3(0, max_value, p0 + delta);
    new_q0 = clip3(0, max_value, q0 - delta);
  endfunction

  task automatic deblock_model();
    int s[4][8];
    ref_y = new[height];
    foreach (ref_y[y]) begin
      ref_y[y] = new[width];
      foreach (ref_y[y][x]) ref_y[y][x] = rec_y[y][x];
    end
    ref_cb = new[height / 2];
    ref_cr = new[height / 2];
    foreach (ref_cb[y]) begin
      ref_cb[y] = new[width / 2];
      ref_cr[y] = new[width / 2];
      foreach (ref_cb[y][x]) begin
        ref_cb[y][x] = rec_cb[y][x];
        ref_cr[y][x] = rec_cr[y][x];
      end
    end
    if (!dbk_on) return;

    // Luma vertical edges
    for (int x = 8; x < width; x += 8) begin
      for (int y = 0; y < height; y += 4) begin
        int bs;
        bs = bs_ver[x/8][y/4];
        if (bs == 0) continue;
        for (int k = 0; k < 4; k++) for (int i = 0; i < 8; i++) s[k][i] = ref_y[y+k][x-4+i];
        luma_segment(s, bs, qp_map[y/8][(x-1)/8], qp_map[y/8][x/8]);
        for (int k = 0; k < 4; k++) for (int i = 0; i < 8; i++) ref_y[y+k][x-4+i] = s[k][i];
      end
    end
    // Chroma vertical edges on the 8-sample chroma grid
    for (int xc = 8; xc < width / 2; xc += 8) begin
      for (int yc = 0; yc < height / 2; yc++) begin
        int bs;
        int qp_p;
        int qp_q;
        bs = bs_ver[(2*xc)/8][(2*(yc-yc%4))/4];
        if (bs != 2) continue;
        qp_p = qp_map[(2*yc)/8][(2*xc-2)/8];
        qp_q = qp_map[(2*yc)/8][(2*xc)/8];
        chroma_filtered++;
        chroma_line(ref_cb[yc][xc-2], ref_cb[yc][xc-1], ref_cb[yc][xc], ref_cb[yc][xc+1], qp_p,
                    qp_q, ref_cb[yc][xc-1], ref_cb[yc][xc]);
        chroma_line(ref_cr[yc][xc-2], ref_cr[yc][xc-1], ref_cr[yc][xc], ref_cr[yc][xc+1], qp_p,
                    qp_q, ref_cr[yc][xc-1], ref_cr[yc][xc]);
      end
    end
    // Luma horizontal edges
    for (int y = 8; y < height; y += 8) begin
      for (int x = 0; x < width; x += 4) begin
        int bs;
        bs = bs_hor[y/8][x/4];
        if (bs == 0) continue;
        for (int k = 0; k < 4; k++) for (int i = 0; i < 8; i++) s[k][i] = ref_y[y-4+i][x+k];
        luma_segment(s, bs, qp_map[(y-1)/8][x/8], qp_map[y/8][x/8]);
        for (int k = 0; k < 4; k++) for (int i = 0; i < 8; i++) ref_y[y-4+i][x+k] = s[k][i];
      end
    end
    // Chroma horizontal edges
    for (int yc = 8; yc < height / 2; yc += 8) begin
      for (int xc = 0; xc < width / 2; xc++) begin
        int bs;
        int qp_p;
        int qp_q;
        bs = bs_hor[(2*yc)/8][(2*(xc-xc%4))/4];
        if (bs != 2) continue;
        qp_p = qp_map[(2*yc-2)/8][(2*xc)/8];
        qp_q = qp_map[(2*yc)/8][(2*xc)/8];
        chroma_filtered++;
        chroma_line(ref_cb[yc-2][xc], ref_cb[yc-1][xc], ref_cb[yc][xc], ref_cb[yc+1][xc], qp_p,
                    qp_q, ref_cb[yc-1][xc], ref_cb[yc][xc]);
        chroma_line(ref_cr[yc-2][xc], ref_cr[yc-1][xc], ref_cr[yc][xc], ref_cr[yc+1][xc], qp_p,
                    qp_q, ref_cr[yc-1][xc], ref_cr[yc][xc]);
      end
    end
  endtask

  // Stage 2 stand-in: reconstruction banks and edge data
  int      bank_y       [2] [32][32];
  int      bank_cb      [2] [16][16];
  int      bank_cr      [2] [16][16];
  rec_rd_t rd_pipe      [2];
  logic    rd_pipe_valid[2];

  always @(posedge clk_i) begin
    rd_pipe_valid[1] <= rd_pipe_valid[0];
    rd_pipe[1] <= rd_pipe[0];
    rd_pipe_valid[0] <= rec_rd_valid;
    rd_pipe[0] <= rec_rd;
  end

  // Reconstruction reads of the CTU in the stage: the token's bank, and every
  // row of each component exactly once
  int rec_rd_bank = 0;
  int rec_rd_count[3][32];

  always @(posedge clk_i) begin
    if (rst_ni && rec_rd_valid) begin
      int rows;
      rows = (rec_rd.comp == CompY) ? 32 : 16;
      if (int'(rec_rd.bank) != rec_rd_bank) begin
        fail($sformatf("reconstruction read of bank %0d", rec_rd.bank));
      end
      if (int'(rec_rd.comp) > 2 || int'(rec_rd.row) >= rows) begin
        fail($sformatf("reconstruction read of component %0d row %0d", rec_rd.comp, rec_rd.row));
      end else begin
        rec_rd_count[rec_rd.comp][rec_rd.row]++;
      end
    end
  end

  function automatic void check_rec_reads(input string name, input int idx);
    for (int comp = 0; comp < 3; comp++) begin
      for (int row = 0; row < ((comp == 0) ? 32 : 16); row++) begin
        checks++;
        if (rec_rd_count[comp][row] != 1) begin
          fail($sformatf(
               "%s: CTU %0d read component %0d row %0d %0d times",
               name,
               idx,
               comp,
               row,
               rec_rd_count[comp][row]
               ));
        end
      end
    end
  endfunction

  always_comb begin
    rec_rd_data = 'x;
    if (rd_pipe_valid[1]) begin
      for (int i = 0; i < 32; i++) begin
        unique case (rd_pipe[1].comp)
          CompY: rec_rd_data[i] = PixW'(bank_y[rd_pipe[1].bank][rd_pipe[1].row][i]);
          CompCb:
          rec_rd_data[i] = (i < 16) ? PixW'(bank_cb[rd_pipe[1].bank][rd_pipe[1].row][i]) : 'x;
          default:
          rec_rd_data[i] = (i < 16) ? PixW'(bank_cr[rd_pipe[1].bank][rd_pipe[1].row][i]) : 'x;
        endcase
      end
    end
  end

  // Stage 0 stand-in: source banks, rows two cycles after the request
  int      src_bank_y    [4] [32][32];
  int      src_bank_cb   [4] [16][16];
  int      src_bank_cr   [4] [16][16];
  src_rd_t src_pipe      [2];
  logic    src_pipe_valid[2];

  always @(posedge clk_i) begin
    src_pipe_valid[1] <= src_pipe_valid[0];
    src_pipe[1] <= src_pipe[0];
    src_pipe_valid[0] <= src_rd_valid;
    src_pipe[0] <= src_rd;
  end

  always_comb begin
    src_data_valid = src_pipe_valid[1];
    src_data = 'x;
    if (src_pipe_valid[1]) begin
      for (int i = 0; i < 32; i++) begin
        unique case (src_pipe[1].comp)
          CompY: src_data[i] = PixW'(src_bank_y[src_pipe[1].bank][src_pipe[1].row][i]);
          CompCb:
          src_data[i] = (i < 16) ? PixW'(src_bank_cb[src_pipe[1].bank][src_pipe[1].row][i]) : 'x;
          default:
          src_data[i] = (i < 16) ? PixW'(src_bank_cr[src_pipe[1].bank][src_pipe[1].row][i]) : 'x;
        endcase
      end
    end
  end

  task automatic fill_src_bank(input int bank, input int cx, input int cy);
    for (int y = 0; y < 32; y++)
      for (int x = 0; x < 32; x++) src_bank_y[bank][y][x] = src_y[32*cy+y][32*cx+x];
    for (int y = 0; y < 16; y++) begin
      for (int x = 0; x < 16; x++) begin
        src_bank_cb[bank][y][x] = src_cb[16*cy+y][16*cx+x];
        src_bank_cr[bank][y][x] = src_cr[16*cy+y][16*cx+x];
      end
    end
  endtask

  task automatic fill_bank(input int bank, input int cx, input int cy);
    dbk_edge_t edge_data;
    for (int y = 0; y < 32; y++)
      for (int x = 0; x < 32; x++) bank_y[bank][y][x] = rec_y[32*cy+y][32*cx+x];
    for (int y = 0; y < 16; y++) begin
      for (int x = 0; x < 16; x++) begin
        bank_cb[bank][y][x] = rec_cb[16*cy+y][16*cx+x];
        bank_cr[bank][y][x] = rec_cr[16*cy+y][16*cx+x];
      end
    end
    edge_data = '0;
    for (int e = 0; e < 4; e++) begin
      for (int g = 0; g < 8; g++) begin
        int px;
        int py;
        px = 32 * cx + 8 * e;
        py = 32 * cy + 4 * g;
        edge_data.bs_v[e][g] = (px < width && py < height) ? 2'(bs_ver[px/8][py/4]) : 2'd0;
        px = 32 * cx + 4 * g;
        py = 32 * cy + 8 * e;
        edge_data.bs_h[e][g] = (px < width && py < height) ? 2'(bs_hor[py/8][px/4]) : 2'd0;
      end
    end
    for (int b = 0; b < 16; b++) begin
      edge_data.qp_y[b] = 7'(qp_map[4*cy+b/4][4*cx+b%4]);
    end
    dbk_edge[bank] = edge_data;
  endtask

  // Memory: sparse bytes, each written once, with random ready and response delay
  byte unsigned mem               [longint];
  int           writes            [longint];
  int unsigned  resp_due          [$];
  int unsigned  pending_beats = 0;
  longint       beat_addr;
  int           backpressure = 30;

  always @(negedge clk_i) begin
    req_ready  = ($urandom_range(0, 99) >= backpressure);
    beat_ready = ($urandom_range(0, 99) >= backpressure);
    resp_valid = 1'b0;
    if (resp_due.size() != 0 && cyc >= resp_due[0]) begin
      resp_valid = 1'b1;
      void'(resp_due.pop_front());
    end
  end

  int unsigned beats_left_in_burst = 0;
  int unsigned requests = 0;
  int unsigned page_end_bursts = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (req_valid && req_ready) begin
        if (beats_left_in_burst != 0) fail("new request before the beats of the last one");
        beat_addr = longint'(req.addr);
        beats_left_in_burst = req.len + 1;
        requests++;
        if ((req.addr & 40'hFFF) + (req.len + 1) * 16 == 4096) page_end_bursts++;
        if (req.addr[3:0] != 0) fail("unaligned write request");
        if ((req.addr & 40'hFFF) + (req.len + 1) * 16 > 4096) fail("burst crosses 4 KB");
        resp_due.push_back(cyc + $urandom_range(5, 120));
      end
      if (beat_valid && beat_ready) begin
        if (beats_left_in_burst == 0) fail("beat without a request");
        for (int j = 0; j < 16; j++) begin
          if (beat.strb[j]) begin
            mem[beat_addr+j] = beat.data[8*j+:8];
            writes[beat_addr+j]++;
          end
        end
        if (beat.last != (beats_left_in_burst == 1)) fail("last flag on the wrong beat");
        beat_addr += 16;
        if (beats_left_in_burst != 0) beats_left_in_burst--;
      end
    end
  end

  // Compare memory with the model and check that nothing else was written
  task automatic check_memory(input string name);
    int bps;
    int mism;
    int expected_bytes;
    mism = 0;
    bps = p010 ? 2 : 1;
    expected_bytes = 0;
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        longint a;
        int got;
        a   = y_base + y * stride + x * bps;
        got = p010 ? ((int'(mem[a+1]) << 8 | int'(mem[a])) >> 6) : int'(mem[a]);
        checks++;
        if (!writes.exists(a) || got != out_y[y][x]) begin
          mism++;
          if (mism < 10)
            fail($sformatf(
                 "%s luma (%0d,%0d): got %0d, expected %0d, writes %0d",
                 name,
                 x,
                 y,
                 got,
                 out_y[y][x],
                 writes.exists(
                     a
                 ) ? writes[a] : 0
                 ));
        end
        expected_bytes += bps;
      end
    end
    for (int y = 0; y < height / 2; y++) begin
      for (int x = 0; x < width / 2; x++) begin
        for (int c = 0; c < 2; c++) begin
          longint a;
          int got;
          int exp;
          a   = c_base + y * stride + (2 * x + c) * bps;
          got = p010 ? ((int'(mem[a+1]) << 8 | int'(mem[a])) >> 6) : int'(mem[a]);
          exp = c ? out_cr[y][x] : out_cb[y][x];
          checks++;
          if (!writes.exists(a) || got != exp) begin
            mism++;
            if (mism < 10)
              fail($sformatf(
                   "%s chroma %0d (%0d,%0d): got %0d, expected %0d", name, c, x, y, got, exp));
          end
          expected_bytes += bps;
        end
      end
    end
    checks += writes.num() + 1;
    foreach (writes[a]) begin
      if (writes[a] != 1) fail($sformatf("%s: byte 0x%0h written %0d times", name, a, writes[a]));
    end
    if (writes.num() != expected_bytes) begin
      fail($sformatf("%s: %0d bytes written, %0d in the picture", name, writes.num(), expected_bytes
           ));
    end
    $display("%s: %0d mismatches, %0d bytes checked", name, mism, expected_bytes);
  endtask

  // Stage 3 driver: one CTU per slot in raster order, with random bubbles
  int unsigned max_ctu_cycles = 0;

  task automatic run_picture(input string name, input int w, input int h, input bit is_p010,
                             input bit dbk, input bit sao, input int qp_lo, input int qp_hi,
                             input int abort_after = -1);
    int idx;
    width = w;
    height = h;
    p010 = is_p010;
    bit_depth = is_p010 ? 10 : 8;
    dbk_on = dbk;
    sao_on = sao;
    ctu_cols = (w + 31) / 32;
    ctu_rows = (h + 31) / 32;
    stride = ((ctu_cols * 32 * (is_p010 ? 2 : 1)) + 48) & ~15;
    y_base = 40'h1_2000_0000 + $urandom_range(0, 255) * 4096 + 16 * $urandom_range(0, 255);
    c_base = y_base + stride * h + 4096;
    make_picture(qp_lo, qp_hi);
    deblock_model();
    sao_model();
    mem.delete();
    writes.delete();

    cfg = '0;
    cfg.width = PicDimW'(w);
    cfg.height = PicDimW'(h);
    cfg.ctu_cols = CtuColW'(ctu_cols);
    cfg.ctu_rows = CtuRowW'(ctu_rows);
    cfg.fmt = is_p010 ? FmtP010 : FmtNv12;
    cfg.bit_depth = is_p010 ? 4'd10 : 4'd8;
    cfg.dbk_en = dbk;
    cfg.sao_en = sao;
    cfg.rec_y_base = AxiAddrW'(y_base);
    cfg.rec_c_base = AxiAddrW'(c_base);
    cfg.rec_stride = 16'(stride);

    idx = 0;
    for (int cy = 0; cy < ctu_rows; cy++) begin
      for (int cx = 0; cx < ctu_cols; cx++) begin
        ctu_token_t  t;
        int unsigned begin_cyc;
        while ($urandom_range(
            0, 3
        ) == 0) begin
          @(negedge clk_i);
          slot_start = 1'b1;
          tokens = '0;
          @(negedge clk_i);
          slot_start = 1'b0;
          repeat ($urandom_range(1, 5)) @(negedge clk_i);
        end
        fill_bank(idx % 2, cx, cy);
        fill_src_bank(idx % 4, cx, cy);
        t = '0;
        t.valid = 1'b1;
        t.ctu_x = CtuColW'(cx);
        t.ctu_y = CtuRowW'(cy);
        t.ctu_idx = CtuIdxW'(idx);
        t.row_first = (cx == 0);
        t.row_last = (cx == ctu_cols - 1);
        t.frame_first = (idx == 0);
        t.frame_last = (cx == ctu_cols - 1 && cy == ctu_rows - 1);
        t.rec_bank = idx[0];
        t.src_bank = 2'(idx);
        t.sao_bank = idx[0];
        rec_rd_bank = int'(t.rec_bank);
        foreach (rec_rd_count[comp, row]) rec_rd_count[comp][row] = 0;
        @(negedge clk_i);
        slot_start = 1'b1;
        tokens = '0;
        tokens[3] = t;
        begin_cyc = cyc;
        @(negedge clk_i);
        slot_start = 1'b0;
        if (idx == abort_after) begin
          repeat ($urandom_range(20, 300)) @(negedge clk_i);
          clear = 1'b1;
          resp_due.delete();
          beats_left_in_burst = 0;
          @(negedge clk_i);
          clear = 1'b0;
          $display("%s: cleared in CTU %0d", name, idx);
          return;
        end
        while (!done) begin
          @(negedge clk_i);
          if (cyc - begin_cyc > 20000) begin
            fail($sformatf("%s: CTU %0d never reported done", name, idx));
            return;
          end
        end
        if (cyc - begin_cyc > max_ctu_cycles) max_ctu_cycles = cyc - begin_cyc;
        check_rec_reads(name, idx);
        checks++;
        if (sao_param[idx%2] !== model_sao[idx]) begin
          fail($sformatf(
               "%s: CTU %0d SAO parameters %h, expected %h",
               name,
               idx,
               sao_param[idx%2],
               model_sao[idx]
               ));
        end
        idx++;
      end
    end
    if (resp_due.size() != 0) fail($sformatf("%s: done before every write response", name));
    repeat (10) @(negedge clk_i);
    check_memory(name);
  endtask

  initial begin
    int seed;
    int fd;
    int pictures;
    string path;
    string line;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("pictures=%s", path)) path = "dv/unit/lf/pictures.txt";
    pictures = 0;
    void'($urandom(seed));
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (4) @(negedge clk_i);

    // One call of run_picture for every picture of the table, because Verilator inlines each
    // call, and a call per picture copied both models into the C++ once for every picture
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open the picture table %s", path));
    while (fd != 0 && $fgets(line, fd) != 0) begin
      string name;
      int w, h, is_p010, dbk, sao, qp_lo, qp_hi, abort_after, pressure;
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%s %d %d %d %d %d %d %d %d %d", name, w, h, is_p010, dbk, sao, qp_lo,
                  qp_hi, abort_after, pressure) != 10) begin
        fail($sformatf("picture table line not understood: %s", line));
        continue;
      end
      backpressure = pressure;
      run_picture(name, w, h, is_p010 != 0, dbk != 0, sao != 0, qp_lo, qp_hi, abort_after);
      pictures++;
    end
    if (fd != 0) $fclose(fd);
    if (pictures == 0) fail("no picture was run");

    $display(
        "lf: longest CTU %0d cycles (budget %0d), strong %0d weak %0d segments, chroma %0d lines",
        max_ctu_cycles, BudgetCycles, strong_or_weak_stat[2], strong_or_weak_stat[1],
        chroma_filtered);
    $display("lf: %0d write requests, %0d of them end at a 4 KB boundary", requests,
             page_end_bursts);
    $display("lf: SAO components off %0d band %0d edge %0d, CTUs merged left %0d up %0d of %0d",
             sao_type_stat[0], sao_type_stat[1], sao_type_stat[2], sao_merge_stat[1],
             sao_merge_stat[2], sao_merge_stat[0]);
    checks += 4;
    if (max_ctu_cycles > BudgetCycles) fail("CTU budget exceeded");
    if (page_end_bursts == 0) fail("no burst ended at a 4 KB boundary");
    if (strong_or_weak_stat[2] == 0 || strong_or_weak_stat[1] == 0) fail("filters not exercised");
    if (sao_type_stat[1] == 0 || sao_type_stat[2] == 0 || sao_merge_stat[1] == 0 ||
        sao_merge_stat[2] == 0) begin
      fail("SAO types or merges not exercised");
    end
    $display("lf: %0d checks", checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(10_000_000);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
