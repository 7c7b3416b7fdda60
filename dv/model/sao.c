/* SAO statistics and parameter choice of one CTU */
#include <stdlib.h>
#include <string.h>

#include "alr_model.h"

typedef struct {
  long long count[48], sum[48]; /* bands 0..31, then class e category k at 32 + 4e + k - 1 */
} sao_stats_t;

static int sign_of(int v) { return (v > 0) - (v < 0); }

/* Counted samples: final deblocked value and neighbourhood while the CTU is in S3 */
static void collect(enc_t *e, const picture_t *dbk, int c, sao_stats_t *st) {
  static const int dx[4][2] = {{-1, 1}, {0, 0}, {-1, 1}, {1, -1}};
  static const int dy[4][2] = {{0, 0}, {-1, 1}, {-1, 1}, {-1, 1}};
  static const int category[5] = {1, 2, 0, 3, 4};
  int sh = c ? 1 : 0, size = CTU_SIZE >> sh, limit = c ? 12 : 26;
  int pw = e->src.width >> sh, ph = e->src.height >> sh;
  int x0 = e->ctu_x * size, y0 = e->ctu_y * size;
  int x_end = e->ctu_x == e->ctu_cols - 1 ? size - 1 : limit;
  int y_end = e->ctu_y == e->ctu_rows - 1 ? size - 1 : limit;
  int stride = dbk->stride[c];
  const uint16_t *d = dbk->plane[c];

  memset(st, 0, sizeof(*st));
  for (int y = y0; y <= y0 + y_end && y < ph; y++)
    for (int x = x0; x <= x0 + x_end && x < pw; x++) {
      int v = d[y * stride + x];
      int diff = e->src.plane[c][y * e->src.stride[c] + x] - v;
      int band = v >> (e->bit_depth - 5);
      st->count[band]++;
      st->sum[band] += diff;
      for (int k = 0; k < 4; k++) {
        int ax = x + dx[k][0], ay = y + dy[k][0], bx = x + dx[k][1], by = y + dy[k][1];
        if (ax < 0 || ay < 0 || bx < 0 || by < 0 || ax >= pw || bx >= pw || ay >= ph || by >= ph)
          continue;
        int s = sign_of(v - d[ay * stride + ax]) + sign_of(v - d[by * stride + bx]);
        int cat = category[s + 2];
        if (!cat) continue;
        st->count[32 + 4 * k + cat - 1]++;
        st->sum[32 + 4 * k + cat - 1] += diff;
      }
    }
}

static int offset_bins(int m, int offset_max) { return m < offset_max ? m + 1 : offset_max; }

/* Cheapest offset of one category; returns its cost and sets the signed offset */
static long long category_cost(long long n, long long s, int kind, int offset_max, long long lambda,
                               int *offset) {
  long long t;
  if (kind == 0)
    t = llabs(s);
  else if (kind == 1)
    t = s > 0 ? s : 0;
  else
    t = s < 0 ? -s : 0;
  long long best = 0;
  int best_m = 0;
  for (int m = 0; m <= offset_max; m++) {
    long long cost = 64 * (n * m * m - 2 * m * t) + lambda * offset_bins(m, offset_max);
    if (kind == 0 && m > 0) cost += lambda;
    if (m == 0 || cost < best) {
      best = cost;
      best_m = m;
    }
  }
  if (kind == 0)
    *offset = s < 0 ? -best_m : best_m;
  else
    *offset = kind == 1 ? best_m : -best_m;
  return best;
}

