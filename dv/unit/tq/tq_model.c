/* Transform and quantization reference for the alr_tq unit testbench */
#include <stdint.h>
#include <stdlib.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Rows of the HEVC 8x8 matrix, typed in to check the 32x32 construction */
static const int hevc8[8][8] = {
    {64, 64, 64, 64, 64, 64, 64, 64},     {89, 75, 50, 18, -18, -50, -75, -89},
    {83, 36, -36, -83, -83, -36, 36, 83}, {75, -18, -89, -50, 50, 89, 18, -75},
    {64, -64, -64, 64, 64, -64, -64, 64}, {50, -89, 18, 75, -75, -18, 89, -50},
    {36, -83, 83, -36, -36, 83, -83, 36}, {18, -50, 75, -89, 89, -75, 50, -18}};
static const int hevc32_row1[16] = {90, 90, 88, 85, 82, 78, 73, 67,
                                    61, 54, 46, 38, 31, 22, 13, 4};
static const int hevc16_row1[8] = {90, 87, 80, 70, 57, 43, 25, 9};
static const int dst4[4][4] = {
    {29, 55, 74, 84}, {74, 74, 0, -74}, {84, -29, -74, 55}, {55, -84, 74, -29}};

static int mat32[32][32];
static int mat_ready;

/* The 32x32 matrix from its 32 distinct magnitudes, signs from the cosine */
static void build_matrix(void) {
  static const int mag[33] = {64, 90, 90, 90, 89, 88, 87, 85, 83, 82, 80,
                              78, 75, 73, 70, 67, 64, 61, 57, 54, 50, 46,
                              43, 38, 36, 31, 25, 22, 18, 13, 9,  4,  0};
  for (int k = 0; k < 32; k++) {
    for (int n = 0; n < 32; n++) {
      int a = (k * (2 * n + 1)) % 128;
      int v;
      if (k == 0)
        v = 64;
      else if (a <= 32)
        v = mag[a];
      else if (a <= 64)
        v = -mag[64 - a];
      else if (a <= 96)
        v = -mag[a - 64];
      else
        v = mag[128 - a];
      mat32[k][n] = v;
    }
  }
  mat_ready = 1;
}

/* Returns 0 when the built matrix agrees with the typed rows */
int tq_model_check_matrix(void) {
  int bad = 0;
  build_matrix();
  for (int k = 0; k < 8; k++)
    for (int n = 0; n < 8; n++)
      if (mat32[k * 4][n] != hevc8[k][n]) bad++;
  for (int n = 0; n < 16; n++) {
    int expect = hevc32_row1[n];
    if (mat32[1][n] != expect || mat32[1][31 - n] != -expect) bad++;
  }
  for (int n = 0; n < 8; n++)
    if (mat32[2][n] != hevc16_row1[n]) bad++;
  return bad;
}

static int coef(int size, int dst, int k, int n) {
  if (!mat_ready) build_matrix();
  if (dst) return dst4[k][n];
  return mat32[k * (32 / size)][n];
}

static int64_t clip16(int64_t v) {
  return v > 32767 ? 32767 : (v < -32768 ? -32768 : v);
}

/* Arithmetic shift with rounding, floor on negatives */
static int64_t round_shift(int64_t v, int s) { return (v + ((int64_t)1 << (s - 1))) >> s; }

static const int quant_scale[6] = {26214, 23302, 20560, 18396, 16384, 14564};
static const int level_scale[6] = {40, 45, 51, 57, 64, 72};

static int64_t dequant(int level, int qp, int bd, int log2) {
  int bs = bd + log2 - 5;
  int64_t v = (int64_t)level * 16 * level_scale[qp % 6] * ((int64_t)1 << (qp / 6));
  return clip16(round_shift(v, bs));
}

/* Forward: resid and level in raster order (x + y * N) */
void tq_model_fwd(int log2, int dst, int bd, int qp, int intra, const int *resid, int *level,
                  long long *dist, int *num_nz, int *abs_sum, int *pzb) {
  int n = 1 << log2;
  int s1 = log2 + bd - 9, s2 = log2 + 6;
  int64_t t[32][32], c[32][32];
  /* horizontal: t[k][y] */
  for (int y = 0; y < n; y++)
    for (int k = 0; k < n; k++) {
      int64_t sum = 0;
      for (int i = 0; i < n; i++) sum += (int64_t)coef(n, dst, k, i) * resid[y * n + i];
      t[k][y] = clip16(round_shift(sum, s1));
    }
  /* vertical: c[k][l] */
  for (int k = 0; k < n; k++)
    for (int l = 0; l < n; l++) {
      int64_t sum = 0;
      for (int m = 0; m < n; m++) sum += (int64_t)coef(n, dst, l, m) * t[k][m];
      c[k][l] = clip16(round_shift(sum, s2));
    }
  int tshift = 15 - bd - log2;
  int qbits = 14 + qp / 6 + tshift;
  int64_t offset = (int64_t)(intra ? 171 : 85) << (qbits - 9);
  uint64_t sse = 0;
  long long sum_abs = 0;
  int nz = 0, big = 0;
  for (int l = 0; l < n; l++)
    for (int k = 0; k < n; k++) {
      int64_t v = c[k][l];
      int64_t mag = ((v < 0 ? -v : v) * quant_scale[qp % 6] + offset) >> qbits;
      if (mag > 32767) mag = 32767;
      int lv = (int)(v < 0 ? -mag : mag);
      level[l * n + k] = lv;
      int64_t d = dequant(lv, qp, bd, log2);
      sse += (uint64_t)((v - d) * (v - d));
      if (lv) nz++;
      if (mag > 1) big = 1;
      sum_abs += mag;
    }
  sse >>= 2 * tshift;
  if (sse > 0xFFFFFFFFFFull) sse = 0xFFFFFFFFFFull;
  *dist = (long long)sse;
  *num_nz = nz;
  *abs_sum = sum_abs > 0xFFFFF ? 0xFFFFF : (int)sum_abs;
  *pzb = (nz <= 2) && !big;
}

/* Inverse: level and resid in raster order */
void tq_model_inv(int log2, int dst, int bd, int qp, const int *level, int *resid) {
  int n = 1 << log2;
  int64_t d[32][32], g[32][32];
  for (int y = 0; y < n; y++)
    for (int x = 0; x < n; x++) d[x][y] = dequant(level[y * n + x], qp, bd, log2);
  for (int x = 0; x < n; x++)
    for (int y = 0; y < n; y++) {
      int64_t e = 0;
      for (int k = 0; k < n; k++) e += (int64_t)coef(n, dst, k, y) * d[x][k];
      g[x][y] = clip16((e + 64) >> 7);
    }
  for (int y = 0; y < n; y++)
    for (int x = 0; x < n; x++) {
      int64_t r = 0;
      for (int k = 0; k < n; k++) r += (int64_t)coef(n, dst, k, x) * g[k][y];
      resid[y * n + x] = (int)clip16(round_shift(r, 20 - bd));
    }
}

#ifdef __cplusplus
}
#endif
