/* Stage S2 of one CTU: mode decision, bin guard and reconstruction */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "alr_model.h"

#define CU_CYCLES_P 93
#define CU_CYCLES_I 38
#define BIN_BUDGET 2850

typedef struct {
  long long dist;
  int num_nz, cbf, pzb;
  long abs_sum;
} tq_stat_t;

/* Candidate of the final pass */
enum { CHOICE_SKIP, CHOICE_MERGE, CHOICE_INTER, CHOICE_INTRA };

static int azb_threshold(int q) { return (int)floor(2.0 * pow(2.0, (q - 4) / 6.0) + 0.5); }

static int src_at(enc_t *e, int comp, int x, int y) {
  return e->src.plane[comp][y * e->src.stride[comp] + x];
}

/* Forward path with the statistics of the transform engine */
static void tq_forward(enc_t *e, const int *resid, int log2, int dst, int qp, int intra,
                       int16_t *levels, tq_stat_t *st) {
  int n = 1 << log2, bd = e->bit_depth;
  int coef[32 * 32], deq[32 * 32];
  int t = 15 - bd - log2;
  fwd_transform(resid, coef, log2, dst, bd);
  quantize(coef, levels, log2, qp, bd, intra);
  dequantize(levels, deq, log2, qp, bd);
  memset(st, 0, sizeof(*st));
  unsigned long long sse = 0;
  for (int i = 0; i < n * n; i++) {
    int a = abs(levels[i]);
    st->num_nz += a != 0;
    st->abs_sum += a;
    long long d = (long long)coef[i] - deq[i];
    sse += (unsigned long long)(d * d);
    if (a > 1) st->pzb = -1;
  }
  if (st->abs_sum > (1 << 20) - 1) st->abs_sum = (1 << 20) - 1;
  st->cbf = st->num_nz != 0;
  st->pzb = st->pzb == 0 && st->num_nz <= 2;
  sse >>= 2 * t;
  st->dist = sse > (1ULL << 40) - 1 ? (long long)((1ULL << 40) - 1) : (long long)sse;
}

static long satd_tile(const int *d, int size) {
  int m[64], t[64];
  long sum = 0;
  for (int i = 0; i < size * size; i++) m[i] = d[i];
  /* rows */
  for (int y = 0; y < size; y++)
    for (int step = 1; step < size; step <<= 1)
      for (int x = 0; x < size; x += 2 * step)
        for (int k = 0; k < step; k++) {
          int a = m[y * size + x + k], b = m[y * size + x + k + step];
          m[y * size + x + k] = a + b;
          m[y * size + x + k + step] = a - b;
        }
  memcpy(t, m, sizeof(int) * size * size);
  /* columns */
  for (int x = 0; x < size; x++)
    for (int step = 1; step < size; step <<= 1)
      for (int y = 0; y < size; y += 2 * step)
        for (int k = 0; k < step; k++) {
          int a = t[(y + k) * size + x], b = t[(y + k + step) * size + x];
          t[(y + k) * size + x] = a + b;
          t[(y + k + step) * size + x] = a - b;
        }
  for (int i = 0; i < size * size; i++) sum += labs((long)t[i]);
  return size == 8 ? (sum + 2) >> 2 : (sum + 1) >> 1;
}

/* SATD of source minus prediction over a w x h luma block at picture (x, y) */
static long satd_block(enc_t *e, int x, int y, int w, int h, const int *pred) {
  int tile = (w % 8 == 0 && h % 8 == 0) ? 8 : 4;
  int d[64];
  long sum = 0;
  for (int ty = 0; ty < h; ty += tile)
    for (int tx = 0; tx < w; tx += tile) {
      for (int j = 0; j < tile; j++)
        for (int i = 0; i < tile; i++)
          d[j * tile + i] = src_at(e, 0, x + tx + i, y + ty + j) - pred[(ty + j) * w + tx + i];
      sum += satd_tile(d, tile);
    }
  return sum;
}

static int luma_in_window(enc_t *e, int x, int y, int w, int h, mv_t mv) {
  const ctu_info_t *info = &e->info;
  int rx = x + (mv.x >> 2) - info->win_x;
  int ry = y + (mv.y >> 2) - info->win_y;
  if (rx < 3 || rx + w + 4 > 104 || ry < 3 || ry + h + 4 > 72) return 0;
  if (info->refresh_limited && x + (mv.x >> 2) + w + 3 >= info->refresh_limit_x) return 0;
  return 1;
}

/* Bit estimates of the mode decision */
static int eg1_bits(int v) {
  int a = v / 2 + 1, l = 0;
  while (a > 1) {
    a >>= 1;
    l++;
  }
  return 2 * l + 2;
}

static int mvd_component_bits(int d) {
  int a = abs(d);
  if (a == 0) return 1;
  if (a == 1) return 3;
  return 3 + eg1_bits(a - 2);
}

static int index_bits(int m) { return m + 1 < 4 ? m + 1 : 4; }

static int tu_rate(const tq_stat_t *s) { return s->cbf ? 1 + 4 + 2 * s->num_nz + (int)s->abs_sum : 1; }

static int mode_bits(enc_t *e, int x, int y, int mode) {
  int cand[3];
  intra_mpm(e, x, y, cand);
  if (mode == cand[0]) return 2;
  if (mode == cand[1] || mode == cand[2]) return 3;
  return 6;
}

static long bitcost(enc_t *e, int bits) { return ((long)e->rc.ime_lambda * bits) >> 4; }

/* The refinement weighs a point's rate three times */
static long refine_bitcost(enc_t *e, int bits) { return (3L * e->rc.ime_lambda * bits) >> 4; }

/* Merge and AMVP lists of one PU, with the entries that it must not use */
typedef struct {
  mv_t merge[MAX_MERGE], amvp[2];
  int merge_block, amvp_block;
} pu_lists_t;

/* In the last refreshed CTU column, the temporal entries of a PU whose
   bottom-right block lies in the unrefreshed columns can differ in a decoder
   that lost earlier slices, so they are blocked. */
