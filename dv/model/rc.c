/* Stage S1 rate control: CTU QP, quantizer targets, lambdas and the frame-bit allowance */
#include <stdlib.h>
#include <string.h>

#include "alr_model.h"

/* Lambdas by q = QP + QpBdOffsetY */
static const int md_lambda_table[64] = {
    2,      3,      4,      5,      6,      7,      9,      11,     14,     18,     23,
    29,     36,     46,     58,     73,     92,     116,    146,    184,    232,    292,
    368,    463,    584,    735,    927,    1167,   1471,   1853,   2335,   2942,   3706,
    4669,   5883,   7412,   9339,   11766,  14825,  18678,  23533,  29649,  37356,  47065,
    59298,  74711,  94130,  118596, 149422, 188260, 237193, 298844, 376520, 474386, 597688,
    753040, 948771, 1195377, 1506080, 1897542, 2390753, 3012160, 3795084, 4781507};

static const int ime_lambda_table[64] = {
    3,   3,   4,   4,   5,   5,   6,   6,   8,   9,    10,   10,   12,   12,   16,   17,
    20,  20,  24,  24,  32,  34,  40,  40,  48,  48,   64,   68,   80,   80,   96,   96,
    128, 136, 160, 160, 192, 192, 256, 272, 320, 320,  384,  384,  512,  544,  640,  640,
    768, 768, 1024, 1088, 1280, 1280, 1536, 1536, 2048, 2176, 2560, 2560, 3072, 3072, 4096, 4352};

int md_lambda_of(int q) { return md_lambda_table[clip3(0, 63, q)]; }

static long long clip_low_wins(long long x, long long lo, long long hi) {
  x = x < hi ? x : hi;
  return x > lo ? x : lo;
}

static int legal(enc_t *e, long long qp) {
  const config_t *c = e->cfg;
  return (int)clip_low_wins(clip_low_wins(qp, c->min_qp, c->max_qp), -e->qp_bd_offset, 51);
}

/* Steps of unit u that x has reached, at most j */
static int level(long long x, long long u, int j) {
  int l = 0;
  for (int k = 1; k <= j; k++) l += x >= k * u;
  return l;
}

static int msb(long v) {
  int m = 0;
  while (v >> (m + 1)) m++;
  return m;
}

static int ctu_count(enc_t *e) { return e->ctu_cols * e->ctu_rows; }

void rc_frame_start(enc_t *e) {
  rc_state_t *r = &e->rcs;
  const config_t *c = e->cfg;
  if (e->idr || c->rc_mode == RC_FIXED) {
    r->qf = c->qp;
    r->v0 = 0;
  } else {
    r->v0 = r->v0_next;
  }
  r->detect = !e->idr && c->rc_mode != RC_FIXED && r->have_previous;
  r->changed = 0;
  r->cut = 0;
  r->forced_ctus = 0;
  r->reserve_ctus = 0;
  memset(r->bits, 0, sizeof(long long) * ctu_count(e));
  memset(r->bound, 0, sizeof(long long) * ctu_count(e));
}

void rc_frame_close(enc_t *e) {
  rc_state_t *r = &e->rcs;
  const config_t *c = e->cfg;
  static const int frame_step[9] = {-3, -1, 0, 1, 2, 3, 4, 5, 6};
  static const int eighths[8] = {4, 6, 9, 11, 16, 24, 32, 48};
  long long total = 0, f = c->rc_frame_bits;
  for (int n = 0; n < ctu_count(e); n++) total += r->bits[n];
  long long v1 = clip_low_wins(r->v0 + total - (c->rc_ctu_bits & 0xFFFFFF) * ctu_count(e), 0,
                               0xFFFFFFFFLL);
  r->v1 = v1;
  r->have_previous = 1;
  if (c->rc_mode == RC_FIXED) {
    r->v0_next = 0;
    return;
  }

  /* frame step from the bits against the next picture's aim */
  long long aim = f - (c->rc_mode == RC_CBR ? v1 >> 1 : v1 >> 3);
  int ratio = 8;
  if (aim > 0 && 2 * r->forced_ctus < ctu_count(e)) {
    ratio = 0;
    for (int k = 0; k < 8; k++) ratio += 8 * total >= eighths[k] * aim;
  }
  r->qf = legal(e, r->qf + frame_step[ratio]);
  r->v0_next = e->idr ? 0 : v1;
}

