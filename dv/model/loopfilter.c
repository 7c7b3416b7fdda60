/* Deblocking filter and SAO of a whole picture */
#include <stdlib.h>
#include <string.h>

#include "alr_model.h"

static const int beta_table[52] = {0,  0,  0,  0,  0,  0,  0,  0,  0,  0,  0,  0,  0,
                                   0,  0,  0,  6,  7,  8,  9,  10, 11, 12, 13, 14, 15,
                                   16, 17, 18, 20, 22, 24, 26, 28, 30, 32, 34, 36, 38,
                                   40, 42, 44, 46, 48, 50, 52, 54, 56, 58, 60, 62, 64};

static const int tc_table[54] = {0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,  0,  0,  0,  0,  0,  0,  0,
                                 1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 2,  2,  2,  3,  3,  3,  3,  4,
                                 4, 4, 5, 5, 6, 6, 7, 8, 9, 10, 11, 13, 14, 16, 18, 20, 22, 24};

/* Boundary strength of the edge between blocks p and q */
static int boundary_strength(const blk_t *p, const blk_t *q, int tu_edge) {
  if (p->pred == PRED_INTRA || q->pred == PRED_INTRA) return 2;
  if (tu_edge && (p->nz || q->nz)) return 1;
  if (abs(p->mv.x - q->mv.x) >= 4 || abs(p->mv.y - q->mv.y) >= 4) return 1;
  return 0;
}

/* Filters one 4-sample luma segment; s points at q0, step crosses the edge,
   along runs along it */
static void luma_segment(uint16_t *s, int step, int along, int bs, int qp, int bd) {
  int maxv = (1 << bd) - 1;
  int q_beta = clip3(0, 51, qp);
  int beta = beta_table[q_beta] * (1 << (bd - 8));
  int q_tc = clip3(0, 53, qp + 2 * (bs - 1));
  int tc = tc_table[q_tc] * (1 << (bd - 8));
#define P(i, k) ((int)s[(k) * along - ((i) + 1) * step])
#define Q(i, k) ((int)s[(k) * along + (i) * step])
  int dp0 = abs(P(2, 0) - 2 * P(1, 0) + P(0, 0));
  int dp3 = abs(P(2, 3) - 2 * P(1, 3) + P(0, 3));
  int dq0 = abs(Q(2, 0) - 2 * Q(1, 0) + Q(0, 0));
  int dq3 = abs(Q(2, 3) - 2 * Q(1, 3) + Q(0, 3));
  int d = dp0 + dq0 + dp3 + dq3;
  if (d >= beta) return;
  int strong = 1;
  for (int k = 0; k < 4; k += 3) {
    int dpq = 2 * (k ? dp3 + dq3 : dp0 + dq0);
    strong &= dpq < (beta >> 2) && abs(P(3, k) - P(0, k)) + abs(Q(0, k) - Q(3, k)) < (beta >> 3) &&
              abs(P(0, k) - Q(0, k)) < ((5 * tc + 1) >> 1);
  }
  int de_p = dp0 + dp3 < ((beta + (beta >> 1)) >> 3);
  int de_q = dq0 + dq3 < ((beta + (beta >> 1)) >> 3);
  for (int k = 0; k < 4; k++) {
    int p0 = P(0, k), p1 = P(1, k), p2 = P(2, k), p3 = P(3, k);
    int q0 = Q(0, k), q1 = Q(1, k), q2 = Q(2, k), q3 = Q(3, k);
    uint16_t *o = s + k * along;
    if (strong) {
      o[-1 * step] = (uint16_t)clip3(p0 - 2 * tc, p0 + 2 * tc, (p2 + 2 * p1 + 2 * p0 + 2 * q0 + q1 + 4) >> 3);
      o[-2 * step] = (uint16_t)clip3(p1 - 2 * tc, p1 + 2 * tc, (p2 + p1 + p0 + q0 + 2) >> 2);
      o[-3 * step] = (uint16_t)clip3(p2 - 2 * tc, p2 + 2 * tc, (2 * p3 + 3 * p2 + p1 + p0 + q0 + 4) >> 3);
      o[0] = (uint16_t)clip3(q0 - 2 * tc, q0 + 2 * tc, (p1 + 2 * p0 + 2 * q0 + 2 * q1 + q2 + 4) >> 3);
      o[step] = (uint16_t)clip3(q1 - 2 * tc, q1 + 2 * tc, (p0 + q0 + q1 + q2 + 2) >> 2);
      o[2 * step] = (uint16_t)clip3(q2 - 2 * tc, q2 + 2 * tc, (p0 + q0 + q1 + 3 * q2 + 2 * q3 + 4) >> 3);
    } else {
      int delta = (9 * (q0 - p0) - 3 * (q1 - p1) + 8) >> 4;
      if (abs(delta) >= tc * 10) continue;
      delta = clip3(-tc, tc, delta);
      o[-1 * step] = (uint16_t)clip3(0, maxv, p0 + delta);
      o[0] = (uint16_t)clip3(0, maxv, q0 - delta);
      if (de_p) {
        int dp = clip3(-(tc >> 1), tc >> 1, (((p2 + p0 + 1) >> 1) - p1 + delta) >> 1);
        o[-2 * step] = (uint16_t)clip3(0, maxv, p1 + dp);
      }
      if (de_q) {
        int dq = clip3(-(tc >> 1), tc >> 1, (((q2 + q0 + 1) >> 1) - q1 - delta) >> 1);
        o[step] = (uint16_t)clip3(0, maxv, q1 + dq);
      }
    }
  }
#undef P
#undef Q
}