static void build_lists(enc_t *e, int x0, int y0, int n, int x, int y, int w, int h, int part,
                        int part_idx, pu_lists_t *l) {
  int merge_spatial, amvp_spatial;
  merge_list(e, x0, y0, n, x, y, w, h, part, part_idx, l->merge, &merge_spatial);
  amvp_spatial = amvp_list(e, x0, y0, n, x, y, w, h, part_idx, l->amvp);
  l->merge_block = l->amvp_block = -1;
  int xbr = x + w, ybr = y + h;
  if (!e->info.refresh_limited || !e->tmvp_on) return;
  if ((ybr >> CTU_LOG2) != e->ctu_y || xbr >= e->src.width || ybr >= e->src.height) return;
  if (xbr < 32 * e->refresh_col) return;
  l->merge_block = merge_spatial;
  if (amvp_spatial < 2) l->amvp_block = amvp_spatial;
}

/* Rate of a PU coded with vector mv: lowest matching merge index, else the cheaper predictor */
static int pu_rate(const pu_lists_t *l, mv_t mv, int *merge_idx, int *mvp) {
  for (int k = 0; k < MAX_MERGE; k++)
    if (k != l->merge_block && l->merge[k].x == mv.x && l->merge[k].y == mv.y) {
      *merge_idx = k;
      return 1 + index_bits(k);
    }
  const mv_t *amvp = l->amvp;
  int b0 = mvd_component_bits(mv.x - amvp[0].x) + mvd_component_bits(mv.y - amvp[0].y);
  int b1 = mvd_component_bits(mv.x - amvp[1].x) + mvd_component_bits(mv.y - amvp[1].y);
  int second = l->amvp_block == 0 ? 1 : l->amvp_block == 1 ? 0 : b1 < b0;
  *merge_idx = -1;
  *mvp = second;
  return 2 + (second ? b1 : b0);
}

/* Without either step, the IME vector when it is a merge candidate, else the first merge candidate
   within three quarter samples of it */
static mv_t snap_pu(const pu_lists_t *lists, mv_t center) {
  for (int k = 0; k < MAX_MERGE; k++)
    if (k != lists->merge_block && lists->merge[k].x == center.x && lists->merge[k].y == center.y) return center;
  for (int k = 0; k < MAX_MERGE; k++) {
    mv_t c = lists->merge[k];
    if (k != lists->merge_block && abs(c.x - center.x) <= 3 && abs(c.y - center.y) <= 3) return c;
  }
  return center;
}

/* Half step, then quarter step, around the IME vector of one PU */
static mv_t refine_pu(enc_t *e, int x, int y, int w, int h, mv_t center, const pu_lists_t *lists,
                      int level) {
  static const int order[9] = {4, 0, 1, 2, 3, 5, 6, 7, 8};
  int pred[32 * 32];
  if (level >= 4) return snap_pu(lists, center);
  for (int step = 2; step >= 1; step--) {
    if (level >= (step == 2 ? 4 : 3)) break;
    mv_t best_mv = center;
    long best = -1;
    for (int i = 0; i < 9; i++) {
      int k = order[i], m, f;
      mv_t v = {center.x + step * (k % 3 - 1), center.y + step * (k / 3 - 1)};
      if (!luma_in_window(e, x, y, w, h, v)) continue;
      inter_predict(e, 0, x, y, w, h, v, pred);
      long cost = satd_block(e, x, y, w, h, pred) + refine_bitcost(e, pu_rate(lists, v, &m, &f));
      if (best < 0 || cost < best) {
        best = cost;
        best_mv = v;
      }
    }
    center = best_mv;
  }
  return center;
}

/* Bin counts of a block's residual_coding, as the bin guard bounds them */
typedef struct {
  long nsb, g, p, s, r, regular;
} tu_bins_t;

static tu_bins_t tu_bins(int log2, const tq_stat_t *st) {
  tu_bins_t b;
  long n = st->num_nz, a = st->abs_sum;
  int lg = 0;
  while ((a >> lg) > 0) lg++;
  b.nsb = 1L << (2 * log2 - 4);
  b.g = b.nsb < n ? b.nsb : n;
  b.p = b.nsb < n + 1 ? b.nsb : n + 1;
  b.s = a < n * lg ? a : n * lg;
  b.r = (a > n ? a - n : 0) + (n > 8 ? n - 8 : 0);
  if (b.r > n) b.r = n;
  long flags = n < 8 * b.g ? n : 8 * b.g;
  b.regular = 2 * (2 * log2 - 1) + (b.nsb > 2 ? b.nsb - 2 : 0) + 16 * b.p + flags + b.g;
  return b;
}

/* Bins of a last-position prefix of value v, and the length of its suffix */
static int last_prefix_bins(int v, int log2, int *suffix_len) {
  int prefix = v;
  *suffix_len = 0;
  if (v >= 4) {
    prefix = 4;
    while (((2 + ((prefix + 1) & 1)) << (((prefix + 1) >> 1) - 1)) <= v && prefix + 1 < 2 * log2)
      prefix++;
    *suffix_len = (prefix >> 1) - 1;
  }
  return prefix + (prefix < 2 * log2 - 1);
}

/* Commands of a remaining-level string of a level, over Rice parameters 0 to 3 */
static int remaining_commands(int a) {
  static const int step[7] = {5, 11, 35, 131, 515, 2051, 8195};
  int c = 1;
  for (int i = 0; i < 7; i++) c += a >= step[i];
  return c;
}

