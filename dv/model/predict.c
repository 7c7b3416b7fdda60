/* Intra prediction and motion-compensated prediction */
#include <stdlib.h>
#include <string.h>

#include "alr_model.h"

static const int intra_angle[35] = {0,   0,   32,  26,  21,  17,  13, 9,  5,  2,  0,  -2,
                                    -5,  -9,  -13, -17, -21, -26, -32, -26, -21, -17, -13, -9,
                                    -5,  -2,  0,   2,   5,   9,   13, 17, 21, 26, 32};

static const int inv_angle[35] = {0,    0,    0,    0,    0,    0,    0,     0,    0,
                                  0,    0,    -4096, -1638, -910, -630, -482, -390, -315,
                                  -256, -315, -390, -482, -630, -910, -1638, -4096};

/* Sample of plane comp at (x, y), or -1 when it is not yet reconstructed */
static int neighbour(enc_t *e, int comp, int x, int y) {
  int scale = comp ? 1 : 0;
  int lx = x << scale, ly = y << scale;
  if (!in_picture(e, lx, ly)) return -1;
  if (!blk_at(e, lx, ly)->recon) return -1;
  return e->rec.plane[comp][y * e->rec.stride[comp] + x];
}

/* Prediction from the 4N + 1 neighbours in substitution order (ref[0] is
   p[-1][2N-1], ref[2N] the corner, ref[4N] is p[2N-1][-1]) */
void intra_core(const int *ref, int log2, int mode, int bd, int filter, int edge, int *pred) {
  int n = 1 << log2;
  int maxv = (1 << bd) - 1;
  int filt[4 * 32 + 1];
  int total = 4 * n + 1;

  /* smoothing, luma only */
  const int *p = ref;
  if (filter && mode != 1 && n != 4) {
    int dist = abs(mode - 26) < abs(mode - 10) ? abs(mode - 26) : abs(mode - 10);
    int thres = n == 8 ? 7 : n == 16 ? 1 : 0;
    if (dist > thres) {
      int corner = ref[2 * n], bottom = ref[0], right = ref[4 * n];
      int strong = n == 32 && abs(corner + right - 2 * ref[2 * n + n]) < (1 << (bd - 5)) &&
                   abs(corner + bottom - 2 * ref[n]) < (1 << (bd - 5));
      if (strong) {
        filt[2 * n] = corner;
        for (int i = 0; i < 63; i++) {
          filt[2 * n - 1 - i] = ((63 - i) * corner + (i + 1) * bottom + 32) >> 6;
          filt[2 * n + 1 + i] = ((63 - i) * corner + (i + 1) * right + 32) >> 6;
        }
        filt[0] = bottom;
        filt[4 * n] = right;
      } else {
        filt[0] = ref[0];
        filt[total - 1] = ref[total - 1];
        for (int i = 1; i < total - 1; i++) filt[i] = (ref[i - 1] + 2 * ref[i] + ref[i + 1] + 2) >> 2;
      }
      p = filt;
    }
  }

#define LEFT(j) p[2 * n - 1 - (j)]
#define TOP(i) p[2 * n + 1 + (i)]
#define CORNER p[2 * n]

  if (mode == 0) {
    for (int j = 0; j < n; j++)
      for (int i = 0; i < n; i++)
        pred[j * n + i] = ((n - 1 - i) * LEFT(j) + (i + 1) * TOP(n) + (n - 1 - j) * TOP(i) +
                           (j + 1) * LEFT(n) + n) >> (log2 + 1);
    return;
  }

  if (mode == 1) {
    int sum = n;
    for (int i = 0; i < n; i++) sum += TOP(i) + LEFT(i);
    int dc = sum >> (log2 + 1);
    for (int i = 0; i < n * n; i++) pred[i] = dc;
    if (edge) {
      pred[0] = (LEFT(0) + 2 * dc + TOP(0) + 2) >> 2;
      for (int i = 1; i < n; i++) {
        pred[i] = (TOP(i) + 3 * dc + 2) >> 2;
        pred[i * n] = (LEFT(i) + 3 * dc + 2) >> 2;
      }
    }
    return;
  }

  /* angular, r[k] is ref[k] of the standard for k from -n to 2n */
  int angle = intra_angle[mode];
  int main_ref[3 * 64 + 1];
  int *r = main_ref + 64;
  int vertical = mode >= 18;
  for (int k = 0; k <= 2 * n; k++) r[k] = vertical ? (k == 0 ? CORNER : TOP(k - 1))
                                                   : (k == 0 ? CORNER : LEFT(k - 1));
  if (angle < 0) {
    int last = (n * angle) >> 5;
    if (last < -1)
      for (int k = last; k <= -1; k++) {
        int idx = -1 + ((k * inv_angle[mode] + 128) >> 8);
        r[k] = vertical ? (idx < 0 ? CORNER : LEFT(idx)) : (idx < 0 ? CORNER : TOP(idx));
      }
  }
  for (int j = 0; j < n; j++)
    for (int i = 0; i < n; i++) {
      int along = vertical ? j : i;
      int across = vertical ? i : j;
      int idx = ((along + 1) * angle) >> 5;
      int fact = ((along + 1) * angle) & 31;
      int v = fact ? ((32 - fact) * r[across + idx + 1] + fact * r[across + idx + 2] + 16) >> 5
                   : r[across + idx + 1];
      pred[j * n + i] = v;
    }
  if (edge) {
    if (mode == 26)
      for (int j = 0; j < n; j++) pred[j * n] = clip3(0, maxv, TOP(0) + ((LEFT(j) - CORNER) >> 1));
    if (mode == 10)
      for (int i = 0; i < n; i++) pred[i] = clip3(0, maxv, LEFT(0) + ((TOP(i) - CORNER) >> 1));
  }
#undef LEFT
#undef TOP
#undef CORNER
}