/* Activity of the 8x8 blocks on the padded source, in z-order */
static void block_activity(enc_t *e, long act[16]) {
  int x0 = e->ctu_x * CTU_SIZE, y0 = e->ctu_y * CTU_SIZE;
  int w = e->src.width, h = e->src.height, stride = e->src.stride[0];
  const uint16_t *s = e->src.plane[0];
#define SRC(x, y) ((int)s[clip3(0, h - 1, (y)) * stride + clip3(0, w - 1, (x))])
  for (int b = 0; b < 16; b++) {
    int bx = x0 + (b >> 2 & 1) * 16 + (b & 1) * 8, by = y0 + (b >> 3) * 16 + (b >> 1 & 1) * 8;
    long sum = 0;
    for (int y = 0; y < 8; y++)
      for (int x = 0; x < 8; x++) {
        if (x < 7) sum += abs(SRC(bx + x + 1, by + y) - SRC(bx + x, by + y));
        if (y < 7) sum += abs(SRC(bx + x, by + y + 1) - SRC(bx + x, by + y));
      }
    act[b] = sum >> (e->bit_depth - 8);
  }
#undef SRC
}

/* Fixed terms of the frame-bit guard, in bits */
enum { GUARD_SPLIT = 30, GUARD_INTRA_CBF = 36, GUARD_RES_EXTRA = 124, GUARD_SAO_OFF = 24 };

int guard_sao_max(const enc_t *e) {
  if (!e->cfg->sao) return 0;
  return e->bit_depth > 8 ? 425 : 137;
}

int guard_sao_off(const enc_t *e) { return e->cfg->sao ? GUARD_SAO_OFF : 0; }

int guard_split(void) { return GUARD_SPLIT; }

int guard_intra_cbf(void) { return GUARD_INTRA_CBF; }

int guard_res_extra(void) { return GUARD_RES_EXTRA; }

/* A forced CU of size s, the larger of skip and DC intra */
int guard_forced_cu(const enc_t *e, int size) {
  return (e->slice_p ? 47 : 35) + (size == 8 ? 6 : 0);
}

int guard_end(const enc_t *e, int n) { return n % e->ctu_cols == e->ctu_cols - 1 ? 16 : 1; }

int guard_header(const enc_t *e, int n) {
  if (n % e->ctu_cols) return 0;
  if (n >= e->ctu_cols) return 64;
  return e->idr ? 800 : 96;
}

/* Split flags and CUs of the split that HEVC infers for a w x h part of a CTU at a node of the
   given size */
static long long forced_split_bits(const enc_t *e, int w, int h, int size) {
  if (w <= 0 || h <= 0) return 0;
  if (w >= size && h >= size) return 6 * (size > 8) + guard_forced_cu(e, size);
  int half = size / 2;
  return forced_split_bits(e, w, h, half) + forced_split_bits(e, w - half, h, half) +
         forced_split_bits(e, w, h - half, half) + forced_split_bits(e, w - half, h - half, half);
}

/* Forced form of CTU n: the inferred split with every CU forced, SAO off, its end and header */
long long guard_forced_ctu(const enc_t *e, int n) {
  int x = n % e->ctu_cols, y = n / e->ctu_cols;
  int w = e->src.width - CTU_SIZE * x, h = e->src.height - CTU_SIZE * y;
  w = w < CTU_SIZE ? w : CTU_SIZE;
  h = h < CTU_SIZE ? h : CTU_SIZE;
  return forced_split_bits(e, w, h, CTU_SIZE) + guard_sao_off(e) + guard_end(e, n) +
         guard_header(e, n);
}