/* Bin guard charge of a block from its levels in its scan */
static int block_cycles(const int16_t *levels, int log2, int scan) {
  int n = 1 << log2, sbs = n >> 2, nsb = sbs * sbs;
  int lsb = -1, lp = 0, d_lsb = 0, n0 = 0, d0 = 0, coded = 0, last_x = 0, last_y = 0;
  long regular = 0, bypass = 0, sig = 0;
  for (int s = 0; s < nsb; s++) {
    int xs, ys;
    scan_pos(scan, sbs, s, &xs, &ys);
    int count = 0, top = 0, last = 0, only_dc = 1, small = 0;
    long e_sum = 0;
    for (int p = 0; p < 16; p++) {
      int xp, yp;
      scan_pos(scan, 4, p, &xp, &yp);
      int a = abs(levels[(4 * ys + yp) * n + 4 * xs + xp]);
      if (!a) continue;
      count++;
      top = a > top ? a : top;
      last = p;
      only_dc &= p == 0;
      if (a >= 2) e_sum += remaining_commands(a);
      small += a >= 2 && a <= 4;
    }
    if (s == 0) {
      n0 = count;
      d0 = count > 0 && only_dc;
    }
    if (!count) continue;
    int past8 = count > 8 ? count - 8 : 0;
    coded++;
    sig += 16 - only_dc;
    regular += (count < 8 ? count : 8) + (top > 1);
    bypass += (count > 4 ? (count + 3) / 4 - 1 : 0) + e_sum + past8 + (top > 24) * (small + past8);
    lsb = s;
    lp = last;
    d_lsb = only_dc;
    int xp, yp;
    scan_pos(scan, 4, last, &xp, &yp);
    last_x = 4 * xs + xp;
    last_y = 4 * ys + yp;
  }
  if (lsb < 0) return 0;
  sig += lp - (16 - d_lsb);
  if (lsb > 0) sig += n0 ? d0 : 16;
  if (scan == 2) {
    int t = last_x;
    last_x = last_y;
    last_y = t;
  }
  int suffix_x, suffix_y;
  regular += last_prefix_bins(last_x, log2, &suffix_x) + last_prefix_bins(last_y, log2, &suffix_y) +
             (lsb > 1 ? lsb - 1 : 0) + sig;
  int suffix = suffix_x + suffix_y;
  bypass += suffix > 4 ? (suffix + 3) / 4 - 1 : 0;
  int p = coded + (n0 == 0);
  long idle = nsb == 1 ? 6 + 2 * p : 9 + nsb + 2 * p;
  return (int)(regular + bypass + idle);
}

/* CTU reserve of the bin guard */
static int bin_reserve(const enc_t *e) {
  int start = e->ctu_x > 0 ? 2 : e->ctu_y > 0 ? 30 : e->slice_p ? 144 : 210;
  int sao = !e->cfg->sao ? 0 : e->bit_depth > 8 ? 125 : 53;
  int tail = e->ctu_x == e->ctu_cols - 1 ? 9 : 3;
  return start + sao + 7 + tail + 16;
}

/* Bin guard of the S4 slot */
static int guard_keeps(enc_t *e, int cycles, int cus_after) {
  int cu_cycles = e->slice_p ? CU_CYCLES_P : CU_CYCLES_I;
  if (e->bin_used + cycles + cu_cycles * cus_after + bin_reserve(e) <= BIN_BUDGET) {
    e->bin_used += cycles;
    return 1;
  }
  e->bin_drops++;
  e->ctu_drops++;
  return 0;
}

/* Frame-bit bound of a block's residual_coding: 6 bits a regular bin, 1 a bypass bin */
static long long tu_frame_bits(int log2, const tq_stat_t *s) {
  tu_bins_t b = tu_bins(log2, s);
  return 6LL * b.regular + 2 * (log2 - 2) + s->num_nz + 8 * b.r + 2 * b.s;
}

/* Left-hand side of a frame-bit check that commits `bits` with `cus_after` forced CUs to come */
static long long frame_bits_sum(const enc_t *e, long long bits, int cus_after) {
  return e->bit_flight + e->bit_base + e->bit_used + bits +
         (long long)cus_after * guard_forced_cu(e, 8);
}

/* Quantizes one block of the final pass, applies the guard and reconstructs it */
static int final_block(enc_t *e, int comp, int x, int y, int log2, int qp, int intra, int dst, int mode,
                       const int *pred, int16_t *levels, int level_stride, int cus_after) {
  int n = 1 << log2, bd = e->bit_depth;
  int resid[32 * 32] = {0}, coef[32 * 32];
  int16_t q[32 * 32];
  tq_stat_t st;
  for (int j = 0; j < n; j++)
    for (int i = 0; i < n; i++) resid[j * n + i] = src_at(e, comp, x + i, y + j) - pred[j * n + i];
  tq_forward(e, resid, log2, dst, qp, intra, q, &st);
  int keep = 0;
  if (st.cbf && !e->cu_no_residual) {
    /* the CU's cbf flags and QP delta count with its first kept block */
    long long bits = tu_frame_bits(log2, &st) + (e->cu_kept ? 0 : guard_res_extra());
    if (e->bit_forced || frame_bits_sum(e, bits, cus_after) > e->rc.bit_allow) {
      e->bit_forced = 1;
    } else if (guard_keeps(e, block_cycles(q, log2, block_scan(intra, log2, comp, mode)), cus_after)) {
      keep = 1;
      e->cu_kept = 1;
      e->bit_used += bits;
    }
  }
  if (keep) {
    dequantize(q, coef, log2, qp, bd);
    inv_transform(coef, resid, log2, dst, bd);
  }
  uint16_t *r = e->rec.plane[comp];
  int stride = e->rec.stride[comp];
  for (int j = 0; j < n; j++)
    for (int i = 0; i < n; i++) {
      levels[j * level_stride + i] = keep ? q[j * n + i] : 0;
      r[(y + j) * stride + x + i] =
          (uint16_t)clip3(0, (1 << bd) - 1, pred[j * n + i] + (keep ? resid[j * n + i] : 0));
    }
  return keep;
}

static void copy_pred(enc_t *e, int comp, int x, int y, int w, int h, const int *pred) {
  uint16_t *r = e->rec.plane[comp];
  int stride = e->rec.stride[comp];
  for (int j = 0; j < h; j++)
    for (int i = 0; i < w; i++) r[(y + j) * stride + x + i] = (uint16_t)pred[j * w + i];
}