static void chroma_segment(uint16_t *s, int step, int along, int qp_c, int bd) {
  int maxv = (1 << bd) - 1;
  int q_tc = clip3(0, 53, qp_c + 2);
  int tc = tc_table[q_tc] * (1 << (bd - 8));
  for (int k = 0; k < 4; k++) {
    uint16_t *o = s + k * along;
    int p0 = o[-step], p1 = o[-2 * step], q0 = o[0], q1 = o[step];
    int delta = clip3(-tc, tc, ((((q0 - p0) * 4) + p1 - q1 + 4) >> 3));
    o[-step] = (uint16_t)clip3(0, maxv, p0 + delta);
    o[0] = (uint16_t)clip3(0, maxv, q0 - delta);
  }
}

/* Filters the edges of one direction whose segments start inside [x_lo, x_hi) x [y_lo, y_hi) */
static void deblock_direction(enc_t *e, picture_t *pic, int vertical, int x_lo, int y_lo, int x_hi,
                              int y_hi) {
  int w = pic->width, h = pic->height, bd = e->bit_depth;
  uint8_t *bs_map = calloc((size_t)(w / 4 + 1) * (h / 4 + 1), 1);
  int bs_stride = w / 4 + 1;

  if (x_hi > w) x_hi = w;
  if (y_hi > h) y_hi = h;

  /* strengths on the 8x8 grid, per 4-sample segment */
  for (int y = y_lo; y < y_hi; y += 4)
    for (int x = x_lo; x < x_hi; x += 4) {
      int edge_pos = vertical ? x : y;
      if (edge_pos == 0 || edge_pos % 8) continue;
      blk_t *q = blk_at(e, x, y);
      blk_t *p = vertical ? blk_at(e, x - 1, y) : blk_at(e, x, y - 1);
      int tu = vertical ? q->tu_edge_v : q->tu_edge_h;
      int pu = vertical ? q->pu_edge_v : q->pu_edge_h;
      if (!tu && !pu) continue;
      bs_map[(y / 4) * bs_stride + x / 4] = (uint8_t)boundary_strength(p, q, tu);
    }

  /* luma */
  int ls = pic->stride[0];
  for (int y = y_lo; y < y_hi; y += 4)
    for (int x = x_lo; x < x_hi; x += 4) {
      int bs = bs_map[(y / 4) * bs_stride + x / 4];
      if (!bs) continue;
      blk_t *q = blk_at(e, x, y);
      blk_t *p = vertical ? blk_at(e, x - 1, y) : blk_at(e, x, y - 1);
      int qp = (q->qp + p->qp + 1) >> 1;
      uint16_t *s = pic->plane[0] + y * ls + x;
      luma_segment(s, vertical ? 1 : ls, vertical ? ls : 1, bs, qp, bd);
    }

  /* chroma edges on the 8x8 chroma grid with bS 2 */
  for (int c = 1; c < 3; c++) {
    int cs = pic->stride[c];
    for (int y = y_lo / 2; y < y_hi / 2; y += 4)
      for (int x = x_lo / 2; x < x_hi / 2; x += 4) {
        int edge_pos = vertical ? x : y;
        if (edge_pos == 0 || edge_pos % 8) continue;
        int lx = x * 2, ly = y * 2;
        int bs = bs_map[(ly / 4) * bs_stride + lx / 4];
        if (bs != 2) continue;
        blk_t *q = blk_at(e, lx, ly);
        blk_t *p = vertical ? blk_at(e, lx - 1, ly) : blk_at(e, lx, ly - 1);
        int qpi = (q->qp + p->qp + 1) >> 1;
        int qpc = chroma_qp(qpi, e->qp_bd_offset);
        uint16_t *s = pic->plane[c] + y * cs + x;
        chroma_segment(s, vertical ? 1 : cs, vertical ? cs : 1, qpc, bd);
      }
  }
  free(bs_map);
}

