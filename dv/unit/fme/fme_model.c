/* Ring B, source and interpolation reference for the alr_fme unit testbench */
#include <stdint.h>
#include <stdlib.h>

#ifdef __cplusplus
extern "C" {
#endif

#define PIC_W 192
#define PIC_H 128

static int pic_y[PIC_H][PIC_W];
static int pic_c[2][PIC_H / 2][PIC_W / 2];
static int src_ctu[32][32];
static uint32_t rng = 1;
static int depth = 8;

static uint32_t next_rand(void) {
  rng ^= rng << 13;
  rng ^= rng >> 17;
  rng ^= rng << 5;
  return rng;
}

/* Pictures mixing smooth ramps, noise and flat areas, at the given depth */
void fme_model_init(int seed, int bit_depth) {
  rng = (uint32_t)seed * 2654435761u + 1;
  depth = bit_depth;
  int maxv = (1 << bit_depth) - 1;
  for (int y = 0; y < PIC_H; y++)
    for (int x = 0; x < PIC_W; x++) {
      int v;
      int region = ((x / 24) + (y / 16)) % 3;
      if (region == 0)
        v = (int)(next_rand() % (uint32_t)(maxv + 1));
      else if (region == 1)
        v = ((x * 5 + y * 3) * (maxv + 1) / 1024) % (maxv + 1);
      else
        v = (x / 8 + y / 8) % 2 ? maxv : 0;
      pic_y[y][x] = v;
    }
  for (int c = 0; c < 2; c++)
    for (int y = 0; y < PIC_H / 2; y++)
      for (int x = 0; x < PIC_W / 2; x++)
        pic_c[c][y][x] = (int)(next_rand() % (uint32_t)(maxv + 1));
  for (int y = 0; y < 32; y++)
    for (int x = 0; x < 32; x++) src_ctu[y][x] = (int)(next_rand() % (uint32_t)(maxv + 1));
}

static int clampi(int v, int lo, int hi) { return v < lo ? lo : (v > hi ? hi : v); }

/* Window sample with picture padding; comp 0 luma, 1 Cb, 2 Cr */
static int window_sample(int comp, int win_x, int win_y, int x, int y) {
  if (comp == 0)
    return pic_y[clampi(win_y + y, 0, PIC_H - 1)][clampi(win_x + x, 0, PIC_W - 1)];
  return pic_c[comp - 1][clampi(win_y / 2 + y, 0, PIC_H / 2 - 1)]
              [clampi(win_x / 2 + x, 0, PIC_W / 2 - 1)];
}

/* Ring B: rows y..y+3, samples x..x+23; past the window the data is junk */
void fme_model_ring(int comp, int x, int y, int win_x, int win_y, int *seg) {
  int ww = comp ? 52 : 104, wh = comp ? 36 : 72;
  for (int r = 0; r < 4; r++)
    for (int c = 0; c < 24; c++) {
      int sx = x + c, sy = y + r;
      seg[r * 24 + c] = (sx < ww && sy < wh) ? window_sample(comp, win_x, win_y, sx, sy)
                                             : (int)(next_rand() % 1024);
    }
}

void fme_model_src_row(int row, int *pix) {
  for (int x = 0; x < 32; x++) pix[x] = src_ctu[row][x];
}

static const int luma_taps[4][8] = {{0, 0, 0, 64, 0, 0, 0, 0},
                                    {-1, 4, -10, 58, 17, -5, 1, 0},
                                    {-1, 4, -11, 40, 40, -11, 4, -1},
                                    {0, 1, -5, 17, 58, -10, 4, -1}};
static const int chroma_taps[8][4] = {{0, 64, 0, 0},     {-2, 58, 10, -2}, {-4, 54, 16, -2},
                                      {-6, 46, 28, -4},  {-4, 36, 36, -4}, {-4, 28, 46, -6},
                                      {-2, 16, 54, -4},  {-2, 10, 58, -2}};

/* One block of HEVC interpolation, 8.5.3.3.3, with default weighting */
static void interpolate(int comp, int win_x, int win_y, int rx, int ry, int fx, int fy, int w,
                        int h, int *out) {
  int taps = comp ? 4 : 8, half = comp ? 1 : 3;
  int shift1 = depth - 8, shift2 = 6, shift3 = 14 - depth;
  const int *cx = comp ? chroma_taps[fx] : luma_taps[fx];
  const int *cy = comp ? chroma_taps[fy] : luma_taps[fy];
  for (int y = 0; y < h; y++)
    for (int x = 0; x < w; x++) {
      int v;
#define REF(dx, dy) window_sample(comp, win_x, win_y, rx + x + (dx), ry + y + (dy))
      if (fx == 0 && fy == 0) {
        v = REF(0, 0) << shift3;
      } else if (fy == 0) {
        int s = 0;
        for (int i = 0; i < taps; i++) s += cx[i] * REF(i - half, 0);
        v = s >> shift1;
      } else if (fx == 0) {
        int s = 0;
        for (int i = 0; i < taps; i++) s += cy[i] * REF(0, i - half);
        v = s >> shift1;
      } else {
        int s = 0;
        for (int j = 0; j < taps; j++) {
          int t = 0;
          for (int i = 0; i < taps; i++) t += cx[i] * REF(i - half, j - half);
          s += cy[j] * (t >> shift1);
        }
        v = s >> shift2;
      }
#undef REF
      int off = 1 << (shift3 - 1);
      out[y * w + x] = clampi((v + off) >> shift3, 0, (1 << depth) - 1);
    }
}

static int satd_tile(const int *diff, int stride, int n) {
  int m[8][8], t[8][8];
  for (int y = 0; y < n; y++)
    for (int x = 0; x < n; x++) m[y][x] = diff[y * stride + x];
  /* Sylvester Hadamard: H[i][j] = (-1)^popcount(i & j) */
  for (int y = 0; y < n; y++)
    for (int k = 0; k < n; k++) {
      int s = 0;
      for (int x = 0; x < n; x++) s += (__builtin_popcount(k & x) & 1) ? -m[y][x] : m[y][x];
      t[y][k] = s;
    }
  int sum = 0;
  for (int k = 0; k < n; k++)
    for (int l = 0; l < n; l++) {
      int s = 0;
      for (int y = 0; y < n; y++) s += (__builtin_popcount(l & y) & 1) ? -t[y][k] : t[y][k];
      sum += abs(s);
    }
  return n == 8 ? (sum + 2) >> 2 : (sum + 1) >> 1;
}

/* The SATD core alone: one 8x8 pair, or its four 4x4 quadrants. out[0] is
   the block result and out[1..4] the quadrant results (zero in 8x8 mode). */
void fme_model_satd_core(const int *src, const int *pred, int mode4, int *out) {
  int diff[64];
  for (int i = 0; i < 64; i++) diff[i] = src[i] - pred[i];
  for (int q = 0; q < 4; q++) out[1 + q] = 0;
  if (!mode4) {
    out[0] = satd_tile(diff, 8, 8);
    return;
  }
  out[0] = 0;
  for (int q = 0; q < 4; q++) {
    out[1 + q] = satd_tile(diff + 32 * (q / 2) + 4 * (q % 2), 8, 4);
    out[0] += out[1 + q];
  }
}

/* op: 0 pred luma, 1 SATD luma, 2 pred chroma, 3 refine. Returns the number
   of prediction samples written to pred (Cb then Cr for chroma). */
int fme_model_cmd(int op, int x, int y, int w, int h, int mvx, int mvy, int ctu_x, int ctu_y,
                  int win_x, int win_y, int limited, int limit, int *pred, int *in_window,
                  int *satd) {
  *satd = 0;
  /* A refinement's own result is the SATD command of its centre */
  if (op == 3) {
    int r = fme_model_cmd(1, x, y, w, h, mvx, mvy, ctu_x, ctu_y, win_x, win_y, limited, limit,
                          pred, in_window, satd);
    return r;
  }
  if (op == 2) {
    int cw = w / 2, ch = h / 2;
    int pic_x = 16 * ctu_x + x / 2 + (mvx >> 3), pic_yy = 16 * ctu_y + y / 2 + (mvy >> 3);
    int rx = pic_x - win_x / 2, ry = pic_yy - win_y / 2;
    int ok = rx >= 1 && rx + cw + 2 <= 52 && ry >= 1 && ry + ch + 2 <= 36;
    if (limited && 2 * (pic_x + cw + 1) + 1 >= limit) ok = 0;
    *in_window = ok;
    if (!ok) return 0;
    interpolate(1, win_x, win_y, rx, ry, mvx & 7, mvy & 7, cw, ch, pred);
    interpolate(2, win_x, win_y, rx, ry, mvx & 7, mvy & 7, cw, ch, pred + cw * ch);
    return 2 * cw * ch;
  }
  int pic_x = 32 * ctu_x + x + (mvx >> 2), pic_yy = 32 * ctu_y + y + (mvy >> 2);
  int rx = pic_x - win_x, ry = pic_yy - win_y;
  int ok = rx >= 3 && rx + w + 4 <= 104 && ry >= 3 && ry + h + 4 <= 72;
  if (limited && pic_x + w + 3 >= limit) ok = 0;
  *in_window = ok;
  if (!ok) return 0;
  interpolate(0, win_x, win_y, rx, ry, mvx & 3, mvy & 3, w, h, pred);
  if (op == 0) return w * h;
  int diff[32 * 32];
  for (int j = 0; j < h; j++)
    for (int i = 0; i < w; i++) diff[j * w + i] = src_ctu[y + j][x + i] - pred[j * w + i];
  int tile = (w % 8 == 0 && h % 8 == 0) ? 8 : 4;
  int total = 0;
  for (int j = 0; j < h; j += tile)
    for (int i = 0; i < w; i += tile) total += satd_tile(diff + j * w + i, w, tile);
  *satd = total;
  return 0;
}

/* Refinement: point k = 3 (dy + 1) + (dx + 1) at mv + step (dx, dy), each
   costed as a SATD command, SATD 0 outside the window */
void fme_model_refine(int x, int y, int w, int h, int mvx, int mvy, int quarter, int ctu_x,
                      int ctu_y, int win_x, int win_y, int limited, int limit, int *in_window,
                      int *satd) {
  static int pred[2048];
  int step = quarter ? 1 : 2;
  for (int k = 0; k < 9; k++) {
    int dx = k % 3 - 1, dy = k / 3 - 1;
    fme_model_cmd(1, x, y, w, h, mvx + step * dx, mvy + step * dy, ctu_x, ctu_y, win_x, win_y,
                  limited, limit, pred, &in_window[k], &satd[k]);
  }
}

#ifdef __cplusplus
}
#endif