static void sub_block(const int *buf, int stride, int x, int y, int n, int *out) {
  for (int j = 0; j < n; j++)
    for (int i = 0; i < n; i++) out[j * n + i] = buf[(y + j) * stride + x + i];
}

static void mark_intra_pu(enc_t *e, int x, int y, int n, int mode) {
  for (int j = y; j < y + n; j += 4)
    for (int i = x; i < x + n; i += 4) {
      blk_t *b = blk_at(e, i, j);
      b->recon = 1;
      b->pred = PRED_INTRA;
      b->intra_mode = (uint8_t)mode;
    }
}

/* Best of three intra candidates by SATD and mode bits */
static int refine_intra(enc_t *e, int x, int y, int log2, const int *cand, int level) {
  int n = 1 << log2, pred[32 * 32];
  if (level >= 2) return cand[0];
  long best = -1;
  int best_mode = cand[0];
  for (int k = 0; k < 3; k++) {
    intra_predict(e, 0, x, y, log2, cand[k], pred);
    long cost = satd_block(e, x, y, n, n, pred) + bitcost(e, mode_bits(e, x, y, cand[k]));
    if (best < 0 || cost < best) {
      best = cost;
      best_mode = cand[k];
    }
  }
  return best_mode;
}

static void set_intra_syntax(enc_t *e, cu_t *cu, int p, int x, int y) {
  int cand[3], mode = cu->luma_mode[p];
  intra_mpm(e, x, y, cand);
  for (int i = 0; i < 3; i++)
    if (cand[i] == mode) {
      cu->prev_intra_flag[p] = 1;
      cu->mpm_idx[p] = i;
      return;
    }
  int rem = mode;
  for (int i = 0; i < 3; i++) rem -= cand[i] < mode;
  cu->rem_mode[p] = rem;
}

/* Luma and chroma prediction of the inter PUs of a CU */
static void predict_inter(enc_t *e, const cu_t *cu, int x0, int y0, int *pred_y, int *pred_cb, int *pred_cr) {
  int n = 1 << cu->log2_size, pred[32 * 32];
  for (int p = 0; p < num_parts(cu->part); p++) {
    int px, py, pw, ph;
    part_geometry(cu->part, n, p, &px, &py, &pw, &ph);
    inter_predict(e, 0, x0 + px, y0 + py, pw, ph, cu->mv[p], pred);
    for (int j = 0; j < ph; j++)
      for (int i = 0; i < pw; i++) pred_y[(py + j) * n + px + i] = pred[j * pw + i];
    if (!pred_cb) continue;
    for (int c = 1; c < 3; c++) {
      int *dst = c == 1 ? pred_cb : pred_cr;
      inter_predict(e, c, x0 / 2 + px / 2, y0 / 2 + py / 2, pw / 2, ph / 2, cu->mv[p], pred);
      for (int j = 0; j < ph / 2; j++)
        for (int i = 0; i < pw / 2; i++) dst[(py / 2 + j) * (n / 2) + px / 2 + i] = pred[j * (pw / 2) + i];
    }
  }
}

/* Final pass of skip, merge and inter CUs */
static void final_inter(enc_t *e, cu_t *cu, int x0, int y0, int qp, int cus_after) {
  int n = 1 << cu->log2_size;
  int pred_y[32 * 32], pred_cb[16 * 16], pred_cr[16 * 16], block_pred[32 * 32];
  int qpl = qp + e->qp_bd_offset, qpc = chroma_qp(qp, e->qp_bd_offset) + e->qp_bd_offset;
  predict_inter(e, cu, x0, y0, pred_y, pred_cb, pred_cr);
  if (cu->pred == PRED_SKIP) {
    copy_pred(e, 0, x0, y0, n, n, pred_y);
    copy_pred(e, 1, x0 / 2, y0 / 2, n / 2, n / 2, pred_cb);
    copy_pred(e, 2, x0 / 2, y0 / 2, n / 2, n / 2, pred_cr);
    return;
  }
  int split = cu->part != PART_2Nx2N;
  int tlog2 = split ? cu->log2_size - 1 : cu->log2_size, tn = 1 << tlog2;
  for (int t = 0; t < (split ? 4 : 1); t++) {
    int tx = (t & 1) * tn, ty = (t >> 1) * tn;
    sub_block(pred_y, n, tx, ty, tn, block_pred);
    cu->cbf_luma[t] = final_block(e, 0, x0 + tx, y0 + ty, tlog2, qpl, 0, 0, -1, block_pred,
                                  cu->coef[0] + ty * n + tx, n, cus_after);
  }
  if (!split || n == 8) {
    int clog2 = split ? 2 : cu->log2_size - 1;
    cu->cbf_cb[0] = final_block(e, 1, x0 / 2, y0 / 2, clog2, qpc, 0, 0, -1, pred_cb, cu->coef[1], n / 2, cus_after);
    cu->cbf_cr[0] = final_block(e, 2, x0 / 2, y0 / 2, clog2, qpc, 0, 0, -1, pred_cr, cu->coef[2], n / 2, cus_after);
  } else {
    int cn = tn / 2, *cbf[3] = {NULL, cu->cbf_cb, cu->cbf_cr}, *pred_c[3] = {NULL, pred_cb, pred_cr};
    for (int c = 1; c < 3; c++)
      for (int t = 0; t < 4; t++) {
        int tx = (t & 1) * cn, ty = (t >> 1) * cn;
        sub_block(pred_c[c], n / 2, tx, ty, cn, block_pred);
        cbf[c][t] = final_block(e, c, x0 / 2 + tx, y0 / 2 + ty, tlog2 - 1, qpc, 0, 0, -1, block_pred,
                                cu->coef[c] + ty * (n / 2) + tx, n / 2, cus_after);
      }
  }
  int any = cu_any_cbf(cu);
  cu->root_cbf = any;
  if (!any && cu->part == PART_2Nx2N && cu->merge_flag[0]) {
    cu->pred = PRED_SKIP;
    cu->mvp_flag[0] = 0;
    cu->mvd[0] = (mv_t){0, 0};
  }
}