/* HEVC substitution of unavailable neighbours (marked -1) */
void intra_substitute(int *ref, int total, int any, int bd) {
  if (!any) {
    for (int i = 0; i < total; i++) ref[i] = 1 << (bd - 1);
    return;
  }
  if (ref[0] < 0) {
    int i = 1;
    while (ref[i] < 0) i++;
    ref[0] = ref[i];
  }
  for (int i = 1; i < total; i++)
    if (ref[i] < 0) ref[i] = ref[i - 1];
}

void intra_predict(enc_t *e, int comp, int x, int y, int log2, int mode, int *pred) {
  int n = 1 << log2;
  int bd = e->bit_depth;
  int ref[4 * 32 + 1];
  int total = 4 * n + 1;
  int any = 0;

  /* gather */
  for (int i = 0; i < 2 * n; i++) ref[i] = neighbour(e, comp, x - 1, y + 2 * n - 1 - i);
  ref[2 * n] = neighbour(e, comp, x - 1, y - 1);
  for (int i = 0; i < 2 * n; i++) ref[2 * n + 1 + i] = neighbour(e, comp, x + i, y - 1);
  for (int i = 0; i < total; i++) any |= ref[i] >= 0;

  intra_substitute(ref, total, any, bd);

  intra_core(ref, log2, mode, bd, comp == 0, comp == 0 && n < 32, pred);
}

static const int luma_filter[4][8] = {{0, 0, 0, 64, 0, 0, 0, 0},
                                      {-1, 4, -10, 58, 17, -5, 1, 0},
                                      {-1, 4, -11, 40, 40, -11, 4, -1},
                                      {0, 1, -5, 17, 58, -10, 4, -1}};

static const int chroma_filter[8][4] = {{0, 64, 0, 0},     {-2, 58, 10, -2}, {-4, 54, 16, -2},
                                        {-6, 46, 28, -4},  {-4, 36, 36, -4}, {-4, 28, 46, -6},
                                        {-2, 16, 54, -4},  {-2, 10, 58, -2}};

void inter_predict(enc_t *e, int comp, int x, int y, int w, int h, mv_t mv, int *pred) {
  const picture_t *ref = &e->ref;
  int bd = e->bit_depth;
  int pw = comp ? ref->width / 2 : ref->width;
  int ph = comp ? ref->height / 2 : ref->height;
  int stride = ref->stride[comp];
  const uint16_t *plane = ref->plane[comp];
  int taps = comp ? 4 : 8;
  int half = comp ? 1 : 3;
  int fx = comp ? mv.x & 7 : mv.x & 3;
  int fy = comp ? mv.y & 7 : mv.y & 3;
  int ix = x + (comp ? mv.x >> 3 : mv.x >> 2);
  int iy = y + (comp ? mv.y >> 3 : mv.y >> 2);
  const int *cx = comp ? chroma_filter[fx] : luma_filter[fx];
  const int *cy = comp ? chroma_filter[fy] : luma_filter[fy];
  int shift1 = bd - 8;
  int shift3 = 14 - bd;
  int tmp[(32 + 7) * 32];

#define REF(px, py) ((int)plane[clip3(0, ph - 1, (py)) * stride + clip3(0, pw - 1, (px))])

  for (int j = 0; j < h; j++)
    for (int i = 0; i < w; i++) {
      int v;
      if (!fx && !fy) {
        v = REF(ix + i, iy + j) << shift3;
      } else if (!fy) {
        v = 0;
        for (int t = 0; t < taps; t++) v += cx[t] * REF(ix + i + t - half, iy + j);
        v >>= shift1;
      } else if (!fx) {
        v = 0;
        for (int t = 0; t < taps; t++) v += cy[t] * REF(ix + i, iy + j + t - half);
        v >>= shift1;
      } else {
        v = 0;
        for (int t = 0; t < taps; t++) {
          int hsum = 0;
          for (int s = 0; s < taps; s++) hsum += cx[s] * REF(ix + i + s - half, iy + j + t - half);
          v += cy[t] * (hsum >> shift1);
        }
        v >>= 6;
      }
      tmp[j * w + i] = v;
    }
#undef REF

  int shift = 14 - bd;
  int maxv = (1 << bd) - 1;
  for (int i = 0; i < w * h; i++) pred[i] = clip3(0, maxv, (tmp[i] + (1 << (shift - 1))) >> shift);
}