void rc_ctu(enc_t *e) {
  rc_state_t *r = &e->rcs;
  const config_t *c = e->cfg;
  static const int cbr_step[9] = {-1, 0, 0, 1, 2, 3, 4, 5, 6};
  static const int vbr_step[5] = {0, 1, 2, 3, 5};
  int n = e->ctu_idx, total = ctu_count(e);
  long long f = c->rc_frame_bits, ctu_bits = c->rc_ctu_bits & 0xFFFFFF, peak = c->rc_peak_bits;
  long long spent = 0;
  for (int m = 0; m <= n - 4; m++) spent += r->bits[m];

  /* scene cut from the CTUs before this one */
  if (r->detect && n > 0 && r->changed >= 2 && 4 * r->changed >= 3 * n) r->cut = 1;

  /* rate-control QP */
  int q;
  if (c->rc_mode == RC_FIXED) {
    q = c->qp;
  } else {
    long long over = spent - ctu_bits * (n - 3 > 0 ? n - 3 : 0);
    long long target;
    if (c->rc_mode == RC_CBR) {
      target = r->qf + cbr_step[level(over + 2 * (f >> 3), f >> 3, 8)];
    } else {
      long long headroom = peak > f ? (peak - f) >> 2 : 0;
      target = r->qf + vbr_step[level(over, headroom, 4)];
    }
    if (r->cut) target += 6;
    if (n == 0) {
      q = legal(e, target);
    } else {
      int step = e->ctu_x == 0 ? 2 : 1;
      long long hi = r->cut ? 51 : r->q_prev + step;
      q = legal(e, clip_low_wins(target, r->q_prev - step, hi));
    }
  }
  r->q_prev = q;

  /* ROI and adaptive offsets, and the activity table */
  int roi = e->roi_map ? e->roi_map[n] : 0;
  long act[16], m16[4], m32 = 0;
  block_activity(e, act);
  for (int i = 0; i < 4; i++) {
    m16[i] = (act[4 * i] + act[4 * i + 1] + act[4 * i + 2] + act[4 * i + 3]) >> 2;
    m32 += act[4 * i] + act[4 * i + 1] + act[4 * i + 2] + act[4 * i + 3];
  }
  m32 >>= 4;
  for (int b = 0; b < 16; b++) {
    long mean = c->qg_depth == 0 ? m32 : c->qg_depth == 1 ? m16[b >> 2] : act[b];
    int aq = c->aq ? clip3(-3, 3, msb(mean) - 8) : 0;
    e->rc.qg_qp[b] = legal(e, (long long)q + roi + aq);
  }
  long previous = r->m32[n];
  r->m32[n] = m32;
  if (r->detect && (m32 >= 2 * previous + 64 || previous >= 2 * m32 + 64)) r->changed++;

  e->rc.ctu_qp = legal(e, (long long)q + roi);
  e->rc.md_lambda = md_lambda_table[e->rc.ctu_qp + e->qp_bd_offset];
  e->rc.ime_lambda = ime_lambda_table[e->rc.ctu_qp + e->qp_bd_offset];

  /* frame-bit allowance: the cap less the bits known in S1 and the forced form of every later CTU */
  if (c->rc_mode == RC_FIXED || e->first_picture) {
    r->allow[n] = 0xFFFFFFFFLL;
  } else {
    long long cap = peak;
    if (c->rc_mode == RC_CBR) {
      long long room = f + ctu_bits * total - r->v0;
      cap = f + (f >> 2) < room ? f + (f >> 2) : room;
    }
    long long allow = cap - spent;
    for (int m = n + 1; m < total; m++) allow -= guard_forced_ctu(e, m);
    r->allow[n] = allow < 0 ? 0 : allow < 0xFFFFFFFFLL ? allow : 0xFFFFFFFFLL;
  }
  e->rc.bit_allow = r->allow[n];
}