static void final_chroma_intra(enc_t *e, cu_t *cu, int x0, int y0, int qpc, int cus_after) {
  int n = 1 << cu->log2_size, pred[16 * 16];
  int clog2 = cu->log2_size - 1;
  cu->chroma_pred_mode = 4;
  cu->chroma_mode = cu->luma_mode[0];
  intra_predict(e, 1, x0 / 2, y0 / 2, clog2, cu->chroma_mode, pred);
  cu->cbf_cb[0] = final_block(e, 1, x0 / 2, y0 / 2, clog2, qpc, 1, 0, cu->chroma_mode, pred, cu->coef[1], n / 2, cus_after);
  intra_predict(e, 2, x0 / 2, y0 / 2, clog2, cu->chroma_mode, pred);
  cu->cbf_cr[0] = final_block(e, 2, x0 / 2, y0 / 2, clog2, qpc, 1, 0, cu->chroma_mode, pred, cu->coef[2], n / 2, cus_after);
}

/* Final pass of intra CUs. N x N PUs are refined here one after another, and
   their chroma goes first because it only needs the mode of PU 0. */
static void final_intra(enc_t *e, cu_t *cu, int x0, int y0, int qp, int cus_after, const int *cand,
                        const int (*cand4)[3]) {
  int n = 1 << cu->log2_size, pred[32 * 32];
  int q = qp + e->qp_bd_offset, qpc = chroma_qp(qp, e->qp_bd_offset) + e->qp_bd_offset;
  if (cu->part == PART_NxN) {
    cu->luma_mode[0] = refine_intra(e, x0, y0, 2, cand4[0], 0);
    final_chroma_intra(e, cu, x0, y0, qpc, cus_after);
    for (int p = 0; p < 4; p++) {
      int px = x0 + (p & 1) * 4, py = y0 + (p >> 1) * 4;
      if (p) cu->luma_mode[p] = refine_intra(e, px, py, 2, cand4[p], 0);
      set_intra_syntax(e, cu, p, px, py);
      intra_predict(e, 0, px, py, 2, cu->luma_mode[p], pred);
      cu->cbf_luma[p] = final_block(e, 0, px, py, 2, q, 1, 1, cu->luma_mode[p], pred,
                                    cu->coef[0] + (py - y0) * n + (px - x0), n, cus_after);
      mark_intra_pu(e, px, py, 4, cu->luma_mode[p]);
    }
  } else {
    if (cand) cu->luma_mode[0] = refine_intra(e, x0, y0, cu->log2_size, cand, cu->guard_level);
    set_intra_syntax(e, cu, 0, x0, y0);
    intra_predict(e, 0, x0, y0, cu->log2_size, cu->luma_mode[0], pred);
    cu->cbf_luma[0] = final_block(e, 0, x0, y0, cu->log2_size, q, 1, 0, cu->luma_mode[0], pred, cu->coef[0], n, cus_after);
    mark_intra_pu(e, x0, y0, n, cu->luma_mode[0]);
    final_chroma_intra(e, cu, x0, y0, qpc, cus_after);
  }
  cu->root_cbf = 0;
}

static void store_pu(enc_t *e, int x, int y, int w, int h, mv_t mv) {
  for (int j = y; j < y + h; j += 4)
    for (int i = x; i < x + w; i += 4) {
      blk_t *b = blk_at(e, i, j);
      b->pred = PRED_INTER;
      b->mv = mv;
    }
}

/* z-order index of the 4x4 and 8x8 blocks at CTU-relative (x, y) */
static int zindex8(int x, int y) { return (y >> 4) * 8 + (x >> 4) * 4 + ((y >> 3) & 1) * 2 + ((x >> 3) & 1); }
static int zindex4(int x, int y) { return zindex8(x, y) * 4 + ((y >> 2) & 1) * 2 + ((x >> 2) & 1); }

enum { INTRA_DC = 1 };

/* Frame-bit check of a CU with bound x; returns 1 when the CU is forced */
static int frame_guard_forces(enc_t *e, long long x, int cus_after) {
  if (e->bit_forced || frame_bits_sum(e, x, cus_after) > e->rc.bit_allow) {
    e->bit_forced = 1;
    e->bit_used += guard_forced_cu(e, 8);
    return 1;
  }
  e->bit_used += x;
  return 0;
}

/* Forced form of a CU: skip with index `keep` when the evaluation ended as skip there, otherwise
   skip with the lowest usable merge index, or DC intra without residual */
static void code_forced(enc_t *e, cu_t *cu, int x0, int y0, int qp, int cus_after,
                        const pu_lists_t *lists, int keep) {
  int n = 1 << cu->log2_size;
  int m = keep;
  for (int k = 0; lists && k < MAX_MERGE && m < 0; k++)
    if (k != lists->merge_block && luma_in_window(e, x0, y0, n, n, lists->merge[k])) m = k;
  cu->frame_guard = 1;
  e->cu_no_residual = 1;
  if (m >= 0) {
    cu->pred = PRED_SKIP;
    cu->part = PART_2Nx2N;
    cu->merge_flag[0] = 1;
    cu->merge_idx[0] = m;
    cu->mv[0] = lists->merge[m];
    final_inter(e, cu, x0, y0, qp, cus_after);
  } else {
    cu->pred = PRED_INTRA;
    cu->part = PART_2Nx2N;
    cu->luma_mode[0] = INTRA_DC;
    final_intra(e, cu, x0, y0, qp, cus_after, NULL, NULL);
  }
}