/* Offset cost of one component for every candidate type: off, band, edge 0..3 */
static void component_costs(const sao_stats_t *st, int offset_max, long long lambda,
                            long long cost[6], sao_comp_t cand[6]) {
  long long band_cost[32];
  int band_offset[32];
  memset(cand, 0, sizeof(sao_comp_t) * 6);
  cost[0] = 0;

  for (int b = 0; b < 32; b++)
    band_cost[b] = category_cost(st->count[b], st->sum[b], 0, offset_max, lambda, &band_offset[b]);
  cand[1].type = SAO_BAND;
  for (int p = 0; p < 32; p++) {
    long long sum = 0;
    for (int i = 0; i < 4; i++) sum += band_cost[(p + i) & 31];
    if (p == 0 || sum < cost[1]) {
      cost[1] = sum;
      cand[1].band_pos = p;
    }
  }
  for (int i = 0; i < 4; i++) cand[1].offset[i] = band_offset[(cand[1].band_pos + i) & 31];
  cost[1] += 5 * lambda;

  for (int k = 0; k < 4; k++) {
    cand[2 + k].type = SAO_EDGE;
    cand[2 + k].eo_class = k;
    cost[2 + k] = 0;
    for (int i = 0; i < 4; i++) {
      int idx = 32 + 4 * k + i;
      cost[2 + k] += category_cost(st->count[idx], st->sum[idx], i < 2 ? 1 : 2, offset_max, lambda,
                                   &cand[2 + k].offset[i]);
    }
  }
}

/* Distortion change of parameters p on the statistics, in squared sample error */
static long long apply_distortion(const sao_stats_t *st, const sao_comp_t *p) {
  long long d = 0;
  if (p->type == SAO_OFF) return 0;
  for (int i = 0; i < 4; i++) {
    int idx = p->type == SAO_BAND ? (p->band_pos + i) & 31 : 32 + 4 * p->eo_class + i;
    long long o = p->offset[i];
    d += st->count[idx] * o * o - 2 * o * st->sum[idx];
  }
  return d;
}

static const int type_bins[6] = {1, 2, 4, 4, 4, 4};

void sao_ctu(enc_t *e) {
  sao_t *s = &e->ctu.sao;
  sao_stats_t st[3];
  long long cost[3][6];
  sao_comp_t cand[3][6];
  int offset_max = (1 << (e->bit_depth - 5)) - 1;
  int x0 = e->ctu_x * CTU_SIZE, y0 = e->ctu_y * CTU_SIZE;
  long long lambda = md_lambda_of(blk_at(e, x0, y0)->qp + e->qp_bd_offset);

  memset(s, 0, sizeof(*s));
  deblock_window(e, &e->dbk_work, x0, y0);
  for (int c = 0; c < 3; c++) {
    collect(e, &e->dbk_work, c, &st[c]);
    component_costs(&st[c], offset_max, lambda, cost[c], cand[c]);
  }

  /* luma type, then the shared chroma type */
  int luma = 0, chroma = 0;
  long long j_luma = 0, j_chroma = 0;
  for (int t = 0; t < 6; t++) {
    long long jy = cost[0][t] + lambda * type_bins[t];
    long long jc = cost[1][t] + cost[2][t] + lambda * type_bins[t];
    if (t == 0 || jy < j_luma) {
      j_luma = jy;
      luma = t;
    }
    if (t == 0 || jc < j_chroma) {
      j_chroma = jc;
      chroma = t;
    }
  }
  s->comp[0] = cand[0][luma];
  s->comp[1] = cand[1][chroma];
  s->comp[2] = cand[2][chroma];

  /* merge candidates */
  int left = e->ctu_x > 0, up = e->ctu_y > 0;
  long long j_best = j_luma + j_chroma + lambda * (left + up);
  const sao_t *merged = NULL;
  int merge_left = 0;
  for (int k = 0; k < 2; k++) {
    if (!(k ? up : left)) continue;
    const sao_t *p = &e->sao_map[e->ctu_idx - (k ? e->ctu_cols : 1)];
    long long d = 0;
    for (int c = 0; c < 3; c++) d += apply_distortion(&st[c], &p->comp[c]);
    long long j = 64 * d + lambda * (k ? left + 1 : 1);
    if (j < j_best) {
      j_best = j;
      merged = p;
      merge_left = !k;
    }
  }
  if (merged) {
    *s = *merged;
    s->merge_left = merge_left;
    s->merge_up = !merge_left;
  }
}
