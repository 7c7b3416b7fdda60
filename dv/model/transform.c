/* Transforms, quantization and the chroma QP mapping */
#include <stdlib.h>

#include "alr_model.h"

static const int dst4[4][4] = {
    {29, 55, 74, 84}, {74, 74, 0, -74}, {84, -29, -74, 55}, {55, -84, 74, -29}};

/* Unique DCT coefficients by angle index (k * pi / 64) */
static const int dct_angle[33] = {64, 90, 90, 90, 89, 88, 87, 85, 83, 82, 80,
                                  78, 75, 73, 70, 67, 64, 61, 57, 54, 50, 46,
                                  43, 38, 36, 31, 25, 22, 18, 13, 9,  4,  0};

static int dct_coef(int log2, int row, int col) {
  int k = row << (5 - log2);
  int a = ((2 * col + 1) * k) % 128;
  if (a > 64) a = 128 - a;
  if (a > 32) return -dct_angle[64 - a];
  return dct_angle[a];
}

static int basis(int log2, int dst, int row, int col) {
  return dst ? dst4[row][col] : dct_coef(log2, row, col);
}

static int round_shift(long v, int shift) { return (int)((v + (1L << (shift - 1))) >> shift); }

void fwd_transform(const int *resid, int *coef, int log2, int dst, int bit_depth) {
  int n = 1 << log2;
  int shift1 = log2 + bit_depth - 9;
  int shift2 = log2 + 6;
  int tmp[32 * 32];

  /* rows */
  for (int y = 0; y < n; y++)
    for (int k = 0; k < n; k++) {
      long sum = 0;
      for (int x = 0; x < n; x++) sum += (long)basis(log2, dst, k, x) * resid[y * n + x];
      tmp[y * n + k] = clip3(-32768, 32767, round_shift(sum, shift1));
    }

  /* columns */
  for (int k = 0; k < n; k++)
    for (int x = 0; x < n; x++) {
      long sum = 0;
      for (int y = 0; y < n; y++) sum += (long)basis(log2, dst, k, y) * tmp[y * n + x];
      coef[k * n + x] = clip3(-32768, 32767, round_shift(sum, shift2));
    }
}

void inv_transform(const int *coef, int *resid, int log2, int dst, int bit_depth) {
  int n = 1 << log2;
  int shift2 = 20 - bit_depth;
  int tmp[32 * 32];

  /* columns, clipped to 16 bits */
  for (int x = 0; x < n; x++)
    for (int y = 0; y < n; y++) {
      long sum = 0;
      for (int k = 0; k < n; k++) sum += (long)basis(log2, dst, k, y) * coef[k * n + x];
      tmp[y * n + x] = clip3(-32768, 32767, round_shift(sum, 7));
    }

  /* rows */
  for (int y = 0; y < n; y++)
    for (int x = 0; x < n; x++) {
      long sum = 0;
      for (int k = 0; k < n; k++) sum += (long)basis(log2, dst, k, x) * tmp[y * n + k];
      resid[y * n + x] = round_shift(sum, shift2);
    }
}

static const int quant_scale[6] = {26214, 23302, 20560, 18396, 16384, 14564};
static const int dequant_scale[6] = {40, 45, 51, 57, 64, 72};

void quantize(const int *coef, int16_t *level, int log2, int qp, int bit_depth, int intra) {
  int n = 1 << log2;
  int qbits = 14 + qp / 6 + (15 - bit_depth - log2);
  long add = (long)(intra ? 171 : 85) << (qbits - 9);
  for (int i = 0; i < n * n; i++) {
    long a = labs((long)coef[i]);
    long l = (a * quant_scale[qp % 6] + add) >> qbits;
    if (l > 32767) l = 32767;
    level[i] = (int16_t)(coef[i] < 0 ? -l : l);
  }
}

void dequantize(const int16_t *level, int *coef, int log2, int qp, int bit_depth) {
  int n = 1 << log2;
  int shift = bit_depth + log2 - 5;
  for (int i = 0; i < n * n; i++) {
    long v = ((long)level[i] * 16 * dequant_scale[qp % 6]) << (qp / 6);
    coef[i] = clip3(-32768, 32767, (int)((v + (1L << (shift - 1))) >> shift));
  }
}

/* QpC for ChromaArrayType 1 with zero offsets, before adding QpBdOffsetC */
int chroma_qp(int qp_y, int qp_bd_offset) {
  static const int table[14] = {29, 30, 31, 32, 33, 33, 34, 34, 35, 35, 36, 36, 37, 37};
  int qpi = clip3(-qp_bd_offset, 57, qp_y);
  if (qpi < 30) return qpi;
  if (qpi > 43) return qpi - 6;
  return table[qpi - 30];
}