static int md_cu(enc_t *e, cu_t *cu, int node, int cus_after) {
  int n = 1 << cu->log2_size;
  int rx = cu->x8 * 8, ry = cu->y8 * 8;
  int x0 = e->ctu_x * CTU_SIZE + rx, y0 = e->ctu_y * CTU_SIZE + ry;
  int off = e->qp_bd_offset;
  int intra_only = !e->slice_p || e->info.in_band;
  const int *cand = cu->log2_size == 5   ? e->intra.cand32
                    : cu->log2_size == 4 ? e->intra.cand16[node - 1]
                                         : e->intra.cand8[node - 5];

  /* quantization group and quantizer QP */
  if ((x0 & (e->qg_size - 1)) == 0 && (y0 & (e->qg_size - 1)) == 0) {
    e->qg_pred = qp_pred(e, x0, y0);
    e->qg_delta_coded = 0;
    e->qg_qp = e->qg_pred;
  }
  int target = e->rc.qg_qp[zindex8(rx & -e->qg_size, ry & -e->qg_size)] + e->press;
  if (target > 51) target = 51;
  int qp = clip3(e->qg_pred - (26 + off / 2), e->qg_pred + 25 + off / 2, target);
  int q = qp + off;
  long long lambda = e->rc.md_lambda;
  int azb_skip = 0;
  e->bin_used += e->slice_p ? CU_CYCLES_P : CU_CYCLES_I;

  e->cu_no_residual = 0;
  e->cu_kept = 0;
  int nxn_bit = intra_only && n == 8 && e->intra.nxn[node - 5];
  if (intra_only && frame_guard_forces(e, 6LL * (nxn_bit ? 28 : 10) + guard_intra_cbf(), cus_after)) {
    code_forced(e, cu, x0, y0, qp, cus_after, NULL, -1);
  } else if (intra_only) {
    cu->pred = PRED_INTRA;
    cu->part = (n == 8 && e->intra.nxn[node - 5] && cu->guard_level == 0) ? PART_NxN : PART_2Nx2N;
    int cand4[4][3];
    if (cu->part == PART_NxN)
      for (int p = 0; p < 4; p++) memcpy(cand4[p], e->intra.cand4[zindex4(rx + (p & 1) * 4, ry + (p >> 1) * 4)], sizeof(cand4[p]));
    final_intra(e, cu, x0, y0, qp, cus_after, cand, (const int(*)[3])cand4);
  } else {
    int pred[32 * 32], resid[32 * 32];
    int16_t levels[32 * 32];
    tq_stat_t st;
    mv_t list[MAX_MERGE];
    unsigned long long j_best = 0;
    int choice = -1, m_best = -1, intra_mode = -1, level = cu->guard_level;
    int rate[4] = {0, 0, 0, 0};

    /* skip candidates */
    pu_lists_t skip_lists;
    build_lists(e, x0, y0, n, x0, y0, n, n, PART_2Nx2N, 0, &skip_lists);
    memcpy(list, skip_lists.merge, sizeof(list));
    long satd_best = 0, cost_best = -1;
    for (int m = 0; m < MAX_MERGE; m++) {
      if (m == skip_lists.merge_block || !luma_in_window(e, x0, y0, n, n, list[m])) continue;
      inter_predict(e, 0, x0, y0, n, n, list[m], pred);
      long satd = satd_block(e, x0, y0, n, n, pred);
      long cost = satd + bitcost(e, index_bits(m));
      if (cost_best < 0 || cost < cost_best) {
        cost_best = cost;
        satd_best = satd;
        m_best = m;
      }
    }

    int early_skip = 0;
    if (m_best >= 0) {
      if (satd_best < (long)azb_threshold(q) * (n / 8) * (n / 8)) {
        early_skip = 1;
        azb_skip = 1;
      } else if (level < 6) {
        inter_predict(e, 0, x0, y0, n, n, list[m_best], pred);
        long long d_skip = 0;
        for (int j = 0; j < n; j++)
          for (int i = 0; i < n; i++) {
            int d = src_at(e, 0, x0 + i, y0 + j) - pred[j * n + i];
            resid[j * n + i] = d;
            d_skip += (long long)d * d;
          }
        tq_forward(e, resid, cu->log2_size, 0, q, 0, levels, &st);
        if (!st.cbf || st.pzb) {
          early_skip = 1;
        } else {
          rate[CHOICE_MERGE] = 3 + 1 + 1 + index_bits(m_best) + tu_rate(&st);
          j_best = ((unsigned long long)d_skip << 6) + lambda * (1 + index_bits(m_best));
          choice = CHOICE_SKIP;
          unsigned long long j_merge = ((unsigned long long)st.dist << 6) + lambda * rate[CHOICE_MERGE];
          if (j_merge < j_best) {
            j_best = j_merge;
            choice = CHOICE_MERGE;
          }
        }
      }
    }

    if (m_best >= 0) rate[CHOICE_SKIP] = 1 + index_bits(m_best);
    cu_t inter = *cu;
    if (!early_skip) {
      /* searched vectors */
      int usable = 1, pu_bits = 0;
      inter.pred = PRED_INTER;
      inter.part = e->ime.part[node];
      for (int p = 0; p < num_parts(inter.part); p++) {
        int px, py, pw, ph;
        pu_lists_t lists;
        part_geometry(inter.part, n, p, &px, &py, &pw, &ph);
        build_lists(e, x0, y0, n, x0 + px, y0 + py, pw, ph, inter.part, p, &lists);
        mv_t mv = refine_pu(e, x0 + px, y0 + py, pw, ph, e->ime.pu_mv[node][p], &lists, cu->guard_level);
        int m, f;
        inter.mv[p] = mv;
        pu_bits += pu_rate(&lists, mv, &m, &f);
        if (m >= 0) {
          inter.merge_flag[p] = 1;
          inter.merge_idx[p] = m;
        } else {
          inter.mvp_flag[p] = f;
          inter.mvd[p].x = mv.x - lists.amvp[f].x;
          inter.mvd[p].y = mv.y - lists.amvp[f].y;
        }
        if (!luma_in_window(e, x0 + px, y0 + py, pw, ph, mv)) usable = 0;
        store_pu(e, x0 + px, y0 + py, pw, ph, mv);
      }
      if (usable && level >= 6) {
        /* decided without costs: the searched vectors whenever they are usable */
        rate[CHOICE_INTER] = 3 + part_bits(inter.part, n, e->cfg->amp) + pu_bits;
        choice = CHOICE_INTER;
      } else if (usable) {
        int pred_y[32 * 32], block_pred[32 * 32];
        predict_inter(e, &inter, x0, y0, pred_y, NULL, NULL);
        int split = inter.part != PART_2Nx2N;
        int tlog2 = split ? cu->log2_size - 1 : cu->log2_size, tn = 1 << tlog2;
        long long dist = 0;
        int r_coef = 0;
        for (int t = 0; t < (split ? 4 : 1); t++) {
          int tx = (t & 1) * tn, ty = (t >> 1) * tn;
          sub_block(pred_y, n, tx, ty, tn, block_pred);
          for (int j = 0; j < tn; j++)
            for (int i = 0; i < tn; i++) resid[j * tn + i] = src_at(e, 0, x0 + tx + i, y0 + ty + j) - block_pred[j * tn + i];
          tq_forward(e, resid, tlog2, 0, q, 0, levels, &st);
          dist += st.dist;
          r_coef += tu_rate(&st);
        }
        rate[CHOICE_INTER] = 3 + part_bits(inter.part, n, e->cfg->amp) + pu_bits + r_coef;
        unsigned long long j_inter = ((unsigned long long)dist << 6) + lambda * rate[CHOICE_INTER];
        if (choice < 0 || j_inter < j_best) {
          j_best = j_inter;
          choice = CHOICE_INTER;
        }
      }

      /* intra 2Nx2N, and at levels 5 and 6 the fallbacks without an intra check */
      if (level < 5) {
        intra_mode = refine_intra(e, x0, y0, cu->log2_size, cand, level);
        intra_predict(e, 0, x0, y0, cu->log2_size, intra_mode, pred);
        for (int j = 0; j < n; j++)
          for (int i = 0; i < n; i++) resid[j * n + i] = src_at(e, 0, x0 + i, y0 + j) - pred[j * n + i];
        tq_forward(e, resid, cu->log2_size, 0, q, 1, levels, &st);
        rate[CHOICE_INTRA] = 2 + (n == 8) + mode_bits(e, x0, y0, intra_mode) + 1 + tu_rate(&st);
        unsigned long long j_intra = ((unsigned long long)st.dist << 6) + lambda * rate[CHOICE_INTRA];
        if (choice < 0 || j_intra < j_best) {
          j_best = j_intra;
          choice = CHOICE_INTRA;
        }
      } else if (choice < 0 && m_best >= 0) {
        choice = CHOICE_SKIP;
      } else if (choice < 0) {
        intra_mode = cand[0];
        rate[CHOICE_INTRA] = 2 + (n == 8) + mode_bits(e, x0, y0, intra_mode) + 1;
        choice = CHOICE_INTRA;
      }
    } else {
      choice = CHOICE_SKIP;
    }

    /* frame-bit guard on the choice, with the cbf flags that an intra CU always codes */
    long long bound = 6LL * rate[choice] + (choice == CHOICE_INTRA ? guard_intra_cbf() : 0);
    int forced = frame_guard_forces(e, bound, cus_after);
    if (forced) {
      code_forced(e, cu, x0, y0, qp, cus_after, &skip_lists, early_skip ? m_best : -1);
    } else if (choice == CHOICE_INTRA) {
      cu->luma_mode[0] = intra_mode;
      cu->pred = PRED_INTRA;
      cu->part = PART_2Nx2N;
      final_intra(e, cu, x0, y0, qp, cus_after, NULL, NULL);
    } else if (choice == CHOICE_INTER) {
      int log2 = cu->log2_size, x8 = cu->x8, y8 = cu->y8;
      *cu = inter;
      cu->log2_size = log2;
      cu->x8 = x8;
      cu->y8 = y8;
      final_inter(e, cu, x0, y0, qp, cus_after);
    } else {
      cu->pred = choice == CHOICE_SKIP ? PRED_SKIP : PRED_INTER;
      cu->part = PART_2Nx2N;
      cu->merge_flag[0] = 1;
      cu->merge_idx[0] = m_best;
      cu->mv[0] = list[m_best];
      final_inter(e, cu, x0, y0, qp, cus_after);
    }
  }
  e->cu_no_residual = 0;

  /* QP delta and QpY */
  int any = cu_any_cbf(cu);
  if (any && !e->qg_delta_coded) {
    cu->qpd_coded = 1;
    cu->qp_delta = qp - e->qg_pred;
    e->qg_delta_coded = 1;
    e->qg_qp = qp;
  }
  cu->qp_y = e->qg_delta_coded ? e->qg_qp : e->qg_pred;
  e->qp_prev = cu->qp_y;
  cu_mark(e, cu);
  return azb_skip;
}

