/* Bit-serial reference model of the alr_cabac byte stream, from HEVC and the entropy spec */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* The simulator may build this file as C++, and the imports are C calls */
#ifdef __cplusplus
extern "C" {
#endif

/* Fields of the arrays the testbench passes in */
enum { CFG_WIDTH, CFG_HEIGHT, CFG_MAIN10, CFG_IDR, CFG_PSLICE, CFG_POC, CFG_QP, CFG_SAO,
       CFG_DBK, CFG_AMP, CFG_TMVP, CFG_QG_DEPTH, CFG_CONF_RIGHT, CFG_CONF_BOTTOM, CFG_N };
enum { CTU_X, CTU_Y, CTU_NUM_CU, CTU_N };
enum { CU_X8, CU_Y8, CU_LOG2, CU_PRED, CU_PART, CU_MERGE0, CU_MERGE1, CU_MIDX0, CU_MIDX1,
       CU_MVP0, CU_MVP1, CU_MVDX0, CU_MVDY0, CU_MVDX1, CU_MVDY1, CU_PREV0, CU_MPM0 = 19,
       CU_REM0 = 23, CU_LMODE0 = 27, CU_CPRED = 31, CU_CMODE, CU_RQT, CU_CBFL0, CU_CBFCB = 38,
       CU_CBFCR, CU_DQP_CODED, CU_DQP, CU_N = 48 };
/* CU_CBFCB and CU_CBFCR hold the record's four chroma cbf entries, entry b in bit b */
enum { PRED_SKIP, PRED_INTER, PRED_INTRA };
enum { PART_2Nx2N, PART_2NxN, PART_Nx2N, PART_NxN, PART_2NxnU, PART_2NxnD, PART_nLx2N,
       PART_nRx2N };

/* Tables of the standard */
static const uint8_t range_lps[64][4] = {
    {128, 176, 208, 240}, {128, 167, 197, 227}, {128, 158, 187, 216}, {123, 150, 178, 205},
    {116, 142, 169, 195}, {111, 135, 160, 185}, {105, 128, 152, 175}, {100, 122, 144, 166},
    {95, 116, 137, 158},  {90, 110, 130, 150},  {85, 104, 123, 142},  {81, 99, 117, 135},
    {77, 94, 111, 128},   {73, 89, 105, 122},   {69, 85, 100, 116},   {66, 80, 95, 110},
    {62, 76, 90, 104},    {59, 72, 86, 99},     {56, 69, 81, 94},     {53, 65, 77, 89},
    {51, 62, 73, 85},     {48, 59, 69, 80},     {46, 56, 66, 76},     {43, 53, 63, 72},
    {41, 50, 59, 69},     {39, 48, 56, 65},     {37, 45, 54, 62},     {35, 43, 51, 59},
    {33, 41, 48, 56},     {32, 39, 46, 53},     {30, 37, 43, 50},     {29, 35, 41, 48},
    {27, 33, 39, 45},     {26, 31, 37, 43},     {24, 30, 35, 41},     {23, 28, 33, 39},
    {22, 27, 32, 37},     {21, 26, 30, 35},     {20, 24, 29, 33},     {19, 23, 27, 31},
    {18, 22, 26, 30},     {17, 21, 25, 28},     {16, 20, 23, 27},     {15, 19, 22, 25},
    {14, 18, 21, 24},     {14, 17, 20, 23},     {13, 16, 19, 22},     {12, 15, 18, 21},
    {12, 14, 17, 20},     {11, 14, 16, 19},     {11, 13, 15, 18},     {10, 12, 15, 17},
    {10, 12, 14, 16},     {9, 11, 13, 15},      {9, 11, 12, 14},      {8, 10, 12, 14},
    {8, 9, 11, 13},       {7, 9, 11, 12},       {7, 9, 10, 12},       {7, 8, 10, 11},
    {6, 8, 9, 11},        {6, 7, 9, 10},        {6, 7, 8, 9},         {2, 2, 2, 2}};
static const uint8_t trans_lps[64] = {
    0,  0,  1,  2,  2,  4,  4,  5,  6,  7,  8,  9,  9,  11, 11, 12, 13, 13, 15, 15, 16, 16,
    18, 18, 19, 19, 21, 21, 22, 22, 23, 24, 24, 25, 26, 26, 27, 27, 28, 29, 29, 30, 30, 30,
    31, 32, 32, 33, 33, 33, 34, 34, 35, 35, 35, 36, 36, 36, 37, 37, 37, 38, 38, 63};

/* Context variables by syntax element; init[type][i] follows each element's table */
typedef struct { uint8_t state, mps; } ctx_t;
typedef struct {
  ctx_t sao_merge, sao_type, split[3], skip[3], pred_mode, part[4], prev_intra, chroma,
      merge_flag, merge_idx, mvd_g0, mvd_g1, mvp, rqt, cbf_luma[2], cbf_chroma[2], dqp[2],
      last_x[18], last_y[18], csbf[4], sig[42], gt1[24], gt2[6];
} ctx_set_t;

static const uint8_t init_sig[2][42] = {
    {111, 111, 125, 110, 110, 94,  124, 108, 124, 107, 125, 141, 179, 153,
     125, 107, 125, 141, 179, 153, 125, 107, 125, 141, 179, 153, 125, 140,
     139, 182, 182, 152, 136, 152, 136, 153, 136, 139, 111, 136, 139, 111},
    {155, 154, 139, 153, 139, 123, 123, 63,  153, 166, 183, 140, 136, 153,
     154, 166, 183, 140, 136, 153, 154, 166, 183, 140, 136, 153, 154, 170,
     153, 123, 123, 107, 121, 107, 121, 167, 151, 183, 140, 151, 183, 140}};
static const uint8_t init_gt1[2][24] = {
    {140, 92, 137, 138, 140, 152, 138, 139, 153, 74, 149, 92,
     139, 107, 122, 152, 140, 179, 166, 182, 140, 227, 122, 197},
    {154, 196, 196, 167, 154, 152, 167, 182, 182, 134, 149, 136,
     153, 121, 136, 137, 169, 194, 166, 167, 154, 167, 137, 182}};
static const uint8_t init_gt2[2][6] = {{138, 153, 136, 167, 152, 152},
                                       {107, 167, 91, 122, 107, 167}};
static const uint8_t init_last[2][18] = {
    {110, 110, 124, 125, 140, 153, 125, 127, 140, 109, 111, 143, 127, 111, 79, 108, 123, 63},
    {125, 110, 94, 110, 95, 79, 125, 111, 110, 78, 110, 111, 111, 95, 94, 108, 123, 108}};
static const uint8_t init_csbf[2][4] = {{91, 171, 134, 141}, {121, 140, 61, 154}};

static void ctx_init(ctx_t *c, int value, int qp) {
  int m = (value >> 4) * 5 - 45, n = ((value & 15) << 3) - 16;
  int q = qp < 0 ? 0 : qp > 51 ? 51 : qp;
  int pre = ((m * q) >> 4) + n;
  pre = pre < 1 ? 1 : pre > 126 ? 126 : pre;
  c->mps = pre > 63;
  c->state = c->mps ? pre - 64 : 63 - pre;
}

static void ctx_init_all(ctx_set_t *s, int p, int qp) {
  int i;
  ctx_init(&s->sao_merge, 153, qp);
  ctx_init(&s->sao_type, p ? 185 : 200, qp);
  for (i = 0; i < 3; i++) {
    static const uint8_t sp[2][3] = {{139, 141, 157}, {107, 139, 126}};
    static const uint8_t sk[3] = {197, 185, 201};
    ctx_init(&s->split[i], sp[p][i], qp);
    ctx_init(&s->skip[i], p ? sk[i] : 154, qp);
  }
  ctx_init(&s->pred_mode, p ? 149 : 154, qp);
  for (i = 0; i < 4; i++) {
    static const uint8_t pm[2][4] = {{184, 154, 154, 154}, {154, 139, 154, 154}};
    ctx_init(&s->part[i], pm[p][i], qp);
  }
  ctx_init(&s->prev_intra, p ? 154 : 184, qp);
  ctx_init(&s->chroma, p ? 152 : 63, qp);
  ctx_init(&s->merge_flag, p ? 110 : 154, qp);
  ctx_init(&s->merge_idx, p ? 122 : 154, qp);
  ctx_init(&s->mvd_g0, p ? 140 : 154, qp);
  ctx_init(&s->mvd_g1, p ? 198 : 154, qp);
  ctx_init(&s->mvp, p ? 168 : 154, qp);
  ctx_init(&s->rqt, p ? 79 : 154, qp);
  ctx_init(&s->cbf_luma[0], p ? 153 : 111, qp);
  ctx_init(&s->cbf_luma[1], p ? 111 : 141, qp);
  ctx_init(&s->cbf_chroma[0], p ? 149 : 94, qp);
  ctx_init(&s->cbf_chroma[1], p ? 107 : 138, qp);
  ctx_init(&s->dqp[0], 154, qp);
  ctx_init(&s->dqp[1], 154, qp);
  for (i = 0; i < 18; i++) {
    ctx_init(&s->last_x[i], init_last[p][i], qp);
    ctx_init(&s->last_y[i], init_last[p][i], qp);
  }
  for (i = 0; i < 4; i++) ctx_init(&s->csbf[i], init_csbf[p][i], qp);
  for (i = 0; i < 42; i++) ctx_init(&s->sig[i], init_sig[p][i], qp);
  for (i = 0; i < 24; i++) ctx_init(&s->gt1[i], init_gt1[p][i], qp);
  for (i = 0; i < 6; i++) ctx_init(&s->gt2[i], init_gt2[p][i], qp);
}

/* RBSP bit writer */
typedef struct {
  uint8_t *buf;
  size_t cap, bits;
} bits_t;

static void put_bit(bits_t *b, int v) {
  if ((b->bits >> 3) >= b->cap) {
    b->cap = b->cap ? 2 * b->cap : 4096;
    b->buf = (uint8_t *)realloc(b->buf, b->cap);
  }
  if ((b->bits & 7) == 0) b->buf[b->bits >> 3] = 0;
  if (v) b->buf[b->bits >> 3] |= (uint8_t)(0x80 >> (b->bits & 7));
  b->bits++;
}
static void put_bits(bits_t *b, uint64_t v, int n) {
  for (int i = n - 1; i >= 0; i--) put_bit(b, (int)((v >> i) & 1));
}
static void put_ue(bits_t *b, uint32_t v) {
  int lz = 0;
  while (((uint64_t)v + 1) >> (lz + 1)) lz++;
  put_bits(b, 0, lz);
  put_bits(b, (uint64_t)v + 1, lz + 1);
}
static void put_se(bits_t *b, int v) { put_ue(b, v > 0 ? 2 * v - 1 : -2 * v); }
static void put_align_one(bits_t *b) {
  put_bit(b, 1);
  while (b->bits & 7) put_bit(b, 0);
}

/* Annex B output */
static uint8_t *stream;
static size_t stream_len, stream_cap;
static size_t nal_ends[1 << 16];
static int nal_count;

static void out_byte(uint8_t v) {
  if (stream_len == stream_cap) {
    stream_cap = stream_cap ? 2 * stream_cap : 65536;
    stream = (uint8_t *)realloc(stream, stream_cap);
  }
  stream[stream_len++] = v;
}

static size_t emit_nal(int type, const bits_t *payload) {
  int zeros = 0;
  out_byte(0);
  out_byte(0);
  out_byte(0);
  out_byte(1);
  out_byte((uint8_t)(type << 1));
  out_byte(1);
  for (size_t i = 0; i < (payload->bits >> 3); i++) {
    uint8_t v = payload->buf[i];
    if (zeros >= 2 && v <= 3) {
      out_byte(3);
      zeros = 0;
    }
    out_byte(v);
    zeros = v == 0 ? zeros + 1 : 0;
  }
  nal_ends[nal_count++] = stream_len;
  return (size_t)(6 + (payload->bits >> 3));
}

/* Picture state */
static int cfg[CFG_N];
static int ctu_cols, ctu_rows;
static ctx_set_t ctx;
static uint8_t nb_depth[136][240], nb_skip[136][240];
static long hdr_bytes;

/* Bit-serial arithmetic encoder */
static bits_t seg;
static uint32_t low, range_;
static int first_bit;
static uint32_t outstanding;
static long shifts;

static void put_out(int b) {
  if (first_bit)
    first_bit = 0;
  else
    put_bit(&seg, b);
  while (outstanding) {
    put_bit(&seg, !b);
    outstanding--;
  }
}
static void renorm(void) {
  while (range_ < 256) {
    if (low < 256)
      put_out(0);
    else if (low >= 512) {
      low -= 512;
      put_out(1);
    } else {
      low -= 256;
      outstanding++;
    }
    range_ <<= 1;
    low <<= 1;
    shifts++;
  }
}
/* Optional bin trace for debugging */
static FILE *trace;
void model_trace(int on) {
  if (on && !trace) trace = fopen("model_bins.txt", "w");
}

static void enc_bin(ctx_t *c, int bin) {
  if (trace) fprintf(trace, "R%d c%d s%d m%d\n", bin, (int)(c - (ctx_t *)&ctx), c->state, c->mps);
  uint32_t lps = range_lps[c->state][(range_ >> 6) & 3];
  range_ -= lps;
  if (bin != c->mps) {
    low += range_;
    range_ = lps;
    if (c->state == 0) c->mps = 1 - c->mps;
    c->state = trans_lps[c->state];
  } else if (c->state < 62) {
    c->state++;
  }
  renorm();
}
static void enc_bypass(int bin) {
  if (trace) fprintf(trace, "B%d\n", bin);
  low <<= 1;
  if (bin) low += range_;
  if (low >= 1024) {
    put_out(1);
    low -= 1024;
  } else if (low < 512) {
    put_out(0);
  } else {
    low -= 512;
    outstanding++;
  }
  shifts++;
}
static void enc_bypass_bits(uint32_t v, int n) {
  for (int i = n - 1; i >= 0; i--) enc_bypass((v >> i) & 1);
}
static void enc_terminate(int bin) {
  if (trace) fprintf(trace, "T%d\n", bin);
  range_ -= 2;
  if (bin) {
    low += range_;
    range_ = 2;
    renorm();
    put_out((low >> 9) & 1);
    put_bits(&seg, ((low >> 7) & 3) | 1, 2);
  } else {
    renorm();
  }
}
static void enc_start(void) {
  seg.bits = 0;
  low = 0;
  range_ = 510;
  first_bit = 1;
  outstanding = 0;
}
static void enc_eg(uint32_t v, int k) {
  while (v >= (1u << k)) {
    enc_bypass(1);
    v -= 1u << k;
    k++;
  }
  enc_bypass(0);
  enc_bypass_bits(v, k);
}

/* Standalone engine access for the coder test */
void model_arith_start(int p, int qp) {
  ctx_init_all(&ctx, p, qp);
  enc_start();
  shifts = 0;
}
void model_arith_regular(int index, int bin) {
  ctx_t *c = &ctx.sig[index % 42];
  enc_bin(c, bin);
}
void model_arith_bypass(int value, int count) { enc_bypass_bits((uint32_t)value, count); }
void model_arith_terminate(int bin) { enc_terminate(bin); }
/* The bypass bin that keeps the next output bit outstanding, or that carries */
int model_arith_pick(int carry) {
  uint32_t l0 = low << 1, l1 = (low << 1) + range_;
  if (carry) return l1 >= 1024;
  if (l1 >= 512 && l1 < 1024) return 1;
  if (l0 >= 512 && l0 < 1024) return 0;
  return l1 < 1024;
}
int model_arith_outstanding(void) { return (int)outstanding; }
int model_arith_finish(void) {
  while (seg.bits & 7) put_bit(&seg, 0);
  stream_len = 0;
  for (size_t i = 0; i < (seg.bits >> 3); i++) out_byte(seg.buf[i]);
  return (int)stream_len;
}

/* Headers */
static void put_ptl(bits_t *b) {
  put_bits(b, 0, 2);
  put_bits(b, 0, 1);
  put_bits(b, cfg[CFG_MAIN10] ? 2 : 1, 5);
  put_bits(b, cfg[CFG_MAIN10] ? 0x20000000u : 0x60000000u, 32);
  put_bits(b, 9, 4);
  put_bits(b, 0, 44);
  put_bits(b, 123, 8);
}

static void write_parameter_sets(void) {
  bits_t b = {0};
  put_bits(&b, 0, 4);
  put_bits(&b, 3, 2);
  put_bits(&b, 0, 6);
  put_bits(&b, 0, 3);
  put_bits(&b, 1, 1);
  put_bits(&b, 0xFFFF, 16);
  put_ptl(&b);
  put_bits(&b, 1, 1);
  put_ue(&b, 1);
  put_ue(&b, 0);
  put_ue(&b, 0);
  put_bits(&b, 0, 6);
  put_ue(&b, 0);
  put_bits(&b, 0, 1);
  put_bits(&b, 0, 1);
  put_align_one(&b);
  hdr_bytes += emit_nal(32, &b);

  b.bits = 0;
  int conf = cfg[CFG_CONF_RIGHT] || cfg[CFG_CONF_BOTTOM];
  put_bits(&b, 0, 4);
  put_bits(&b, 0, 3);
  put_bits(&b, 1, 1);
  put_ptl(&b);
  put_ue(&b, 0);
  put_ue(&b, 1);
  put_ue(&b, cfg[CFG_WIDTH]);
  put_ue(&b, cfg[CFG_HEIGHT]);
  put_bits(&b, conf, 1);
  if (conf) {
    put_ue(&b, 0);
    put_ue(&b, cfg[CFG_CONF_RIGHT] / 2);
    put_ue(&b, 0);
    put_ue(&b, cfg[CFG_CONF_BOTTOM] / 2);
  }
  put_ue(&b, cfg[CFG_MAIN10] ? 2 : 0);
  put_ue(&b, cfg[CFG_MAIN10] ? 2 : 0);
  put_ue(&b, 12);
  put_bits(&b, 1, 1);
  put_ue(&b, 1);
  put_ue(&b, 0);
  put_ue(&b, 0);
  put_ue(&b, 0);
  put_ue(&b, 2);
  put_ue(&b, 0);
  put_ue(&b, 3);
  put_ue(&b, 0);
  put_ue(&b, 0);
  put_bits(&b, 0, 1);
  put_bits(&b, cfg[CFG_AMP], 1);
  put_bits(&b, cfg[CFG_SAO], 1);
  put_bits(&b, 0, 1);
  put_ue(&b, 1);
  put_ue(&b, 1);
  put_ue(&b, 0);
  put_ue(&b, 0);
  put_bits(&b, 1, 1);
  put_bits(&b, 0, 1);
  put_bits(&b, cfg[CFG_TMVP], 1);
  put_bits(&b, 1, 1);
  put_bits(&b, 0, 1);
  put_bits(&b, 0, 1);
  put_align_one(&b);
  hdr_bytes += emit_nal(33, &b);

  b.bits = 0;
  put_ue(&b, 0);
  put_ue(&b, 0);
  put_bits(&b, 1, 1);
  put_bits(&b, 0, 1);
  put_bits(&b, 0, 3);
  put_bits(&b, 0, 1);
  put_bits(&b, 0, 1);
  put_ue(&b, 0);
  put_ue(&b, 0);
  put_se(&b, 0);
  put_bits(&b, 0, 1);
  put_bits(&b, 0, 1);
  put_bits(&b, 1, 1);
  put_ue(&b, cfg[CFG_QG_DEPTH]);
  put_se(&b, 0);
  put_se(&b, 0);
  put_bits(&b, 0, 6);
  put_bits(&b, 1, 1);
  put_bits(&b, 1, 1);
  put_bits(&b, 0, 1);
  put_bits(&b, !cfg[CFG_DBK], 1);
  if (cfg[CFG_DBK]) {
    put_se(&b, 0);
    put_se(&b, 0);
  }
  put_bits(&b, 0, 1);
  put_bits(&b, 0, 1);
  put_ue(&b, 0);
  put_bits(&b, 0, 1);
  put_bits(&b, 0, 1);
  put_align_one(&b);
  hdr_bytes += emit_nal(34, &b);
  free(b.buf);
}

static void write_slice_header(bits_t *b, int row) {
  int pic_ctbs = ctu_cols * ctu_rows, addr_bits = 0;
  while ((1 << addr_bits) < pic_ctbs) addr_bits++;
  put_bits(b, row == 0, 1);
  if (cfg[CFG_IDR]) put_bits(b, 0, 1);
  put_ue(b, 0);
  if (row != 0) {
    put_bits(b, 1, 1);
    put_bits(b, (uint64_t)(row * ctu_cols), addr_bits);
  } else {
    put_ue(b, cfg[CFG_PSLICE] ? 1 : 2);
    if (!cfg[CFG_IDR]) {
      put_bits(b, (uint64_t)(cfg[CFG_POC] & 0xFFFF), 16);
      put_bits(b, 1, 1);
      if (cfg[CFG_TMVP]) put_bits(b, 1, 1);
    }
    if (cfg[CFG_SAO]) {
      put_bits(b, 1, 1);
      put_bits(b, 1, 1);
    }
    if (cfg[CFG_PSLICE]) {
      put_bits(b, 0, 1);
      put_ue(b, 0);
    }
    put_se(b, cfg[CFG_QP] - 26);
    if (cfg[CFG_SAO] || cfg[CFG_DBK]) put_bits(b, 1, 1);
  }
  put_align_one(b);
}

/* Slice data of one CTU */
static const int *cur_info, *cur_sao, *cur_coef;
static int *cur_cus;
static int qg_coded;

/* Residual cases of the last CTU, which the testbench counts for its bin guard runs */
enum { STAT_SCAN0, STAT_SCAN1, STAT_SCAN2, STAT_RICE4, STAT_OVER8, STAT_SB0_EMPTY, STAT_N };
static int resid_stat[STAT_N];

static int *cu_at(int x, int y, int log2) {
  int cx = (x & 31) >> 3, cy = (y & 31) >> 3;
  for (int i = 0; i < cur_info[CTU_NUM_CU]; i++) {
    int *c = cur_cus + i * CU_N;
    if (c[CU_X8] == cx && c[CU_Y8] == cy && c[CU_LOG2] == log2) return c;
  }
  return NULL;
}

static int coef_at(int comp, int x, int y) {
  if (comp == 0) return cur_coef[(y & 31) * 32 + (x & 31)];
  return cur_coef[1024 + (comp - 1) * 256 + (y & 15) * 16 + (x & 15)];
}

static void scan_pos(int log2_side, int scan, int i, int *x, int *y) {
  int n = 1 << log2_side, k = 0;
  *x = 0;
  *y = 0;
  if (scan == 1) {
    *x = i % n;
    *y = i / n;
    return;
  }
  if (scan == 2) {
    *x = i / n;
    *y = i % n;
    return;
  }
  for (int d = 0; d < 2 * n - 1; d++)
    for (int yy = n - 1; yy >= 0; yy--) {
      int xx = d - yy;
      if (xx < 0 || xx >= n) continue;
      if (k++ == i) {
        *x = xx;
        *y = yy;
        return;
      }
    }
}

static void residual_coding(int x0, int y0, int log2, int comp, int scan) {
  int n_sb = 1 << (log2 - 2), last_sb = -1, last_pos = -1, i, n;
  int lx = 0, ly = 0;
  int csbf[8][8] = {{0}};
  /* Last significant coefficient in scan order */
  for (i = 0; i < n_sb * n_sb; i++) {
    int xs, ys;
    scan_pos(log2 - 2, scan, i, &xs, &ys);
    for (n = 0; n < 16; n++) {
      int xp, yp;
      scan_pos(2, scan, n, &xp, &yp);
      if (coef_at(comp, x0 + xs * 4 + xp, y0 + ys * 4 + yp)) {
        last_sb = i;
        last_pos = n;
        lx = xs * 4 + xp;
        ly = ys * 4 + yp;
      }
    }
  }
  if (last_sb < 0) {
    fprintf(stderr, "model: coded block without a level\n");
    return;
  }
  if (scan == 2) {
    int t = lx;
    lx = ly;
    ly = t;
  }
  resid_stat[STAT_SCAN0 + scan]++;
  /* last_sig_coeff prefixes and suffixes */
  int offset = comp ? 15 : 3 * (log2 - 2) + ((log2 - 1) >> 2);
  int shift = comp ? log2 - 2 : (log2 + 1) >> 2;
  int cmax = 2 * log2 - 1, pre[2], pos[2] = {lx, ly};
  for (int c = 0; c < 2; c++) {
    int p = pos[c], g = p;
    if (p >= 4) {
      int b = 0;
      while (p >> (b + 1)) b++;
      g = 2 * b + ((p >> (b - 1)) & 1);
    }
    pre[c] = g;
    ctx_t *tab = c ? ctx.last_y : ctx.last_x;
    for (int k = 0; k < g; k++) enc_bin(&tab[offset + (k >> shift)], 1);
    if (g < cmax) enc_bin(&tab[offset + (g >> shift)], 0);
  }
  for (int c = 0; c < 2; c++)
    if (pre[c] > 3) {
      int len = (pre[c] >> 1) - 1;
      enc_bypass_bits((uint32_t)(pos[c] & ((1 << len) - 1)), len);
    }
  /* Sub-blocks from the last one back */
  int greater1_ctx_prev = -1;
  for (i = last_sb; i >= 0; i--) {
    int xs, ys, lvl[16], sig[16] = {0}, infer_dc = 0, coded;
    scan_pos(log2 - 2, scan, i, &xs, &ys);
    for (n = 0; n < 16; n++) {
      int xp, yp;
      scan_pos(2, scan, n, &xp, &yp);
      lvl[n] = coef_at(comp, x0 + xs * 4 + xp, y0 + ys * 4 + yp);
    }
    int right = xs + 1 < n_sb ? csbf[xs + 1][ys] : 0;
    int below = ys + 1 < n_sb ? csbf[xs][ys + 1] : 0;
    if (i < last_sb && i > 0) {
      coded = 0;
      for (n = 0; n < 16; n++) coded |= lvl[n] != 0;
      enc_bin(&ctx.csbf[(right || below) + (comp ? 2 : 0)], coded);
      csbf[xs][ys] = coded;
      infer_dc = 1;
    } else {
      csbf[xs][ys] = 1;
    }
    if (!csbf[xs][ys]) continue;
    int levels = 0;
    for (n = 0; n < 16; n++) levels += lvl[n] != 0;
    if (levels > 8) resid_stat[STAT_OVER8]++;
    if (i == 0 && levels == 0) resid_stat[STAT_SB0_EMPTY]++;
    for (n = (i == last_sb) ? last_pos - 1 : 15; n >= 0; n--) {
      if (n == 0 && infer_dc) {
        sig[0] = 1;
        break;
      }
      int xp, yp, xc, yc, sctx;
      scan_pos(2, scan, n, &xp, &yp);
      xc = xs * 4 + xp;
      yc = ys * 4 + yp;
      if (log2 == 2) {
        static const int map[15] = {0, 1, 4, 5, 2, 3, 4, 5, 6, 6, 8, 8, 7, 7, 8};
        sctx = map[(yc << 2) + xc];
      } else if (xc + yc == 0) {
        sctx = 0;
      } else {
        int prev = right + 2 * below;
        if (prev == 0)
          sctx = (xp + yp == 0) ? 2 : (xp + yp < 3) ? 1 : 0;
        else if (prev == 1)
          sctx = yp == 0 ? 2 : yp == 1 ? 1 : 0;
        else if (prev == 2)
          sctx = xp == 0 ? 2 : xp == 1 ? 1 : 0;
        else
          sctx = 2;
        if (comp == 0) {
          if (xs > 0 || ys > 0) sctx += 3;
          sctx += log2 == 3 ? (scan == 0 ? 9 : 15) : 21;
        } else {
          sctx += log2 == 3 ? 9 : 12;
        }
      }
      sig[n] = lvl[n] != 0;
      enc_bin(&ctx.sig[(comp ? 27 : 0) + sctx], sig[n]);
      if (sig[n]) infer_dc = 0;
    }
    if (i == last_sb) sig[last_pos] = 1;
    /* Greater-1 and greater-2 flags */
    int ctx_set = (i == 0 || comp) ? 0 : 2, g1ctx = 1, num_g1 = 0, first_g1 = -1;
    if (greater1_ctx_prev == 0) ctx_set++;
    int any = 0, g1[16] = {0}, g2 = 0;
    for (n = 15; n >= 0; n--) {
      if (!sig[n]) continue;
      any = 1;
      if (num_g1 < 8) {
        int v = abs(lvl[n]) > 1;
        enc_bin(&ctx.gt1[ctx_set * 4 + (g1ctx > 3 ? 3 : g1ctx) + (comp ? 16 : 0)], v);
        g1[n] = v;
        if (v) {
          g1ctx = 0;
          if (first_g1 < 0) first_g1 = n;
        } else if (g1ctx > 0) {
          g1ctx++;
        }
        num_g1++;
      }
    }
    if (any) greater1_ctx_prev = g1ctx;
    if (first_g1 >= 0) {
      g2 = abs(lvl[first_g1]) > 2;
      enc_bin(&ctx.gt2[ctx_set + (comp ? 4 : 0)], g2);
    }
    for (n = 15; n >= 0; n--)
      if (sig[n]) enc_bypass(lvl[n] < 0);
    /* Remaining levels with Rice adaptation */
    int num_sig = 0, rice = 0;
    for (n = 15; n >= 0; n--) {
      if (!sig[n]) continue;
      int base = 1 + g1[n] + (n == first_g1 ? g2 : 0);
      int thr = num_sig < 8 ? (n == first_g1 ? 3 : 2) : 1;
      if (base == thr) {
        uint32_t rem = (uint32_t)(abs(lvl[n]) - base);
        uint32_t prefix = rem >> rice;
        if (rice == 4) resid_stat[STAT_RICE4]++;
        if (prefix < 4) {
          for (uint32_t k = 0; k < prefix; k++) enc_bypass(1);
          enc_bypass(0);
          enc_bypass_bits(rem & ((1u << rice) - 1), rice);
        } else {
          for (int k = 0; k < 4; k++) enc_bypass(1);
          enc_eg(rem - (4u << rice), rice + 1);
        }
        if (abs(lvl[n]) > 3 * (1 << rice) && rice < 4) rice++;
      }
      num_sig++;
    }
  }
}

static int mode_scan(int mode) {
  if (mode >= 6 && mode <= 14) return 2;
  if (mode >= 22 && mode <= 30) return 1;
  return 0;
}

static void code_dqp(const int *cu) {
  int v = cu[CU_DQP], a = abs(v), pre = a > 5 ? 5 : a;
  for (int k = 0; k < pre; k++) enc_bin(&ctx.dqp[k ? 1 : 0], 1);
  if (pre < 5) enc_bin(&ctx.dqp[pre ? 1 : 0], 0);
  if (a >= 5) enc_eg((uint32_t)(a - 5), 0);
  if (a) enc_bypass(v < 0);
  qg_coded = 1;
}

static void transform_tree(const int *cu, int x0, int y0, int xb, int yb, int log2, int depth,
                           int blk, int par_cb, int par_cr) {
  int intra = cu[CU_PRED] == PRED_INTRA, part = cu[CU_PART];
  int split = (intra && part == PART_NxN && depth == 0) ||
              (!intra && part != PART_2Nx2N && depth == 0);
  int cb = 0, cr = 0;
  if (log2 > 2) {
    if (depth == 0 || par_cb) {
      cb = depth == 0 ? cu[CU_CBFCB] != 0 : (cu[CU_CBFCB] >> blk) & 1;
      enc_bin(&ctx.cbf_chroma[depth], cb);
    }
    if (depth == 0 || par_cr) {
      cr = depth == 0 ? cu[CU_CBFCR] != 0 : (cu[CU_CBFCR] >> blk) & 1;
      enc_bin(&ctx.cbf_chroma[depth], cr);
    }
  } else {
    cb = par_cb;
    cr = par_cr;
  }
  if (split) {
    int h = 1 << (log2 - 1);
    for (int b = 0; b < 4; b++)
      transform_tree(cu, x0 + (b & 1) * h, y0 + (b >> 1) * h, x0, y0, log2 - 1, depth + 1, b, cb,
                     cr);
    return;
  }
  int cbf_l = 1;
  if (intra || depth != 0 || cb || cr) {
    cbf_l = cu[CU_CBFL0 + (depth ? blk : 0)];
    enc_bin(&ctx.cbf_luma[depth == 0], cbf_l);
  }
  int cbf_c = cb || cr;
  if (cbf_l || cbf_c) {
    if (!qg_coded) code_dqp(cu);
  }
  int lscan = 0, cscan = 0;
  if (intra && log2 <= 3) lscan = mode_scan(cu[CU_LMODE0 + (part == PART_NxN ? blk : 0)]);
  if (cbf_l) residual_coding(x0, y0, log2, 0, lscan);
  if (log2 > 2) {
    if (intra && log2 - 1 == 2) cscan = mode_scan(cu[CU_CMODE]);
    if (cb) residual_coding(x0 / 2, y0 / 2, log2 - 1, 1, cscan);
    if (cr) residual_coding(x0 / 2, y0 / 2, log2 - 1, 2, cscan);
  } else if (blk == 3) {
    if (intra) cscan = mode_scan(cu[CU_CMODE]);
    if (cb) residual_coding(xb / 2, yb / 2, 2, 1, cscan);
    if (cr) residual_coding(xb / 2, yb / 2, 2, 2, cscan);
  }
}

static void code_mvd(int mx, int my) {
  int ax = abs(mx), ay = abs(my);
  enc_bin(&ctx.mvd_g0, ax > 0);
  enc_bin(&ctx.mvd_g0, ay > 0);
  if (ax) enc_bin(&ctx.mvd_g1, ax > 1);
  if (ay) enc_bin(&ctx.mvd_g1, ay > 1);
  if (ax) {
    if (ax > 1) enc_eg((uint32_t)(ax - 2), 1);
    enc_bypass(mx < 0);
  }
  if (ay) {
    if (ay > 1) enc_eg((uint32_t)(ay - 2), 1);
    enc_bypass(my < 0);
  }
}

static void code_merge_idx(int v) {
  enc_bin(&ctx.merge_idx, v > 0);
  for (int k = 1; k < 4 && k <= v; k++) enc_bypass(k < v);
}

/* Intra modes per 4x4 of the picture, -1 where not intra */
static int8_t ipm[272][480];

static int cand_mode(int x, int y, int xc, int yc, int above) {
  if (x < 0 || y < 0) return 1;
  if (above && y < ((yc >> 5) << 5)) return 1;
  int m = ipm[y >> 2][x >> 2];
  (void)xc;
  return m < 0 ? 1 : m;
}

/* Derives the luma and chroma modes the decoder will use and writes them back */
static void derive_intra_modes(int *cu, int x0, int y0, int log2) {
  int npu = cu[CU_PART] == PART_NxN ? 4 : 1, size = npu == 4 ? 4 : 1 << log2;
  for (int j = 0; j < npu; j++) {
    int xp = x0 + (j & 1) * size, yp = y0 + (j >> 1) * size, c[3], m;
    int a = cand_mode(xp - 1, yp, xp, yp, 0), b = cand_mode(xp, yp - 1, xp, yp, 1);
    if (a == b) {
      if (a < 2) {
        c[0] = 0;
        c[1] = 1;
        c[2] = 26;
      } else {
        c[0] = a;
        c[1] = 2 + ((a + 29) % 32);
        c[2] = 2 + ((a - 2 + 1) % 32);
      }
    } else {
      c[0] = a;
      c[1] = b;
      c[2] = (a != 0 && b != 0) ? 0 : (a != 1 && b != 1) ? 1 : 26;
    }
    if (cu[CU_PREV0 + j]) {
      m = c[cu[CU_MPM0 + j]];
    } else {
      for (int i = 0; i < 2; i++)
        for (int k = i + 1; k < 3; k++)
          if (c[i] > c[k]) {
            int t = c[i];
            c[i] = c[k];
            c[k] = t;
          }
      m = cu[CU_REM0 + j];
      for (int i = 0; i < 3; i++)
        if (m >= c[i]) m++;
    }
    cu[CU_LMODE0 + j] = m;
    for (int y = 0; y < size; y += 4)
      for (int x = 0; x < size; x += 4) ipm[(yp + y) >> 2][(xp + x) >> 2] = (int8_t)m;
  }
  static const int chroma_modes[4] = {0, 26, 10, 1};
  int l = cu[CU_LMODE0], cp = cu[CU_CPRED];
  cu[CU_CMODE] = cp == 4 ? l : (chroma_modes[cp] == l ? 34 : chroma_modes[cp]);
}

/* The same derivation ahead of model_ctu, so that the testbench knows the scans of a CU's
   blocks while it picks their levels. The CUs before it in the CTU must have been derived. */
void model_intra_modes(int x0, int y0, int *cu) {
  int log2 = cu[CU_LOG2];
  if (cu[CU_PRED] == PRED_INTRA) {
    derive_intra_modes(cu, x0, y0, log2);
    return;
  }
  for (int y = 0; y < (1 << log2); y += 4)
    for (int x = 0; x < (1 << log2); x += 4) ipm[(y0 + y) >> 2][(x0 + x) >> 2] = -1;
}

static void coding_unit(int *cu, int x0, int y0, int log2) {
  if (cu[CU_PRED] == PRED_INTRA) {
    derive_intra_modes(cu, x0, y0, log2);
  } else {
    for (int y = 0; y < (1 << log2); y += 4)
      for (int x = 0; x < (1 << log2); x += 4) ipm[(y0 + y) >> 2][(x0 + x) >> 2] = -1;
  }
  int p = cfg[CFG_PSLICE], pred = cu[CU_PRED], part = cu[CU_PART];
  int xl = x0 >> 3, yl = y0 >> 3;
  int avail_l = x0 > 0, avail_a = y0 > 0;
  if (p) {
    int c = (avail_l && nb_skip[yl][xl - 1]) + (avail_a && nb_skip[yl - 1][xl]);
    enc_bin(&ctx.skip[c], pred == PRED_SKIP);
  }
  if (pred == PRED_SKIP) {
    code_merge_idx(cu[CU_MIDX0]);
  } else {
    if (p) enc_bin(&ctx.pred_mode, pred == PRED_INTRA);
    if (pred != PRED_INTRA || log2 == 3) {
      if (pred == PRED_INTRA) {
        enc_bin(&ctx.part[0], part == PART_2Nx2N);
      } else {
        int hor = part == PART_2NxN || part == PART_2NxnU || part == PART_2NxnD;
        enc_bin(&ctx.part[0], part == PART_2Nx2N);
        if (part != PART_2Nx2N) {
          enc_bin(&ctx.part[1], hor);
          if (cfg[CFG_AMP] && log2 > 3) {
            int sym = part == PART_2NxN || part == PART_Nx2N;
            enc_bin(&ctx.part[3], sym);
            if (!sym) enc_bypass(part == PART_2NxnD || part == PART_nRx2N);
          }
        }
      }
    }
    if (pred == PRED_INTRA) {
      int npu = part == PART_NxN ? 4 : 1;
      for (int j = 0; j < npu; j++) enc_bin(&ctx.prev_intra, cu[CU_PREV0 + j]);
      for (int j = 0; j < npu; j++) {
        if (cu[CU_PREV0 + j]) {
          enc_bypass(cu[CU_MPM0 + j] > 0);
          if (cu[CU_MPM0 + j] > 0) enc_bypass(cu[CU_MPM0 + j] > 1);
        } else {
          enc_bypass_bits((uint32_t)cu[CU_REM0 + j], 5);
        }
      }
      enc_bin(&ctx.chroma, cu[CU_CPRED] != 4);
      if (cu[CU_CPRED] != 4) enc_bypass_bits((uint32_t)cu[CU_CPRED], 2);
    } else {
      int npu = part == PART_2Nx2N ? 1 : 2;
      for (int j = 0; j < npu; j++) {
        enc_bin(&ctx.merge_flag, cu[CU_MERGE0 + j]);
        if (cu[CU_MERGE0 + j]) {
          code_merge_idx(cu[CU_MIDX0 + j]);
        } else {
          code_mvd(cu[CU_MVDX0 + 2 * j], cu[CU_MVDY0 + 2 * j]);
          enc_bin(&ctx.mvp, cu[CU_MVP0 + j]);
        }
      }
    }
    int rqt = 1;
    if (pred != PRED_INTRA && !(part == PART_2Nx2N && cu[CU_MERGE0])) {
      rqt = cu[CU_RQT];
      enc_bin(&ctx.rqt, rqt);
    }
    if (rqt) transform_tree(cu, x0, y0, x0, y0, log2, 0, 0, 0, 0);
  }
  for (int y = 0; y < (1 << (log2 - 3)); y++)
    for (int x = 0; x < (1 << (log2 - 3)); x++) {
      nb_depth[yl + y][xl + x] = (uint8_t)(5 - log2);
      nb_skip[yl + y][xl + x] = pred == PRED_SKIP;
    }
}

static void coding_quadtree(int x0, int y0, int log2, int depth) {
  int size = 1 << log2, split;
  int *cu = cu_at(x0, y0, log2);
  if (x0 + size <= cfg[CFG_WIDTH] && y0 + size <= cfg[CFG_HEIGHT] && log2 > 3) {
    int xl = x0 >> 3, yl = y0 >> 3;
    int c = (x0 > 0 && nb_depth[yl][xl - 1] > depth) + (y0 > 0 && nb_depth[yl - 1][xl] > depth);
    split = cu == NULL;
    enc_bin(&ctx.split[c], split);
  } else {
    split = log2 > 3;
  }
  if (log2 >= 5 - cfg[CFG_QG_DEPTH]) qg_coded = 0;
  if (split) {
    int h = size / 2;
    for (int b = 0; b < 4; b++) {
      int x1 = x0 + (b & 1) * h, y1 = y0 + (b >> 1) * h;
      if (x1 < cfg[CFG_WIDTH] && y1 < cfg[CFG_HEIGHT]) coding_quadtree(x1, y1, log2 - 1, depth + 1);
    }
  } else if (cu) {
    coding_unit(cu, x0, y0, log2);
  } else {
    fprintf(stderr, "model: no CU record at %d,%d size %d\n", x0, y0, size);
  }
}

static void code_sao(int rx, int ry) {
  const int *s = cur_sao;
  int merge_left = 0, merge_up = 0;
  if (rx > 0) {
    merge_left = s[0];
    enc_bin(&ctx.sao_merge, merge_left);
  }
  if (ry > 0 && !merge_left) {
    merge_up = s[1];
    enc_bin(&ctx.sao_merge, merge_up);
  }
  if (merge_left || merge_up) return;
  int cmax = (1 << ((cfg[CFG_MAIN10] ? 10 : 8) - 5)) - 1;
  for (int c = 0; c < 3; c++) {
    const int *sc = s + 2 + c * 7; /* type, band, eo, offset[4] */
    int type = c == 2 ? s[2 + 7 + 0] : sc[0];
    if (c < 2) {
      enc_bin(&ctx.sao_type, type != 0);
      if (type) enc_bypass(type == 2);
    }
    if (!type) continue;
    for (int i = 0; i < 4; i++) {
      int a = abs(sc[3 + i]);
      for (int k = 0; k < a; k++) enc_bypass(1);
      if (a < cmax) enc_bypass(0);
    }
    if (type == 1) {
      for (int i = 0; i < 4; i++)
        if (sc[3 + i]) enc_bypass(sc[3 + i] < 0);
      enc_bypass_bits((uint32_t)sc[1], 5);
    } else if (c < 2) {
      enc_bypass_bits((uint32_t)sc[2], 2);
    }
  }
}

/* Testbench entry points */
void model_frame(const int *c) {
  memcpy(cfg, c, sizeof cfg);
  ctu_cols = (cfg[CFG_WIDTH] + 31) / 32;
  ctu_rows = (cfg[CFG_HEIGHT] + 31) / 32;
}

void model_reset(void) {
  stream_len = 0;
  nal_count = 0;
}

/* Codes one CTU and returns its bits as the entropy coding specification counts them */
int model_ctu(const int *info, const int *sao, int *cus, const int *coef) {
  int rx = info[CTU_X], ry = info[CTU_Y];
  long bits = 0;
  cur_info = info;
  cur_sao = sao;
  cur_cus = cus;
  cur_coef = coef;
  hdr_bytes = 0;
  if (rx == 0) {
    bits_t h = {0};
    if (ry == 0 && cfg[CFG_IDR]) write_parameter_sets();
    write_slice_header(&h, ry);
    /* The slice NAL unit is written at the row end, so count its header here */
    hdr_bytes += 6 + (long)(h.bits >> 3);
    free(h.buf);
    if (ry == 0) ctx_init_all(&ctx, cfg[CFG_PSLICE], cfg[CFG_QP]);
    enc_start();
  }
  shifts = 0;
  memset(resid_stat, 0, sizeof resid_stat);
  if (cfg[CFG_SAO]) code_sao(rx, ry);
  coding_quadtree(rx * 32, ry * 32, 5, 0);
  int last = rx == ctu_cols - 1;
  enc_terminate(last);
  bits = shifts + hdr_bytes * 8;
  if (last) {
    size_t before = seg.bits;
    while (seg.bits & 7) put_bit(&seg, 0);
    bits += 2 + (long)(seg.bits - before);
    bits_t nal = {0};
    write_slice_header(&nal, ry);
    for (size_t i = 0; i < (seg.bits >> 3); i++) put_bits(&nal, seg.buf[i], 8);
    emit_nal(cfg[CFG_IDR] ? 19 : 1, &nal);
    free(nal.buf);
  }
  return (int)bits;
}

void model_resid_stats(int *s) { memcpy(s, resid_stat, sizeof resid_stat); }

int model_stream_len(void) { return (int)stream_len; }
int model_stream_byte(int i) { return stream[i]; }
int model_nal_count(void) { return nal_count; }
int model_nal_end(int i) { return (int)nal_ends[i]; }

#ifdef __cplusplus
}
#endif
