/* HEVC intra sample prediction for the alr_intra_pred unit testbench */
#include <stdlib.h>

#ifdef __cplusplus
extern "C" {
#endif

static const int angle_table[35] = {0,   0,   32,  26,  21,  17,  13,  9,  5,  2,  0,  -2,
                                    -5,  -9,  -13, -17, -21, -26, -32, -26, -21, -17, -13, -9,
                                    -5,  -2,  0,   2,   5,   9,   13,  17,  21,  26,  32};
static const int inv_angle_table[35] = {
    0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, -4096, -1638, -910, -630, -482, -390, -315,
    -256, -315, -390, -482, -630, -910, -1638, -4096, 0, 0, 0, 0, 0, 0, 0, 0, 0};

/* The command array holds p[-1][-1] at 64, p[-1][y] at 63 - y and p[x][-1] at
   65 + x. Here left[y + 1] = p[-1][y], top[x + 1] = p[x][-1] and both [0] hold
   the corner. */
void ipred_model(int luma, int log2, int mode, int bd, const int *avail, const int *nbr,
                 int *pred) {
  int n = 1 << log2;
  int left[65], top[65], left_ok[65], top_ok[65];
  for (int i = 0; i <= 2 * n; i++) {
    int li = (i == 0) ? 64 : 64 - i;
    int ti = (i == 0) ? 64 : 64 + i;
    left[i] = nbr[li];
    left_ok[i] = avail[li];
    top[i] = nbr[ti];
    top_ok[i] = avail[ti];
  }

  /* substitution, 8.4.4.2.2: start at p[-1][2N-1], walk up, then right */
  int count = 4 * n + 1;
  int seq[129], seq_ok[129];
  for (int i = 0; i < 2 * n; i++) {
    seq[i] = left[2 * n - i];
    seq_ok[i] = left_ok[2 * n - i];
  }
  seq[2 * n] = left[0];
  seq_ok[2 * n] = left_ok[0];
  for (int i = 1; i <= 2 * n; i++) {
    seq[2 * n + i] = top[i];
    seq_ok[2 * n + i] = top_ok[i];
  }
  int any = 0;
  for (int i = 0; i < count; i++) any |= seq_ok[i];
  if (!any) {
    for (int i = 0; i < count; i++) seq[i] = 1 << (bd - 1);
  } else {
    if (!seq_ok[0]) {
      int k = 1;
      while (!seq_ok[k]) k++;
      seq[0] = seq[k];
    }
    for (int i = 1; i < count; i++)
      if (!seq_ok[i]) seq[i] = seq[i - 1];
  }
  for (int i = 0; i < 2 * n; i++) left[2 * n - i] = seq[i];
  left[0] = top[0] = seq[2 * n];
  for (int i = 1; i <= 2 * n; i++) top[i] = seq[2 * n + i];

  /* filtering, 8.4.4.2.3 */
  int filter = 0;
  if (luma && mode != 1 && n != 4) {
    int d = abs(mode - 26) < abs(mode - 10) ? abs(mode - 26) : abs(mode - 10);
    int thres = n == 8 ? 7 : (n == 16 ? 1 : 0);
    filter = d > thres;
  }
  if (filter) {
    int fl[65], ft[65];
    int strong = n == 32 && abs(left[0] + top[64] - 2 * top[32]) < (1 << (bd - 5)) &&
                 abs(left[0] + left[64] - 2 * left[32]) < (1 << (bd - 5));
    if (strong) {
      fl[0] = ft[0] = left[0];
      for (int i = 0; i < 63; i++) {
        fl[i + 1] = ((63 - i) * left[0] + (i + 1) * left[64] + 32) >> 6;
        ft[i + 1] = ((63 - i) * top[0] + (i + 1) * top[64] + 32) >> 6;
      }
      fl[64] = left[64];
      ft[64] = top[64];
    } else {
      fl[0] = ft[0] = (left[1] + 2 * left[0] + top[1] + 2) >> 2;
      for (int i = 1; i < 2 * n; i++) {
        fl[i] = (left[i + 1] + 2 * left[i] + left[i - 1] + 2) >> 2;
        ft[i] = (top[i + 1] + 2 * top[i] + top[i - 1] + 2) >> 2;
      }
      fl[2 * n] = left[2 * n];
      ft[2 * n] = top[2 * n];
    }
    for (int i = 0; i <= 2 * n; i++) {
      left[i] = fl[i];
      top[i] = ft[i];
    }
  }

  int maxv = (1 << bd) - 1;
  int edge = luma && n < 32;
#define P_LEFT(y) left[(y) + 1]
#define P_TOP(x) top[(x) + 1]
#define P_CORNER left[0]
  if (mode == 0) {
    for (int y = 0; y < n; y++)
      for (int x = 0; x < n; x++)
        pred[y * n + x] = ((n - 1 - x) * P_LEFT(y) + (x + 1) * P_TOP(n) +
                           (n - 1 - y) * P_TOP(x) + (y + 1) * P_LEFT(n) + n) >>
                          (log2 + 1);
    return;
  }
  if (mode == 1) {
    int sum = n;
    for (int i = 0; i < n; i++) sum += P_TOP(i) + P_LEFT(i);
    int dc = sum >> (log2 + 1);
    for (int y = 0; y < n; y++)
      for (int x = 0; x < n; x++) pred[y * n + x] = dc;
    if (edge) {
      pred[0] = (P_LEFT(0) + 2 * dc + P_TOP(0) + 2) >> 2;
      for (int x = 1; x < n; x++) pred[x] = (P_TOP(x) + 3 * dc + 2) >> 2;
      for (int y = 1; y < n; y++) pred[y * n] = (P_LEFT(y) + 3 * dc + 2) >> 2;
    }
    return;
  }
  int angle = angle_table[mode];
  int inv = inv_angle_table[mode];
  int refbuf[3 * 64 + 1];
  int *ref = refbuf + 64;
  if (mode >= 18) {
    for (int x = 0; x <= n; x++) ref[x] = (x == 0) ? P_CORNER : P_TOP(x - 1);
    if (angle < 0) {
      if (((n * angle) >> 5) < -1)
        for (int x = (n * angle) >> 5; x <= -1; x++)
          ref[x] = P_LEFT(-1 + ((x * inv + 128) >> 8));
    } else {
      for (int x = n + 1; x <= 2 * n; x++) ref[x] = P_TOP(x - 1);
    }
    for (int y = 0; y < n; y++) {
      int idx = ((y + 1) * angle) >> 5, fact = ((y + 1) * angle) & 31;
      for (int x = 0; x < n; x++) {
        int v = fact ? ((32 - fact) * ref[x + idx + 1] + fact * ref[x + idx + 2] + 16) >> 5
                     : ref[x + idx + 1];
        if (mode == 26 && edge && x == 0) {
          v = P_TOP(0) + ((P_LEFT(y) - P_CORNER) >> 1);
          v = v < 0 ? 0 : (v > maxv ? maxv : v);
        }
        pred[y * n + x] = v;
      }
    }
  } else {
    for (int x = 0; x <= n; x++) ref[x] = (x == 0) ? P_CORNER : P_LEFT(x - 1);
    if (angle < 0) {
      if (((n * angle) >> 5) < -1)
        for (int x = (n * angle) >> 5; x <= -1; x++)
          ref[x] = P_TOP(-1 + ((x * inv + 128) >> 8));
    } else {
      for (int x = n + 1; x <= 2 * n; x++) ref[x] = P_LEFT(x - 1);
    }
    for (int x = 0; x < n; x++) {
      int idx = ((x + 1) * angle) >> 5, fact = ((x + 1) * angle) & 31;
      for (int y = 0; y < n; y++) {
        int v = fact ? ((32 - fact) * ref[y + idx + 1] + fact * ref[y + idx + 2] + 16) >> 5
                     : ref[y + idx + 1];
        if (mode == 10 && edge && y == 0) {
          v = P_LEFT(0) + ((P_TOP(x) - P_CORNER) >> 1);
          v = v < 0 ? 0 : (v > maxv ? maxv : v);
        }
        pred[y * n + x] = v;
      }
    }
  }
}

#ifdef __cplusplus
}
#endif