void deblock_picture(enc_t *e, picture_t *pic) {
  deblock_direction(e, pic, 1, 0, 0, pic->width, pic->height);
  deblock_direction(e, pic, 0, 0, 0, pic->width, pic->height);
}

/* Deblocks the neighbourhood of the CTU at luma (x0, y0) from the reconstruction
   into work. Samples that still wait for the next CTU or row come out wrong and
   must not be read. */
void deblock_window(enc_t *e, picture_t *work, int x0, int y0) {
  int xa = x0 - 16 > 0 ? x0 - 16 : 0, ya = y0 - 16 > 0 ? y0 - 16 : 0;
  int xb = x0 + 48 < e->rec.width ? x0 + 48 : e->rec.width;
  int yb = y0 + 48 < e->rec.height ? y0 + 48 : e->rec.height;
  for (int c = 0; c < 3; c++) {
    int sh = c ? 1 : 0, stride = e->rec.stride[c];
    for (int y = ya >> sh; y < yb >> sh; y++)
      memcpy(work->plane[c] + y * stride + (xa >> sh), e->rec.plane[c] + y * stride + (xa >> sh),
             sizeof(uint16_t) * ((xb - xa) >> sh));
  }
  if (!e->cfg->dbk) return;

  /* edges whose taps stay inside the copy */
  int ex = xa > 0 ? xa + 8 : 0, ey = ya > 0 ? ya + 8 : 0;
  int fx = xb < e->rec.width ? xb - 8 : xb, fy = yb < e->rec.height ? yb - 8 : yb;
  deblock_direction(e, work, 1, ex, ya, fx, yb);
  deblock_direction(e, work, 0, ex, ey, fx, fy);
}

/* SAO of every CTU from the deblocked picture in into out */
void sao_picture(enc_t *e, const picture_t *in, picture_t *out) {
  int bd = e->bit_depth;
  int maxv = (1 << bd) - 1;
  int shift = bd - 5;
  static const int eo_dx[4][2] = {{-1, 1}, {0, 0}, {-1, 1}, {1, -1}};
  static const int eo_dy[4][2] = {{0, 0}, {-1, 1}, {-1, 1}, {-1, 1}};

  for (int c = 0; c < 3; c++)
    memcpy(out->plane[c], in->plane[c],
           sizeof(uint16_t) * in->stride[c] * (c ? in->height / 2 : in->height));
  for (int ry = 0; ry < e->ctu_rows; ry++)
    for (int rx = 0; rx < e->ctu_cols; rx++) {
      const sao_t *s = &e->sao_map[ry * e->ctu_cols + rx];
      for (int c = 0; c < 3; c++) {
        const sao_comp_t *p = &s->comp[c];
        int type = c == 2 ? s->comp[1].type : p->type;
        if (type == SAO_OFF) continue;
        int eo = c == 2 ? s->comp[1].eo_class : p->eo_class;
        int size = c ? CTU_SIZE / 2 : CTU_SIZE;
        int pw = c ? in->width / 2 : in->width, ph = c ? in->height / 2 : in->height;
        int stride = in->stride[c];
        for (int y = ry * size; y < (ry + 1) * size && y < ph; y++)
          for (int x = rx * size; x < (rx + 1) * size && x < pw; x++) {
            int v = in->plane[c][y * stride + x];
            int off = 0;
            if (type == SAO_BAND) {
              int band = v >> shift;
              for (int k = 0; k < 4; k++)
                if (band == ((p->band_pos + k) & 31)) off = p->offset[k];
            } else {
              int ax = x + eo_dx[eo][0], ay = y + eo_dy[eo][0];
              int bx = x + eo_dx[eo][1], by = y + eo_dy[eo][1];
              if (ax < 0 || ay < 0 || bx < 0 || by < 0 || ax >= pw || bx >= pw || ay >= ph || by >= ph)
                continue;
              int a = in->plane[c][ay * stride + ax], b = in->plane[c][by * stride + bx];
              int sign_a = (v > a) - (v < a), sign_b = (v > b) - (v < b);
              int edge = 2 + sign_a + sign_b;
              static const int remap[5] = {1, 2, 0, 3, 4};
              int idx = remap[edge];
              if (idx) off = p->offset[idx - 1];
            }
            out->plane[c][y * stride + x] = (uint16_t)clip3(0, maxv, v + off);
          }
      }
    }
}