/* Cycle guard charges by log2 size 3, 4, 5 */
enum { CTU_CHARGE = 120, CU_BASE = 12, LISTS = 6, SNAP = 1, LOOP4 = 49, FINAL_NXN = 25, S2_BUDGET = 2850 };
enum { TOP_LEVEL = 6 };
static const int skip_charge[3] = {59, 74, 163};
static const int merge_res_charge[3] = {29, 36, 71};
static const int inter_res_charge[3] = {40, 55, 100};
static const int cand3_charge[3] = {24, 50, 160};
static const int cand1_charge[3] = {12, 24, 60};
static const int intra_res_charge[3] = {20, 35, 70};
static const int final_charge[3] = {73, 131, 301};
static const int final_skip_charge[3] = {25, 33, 101};

static int refine_charge(int w, int h) {
  int columns = w <= 16 ? 1 : 2, groups = h == 4 ? 3 : 4;
  return 9 * ((w + 7) / 8) * ((h + 7) / 8) + columns * (1 + groups) + 29;
}

/* Worst charge of a CU at a guard level */
static int cu_charge(enc_t *e, int node, int log2, int level) {
  int s = log2 - 3;
  int intra_only = !e->slice_p || e->info.in_band;
  if (intra_only) {
    if (log2 == 3 && e->intra.nxn[node - 5] && level == 0) return CU_BASE + 4 * LOOP4 + FINAL_NXN;
    return CU_BASE + (level < 2) * cand3_charge[s] + final_charge[s];
  }
  int part = e->ime.part[node], n = 1 << log2;
  int w = CU_BASE + skip_charge[s] + final_charge[s] +
          (level < 6) * (merge_res_charge[s] + inter_res_charge[s]) +
          (level < 5) * (intra_res_charge[s] + (level < 2 ? cand3_charge[s] : cand1_charge[s]));
  for (int p = 0; p < num_parts(part); p++) {
    int px, py, pw, ph;
    part_geometry(part, n, p, &px, &py, &pw, &ph);
    w += LISTS + (level >= 4) * SNAP + ((level < 4) + (level < 3)) * refine_charge(pw, ph);
  }
  return w;
}

/* CU list of a split in z-order, nodes crossing the picture edge split, nodes outside left out */
static int cu_list(enc_t *e, int split32, const int *split16, int *nodes) {
  ctu_t *t = &e->ctu;
  int x0 = e->ctu_x * CTU_SIZE, y0 = e->ctu_y * CTU_SIZE, count = 0;
  t->split32 = split32 || x0 + 32 > e->src.width || y0 + 32 > e->src.height;
  for (int i = 0; i < 4; i++) {
    int x = x0 + (i & 1) * 16, y = y0 + (i >> 1) * 16;
    t->split16[i] = 0;
    if (!t->split32 || !in_picture(e, x, y)) continue;
    t->split16[i] = split16[i] || x + 16 > e->src.width || y + 16 > e->src.height;
  }
  if (!t->split32) {
    nodes[count++] = 0;
  } else {
    for (int i = 0; i < 4; i++) {
      int x = x0 + (i & 1) * 16, y = y0 + (i >> 1) * 16;
      if (!in_picture(e, x, y)) continue;
      if (!t->split16[i]) {
        nodes[count++] = 1 + i;
        continue;
      }
      for (int k = 0; k < 4; k++) {
        int cx = x + (k & 1) * 8, cy = y + (k >> 1) * 8;
        if (in_picture(e, cx, cy)) nodes[count++] = 5 + 4 * i + k;
      }
    }
  }
  return count;
}

void md_ctu(enc_t *e) {
  ctu_t *t = &e->ctu;
  int intra_only = !e->slice_p || e->info.in_band;
  static const int no_split16[4] = {0, 0, 0, 0};
  int nodes[16];
  int count = cu_list(e, intra_only ? e->intra.split32 : e->ime.split32,
                      intra_only ? e->intra.split16 : e->ime.split16, nodes);
  t->num_cu = count;
  e->bin_used = 0;
  e->ctu_drops = 0;
  e->press = e->pressure[e->slice_p];

  /* frame-bit guard: the bounds of the three CTUs before, and the start check */
  int n = e->ctu_idx;
  long long fixed = guard_split() + guard_end(e, n) + guard_header(e, n);
  e->bit_flight = 0;
  for (int m = n - 3; m < n; m++)
    if (m >= 0) e->bit_flight += e->rcs.bound[m];
  e->bit_base = guard_sao_max(e) + fixed;
  e->bit_used = 0;
  e->bit_forced = 0;
  int whole = e->bit_flight + guard_sao_off(e) + fixed + (long long)count * guard_forced_cu(e, 8) >
              e->rc.bit_allow;

  /* a CTU forced whole is coded in the split that HEVC infers, every CU forced */
  if (whole) {
    e->rcs.reserve_ctus++;
    e->bit_forced = 1;
    count = cu_list(e, 0, no_split16, nodes);
    t->num_cu = count;
  }
  int log2[16], floor_after = 0, used = CTU_CHARGE;
  e->nxn_cus = 0;
  for (int i = 0; i < count; i++) {
    int nx, ny, size;
    node_geometry(nodes[i], &nx, &ny, &size);
    log2[i] = size == 32 ? 5 : size == 16 ? 4 : 3;
    floor_after += cu_charge(e, nodes[i], log2[i], TOP_LEVEL);
    e->nxn_cus += intra_only && log2[i] == 3 && e->intra.nxn[nodes[i] - 5];
  }
  for (int i = 0; i < count; i++) {
    int nx, ny, size, level;
    node_geometry(nodes[i], &nx, &ny, &size);
    floor_after -= cu_charge(e, nodes[i], log2[i], TOP_LEVEL);
    for (level = 0; level < TOP_LEVEL; level++)
      if (used + cu_charge(e, nodes[i], log2[i], level) + floor_after <= S2_BUDGET) break;
    cu_t *cu = &t->cu[i];
    memset(cu, 0, sizeof(*cu));
    cu->x8 = nx / 8;
    cu->y8 = ny / 8;
    cu->log2_size = log2[i];
    cu->guard_level = level;
    if (md_cu(e, cu, nodes[i], count - 1 - i))
      used += CU_BASE + skip_charge[log2[i] - 3] + final_skip_charge[log2[i] - 3];
    else
      used += cu_charge(e, nodes[i], log2[i], level);
  }
  e->rcs.forced_ctus += e->bit_forced;
  e->rcs.bound[n] = whole ? guard_forced_ctu(e, n)
                          : e->bit_used + fixed + (e->bit_forced ? guard_sao_off(e) : guard_sao_max(e));
  e->s2_charge = used;

  /* bin pressure of the picture type, eased when the blocks took at most half the room */
  int cus = (e->slice_p ? CU_CYCLES_P : CU_CYCLES_I) * t->num_cu;
  if (e->ctu_drops)
    e->pressure[e->slice_p] = e->press < 12 ? e->press + 1 : 12;
  else if (e->press > 0 &&
           2 * (e->bin_used - cus) <= BIN_BUDGET - bin_reserve(e) - cus)
    e->pressure[e->slice_p] = e->press - 1;
}
