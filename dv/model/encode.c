/* CU reconstruction, QP derivation and per-block bookkeeping */
#include <stdlib.h>
#include <string.h>

#include "alr_model.h"

unsigned rnd(enc_t *e) {
  e->rng ^= e->rng << 13;
  e->rng ^= e->rng >> 17;
  e->rng ^= e->rng << 5;
  return e->rng;
}

blk_t *blk_at(enc_t *e, int x, int y) { return &e->blk[(y >> 2) * e->blk_stride + (x >> 2)]; }

int in_picture(enc_t *e, int x, int y) {
  return x >= 0 && y >= 0 && x < e->src.width && y < e->src.height;
}

int num_parts(int part) {
  if (part == PART_2Nx2N) return 1;
  if (part == PART_NxN) return 4;
  return 2;
}

void part_geometry(int part, int n, int idx, int *x, int *y, int *w, int *h) {
  int q = n / 4;
  *x = 0;
  *y = 0;
  *w = n;
  *h = n;
  switch (part) {
    case PART_2NxN: *h = n / 2; *y = idx * n / 2; break;
    case PART_Nx2N: *w = n / 2; *x = idx * n / 2; break;
    case PART_NxN:
      *w = *h = n / 2;
      *x = (idx & 1) * n / 2;
      *y = (idx >> 1) * n / 2;
      break;
    case PART_2NxnU: *h = idx ? n - q : q; *y = idx ? q : 0; break;
    case PART_2NxnD: *h = idx ? q : n - q; *y = idx ? n - q : 0; break;
    case PART_nLx2N: *w = idx ? n - q : q; *x = idx ? q : 0; break;
    case PART_nRx2N: *w = idx ? q : n - q; *x = idx ? n - q : 0; break;
    default: break;
  }
}

int chroma_mode_of(int chroma_pred_mode, int luma_mode) {
  static const int fixed[4] = {0, 26, 10, 1};
  if (chroma_pred_mode == 4) return luma_mode;
  return fixed[chroma_pred_mode] == luma_mode ? 34 : fixed[chroma_pred_mode];
}

/* Three most probable modes of the PU at (x, y) */
void intra_mpm(enc_t *e, int x, int y, int *cand) {
  int a = 1, b = 1;
  if (in_picture(e, x - 1, y)) {
    blk_t *n = blk_at(e, x - 1, y);
    if (n->recon && n->pred == PRED_INTRA) a = n->intra_mode;
  }
  if (in_picture(e, x, y - 1) && ((y - 1) >> CTU_LOG2) == (y >> CTU_LOG2)) {
    blk_t *n = blk_at(e, x, y - 1);
    if (n->recon && n->pred == PRED_INTRA) b = n->intra_mode;
  }
  if (a == b) {
    if (a < 2) {
      cand[0] = 0;
      cand[1] = 1;
      cand[2] = 26;
    } else {
      cand[0] = a;
      cand[1] = 2 + ((a + 29) % 32);
      cand[2] = 2 + ((a - 2 + 1) % 32);
    }
  } else {
    cand[0] = a;
    cand[1] = b;
    cand[2] = (a != 0 && b != 0) ? 0 : (a != 1 && b != 1) ? 1 : 26;
  }
}

/* qPY_PRED of the quantization group at (xqg, yqg) */
int qp_pred(enc_t *e, int xqg, int yqg) {
  int prev = e->qp_prev;
  int ctu_x = xqg >> CTU_LOG2, ctu_y = yqg >> CTU_LOG2;
  int qa = prev, qb = prev;
  if (in_picture(e, xqg - 1, yqg) && ((xqg - 1) >> CTU_LOG2) == ctu_x) qa = blk_at(e, xqg - 1, yqg)->qp;
  if (in_picture(e, xqg, yqg - 1) && ((yqg - 1) >> CTU_LOG2) == ctu_y) qb = blk_at(e, xqg, yqg - 1)->qp;
  return (qa + qb + 1) >> 1;
}

/* Residual path of one block: transform, quantize, reconstruct in place */
static int code_block(enc_t *e, int comp, int x, int y, int log2, int qp, int intra, int dst,
                      const int *pred, int16_t *levels, int level_stride) {
  int n = 1 << log2;
  int bd = e->bit_depth;
  int maxv = (1 << bd) - 1;
  int resid[32 * 32], coef[32 * 32];
  int16_t q[32 * 32];
  int sstride = e->src.stride[comp], rstride = e->rec.stride[comp];
  uint16_t *s = e->src.plane[comp], *r = e->rec.plane[comp];
  int pw = comp ? e->src.width / 2 : e->src.width, ph = comp ? e->src.height / 2 : e->src.height;
  int nz = 0;

  for (int j = 0; j < n; j++)
    for (int i = 0; i < n; i++) {
      int sx = clip3(0, pw - 1, x + i), sy = clip3(0, ph - 1, y + j);
      resid[j * n + i] = s[sy * sstride + sx] - pred[j * n + i];
    }
  fwd_transform(resid, coef, log2, dst, bd);
  quantize(coef, q, log2, qp, bd, intra);
  if (e->force_zero) memset(q, 0, sizeof(int16_t) * n * n);
  for (int i = 0; i < n * n; i++) nz |= q[i] != 0;
  if (nz) {
    dequantize(q, coef, log2, qp, bd);
    inv_transform(coef, resid, log2, dst, bd);
  } else {
    memset(resid, 0, sizeof(int) * n * n);
  }
  for (int j = 0; j < n; j++)
    for (int i = 0; i < n; i++) {
      levels[j * level_stride + i] = q[j * n + i];
      if (x + i < pw && y + j < ph)
        r[(y + j) * rstride + x + i] = (uint16_t)clip3(0, maxv, pred[j * n + i] + resid[j * n + i]);
    }
  return nz;
}

static void store_pred(int w, int h, const int *pred, int *dst_buf, int buf_stride) {
  for (int j = 0; j < h; j++)
    for (int i = 0; i < w; i++) dst_buf[j * buf_stride + i] = pred[j * w + i];
}

static void sub_block(const int *buf, int stride, int x, int y, int n, int *out) {
  for (int j = 0; j < n; j++)
    for (int i = 0; i < n; i++) out[j * n + i] = buf[(y + j) * stride + x + i];
}

/* Reconstructs the CU whose decisions are filled in, and sets its CBFs,
   QP delta and QpY. target_qp is the quantizer target of the CU. */
void cu_reconstruct(enc_t *e, cu_t *cu, int target_qp) {
  int n = 1 << cu->log2_size;
  int x0 = e->ctu_x * CTU_SIZE + cu->x8 * 8;
  int y0 = e->ctu_y * CTU_SIZE + cu->y8 * 8;
  int xc = x0 / 2, yc = y0 / 2;
  int intra = cu->pred == PRED_INTRA;
  int pred[32 * 32];
  int qp_min = -(26 + e->qp_bd_offset / 2), qp_max = 25 + e->qp_bd_offset / 2;

  /* quantization group */
  if ((x0 & (e->qg_size - 1)) == 0 && (y0 & (e->qg_size - 1)) == 0) {
    e->qg_pred = qp_pred(e, x0, y0);
    e->qg_delta_coded = 0;
    e->qg_qp = e->qg_pred;
  }
  int qp = e->qg_delta_coded ? e->qg_qp : e->qg_pred + clip3(qp_min, qp_max, target_qp - e->qg_pred);
  qp = clip3(-e->qp_bd_offset, 51, qp);
  int qpc = chroma_qp(qp, e->qp_bd_offset) + e->qp_bd_offset;
  int qpl = qp + e->qp_bd_offset;

  memset(cu->coef, 0, sizeof(cu->coef));
  memset(cu->cbf_luma, 0, sizeof(cu->cbf_luma));
  memset(cu->cbf_cb, 0, sizeof(cu->cbf_cb));
  memset(cu->cbf_cr, 0, sizeof(cu->cbf_cr));

  if (intra) {
    int parts = cu->part == PART_NxN ? 4 : 1;
    int tlog2 = parts == 4 ? cu->log2_size - 1 : cu->log2_size;
    int tn = 1 << tlog2;
    for (int p = 0; p < parts; p++) {
      int px = x0 + (p & 1) * tn * (parts == 4), py = y0 + (p >> 1) * tn * (parts == 4);
      intra_predict(e, 0, px, py, tlog2, cu->luma_mode[p], pred);
      cu->cbf_luma[p] = code_block(e, 0, px, py, tlog2, qpl, 1, tlog2 == 2, pred,
                                   cu->coef[0] + (py - y0) * n + (px - x0), n);
      for (int j = py; j < py + tn; j += 4)
        for (int i = px; i < px + tn; i += 4)
          if (in_picture(e, i, j)) {
            blk_t *b = blk_at(e, i, j);
            b->recon = 1;
            b->pred = PRED_INTRA;
            b->intra_mode = (uint8_t)cu->luma_mode[p];
          }
    }
    int clog2 = cu->log2_size - 1 < 2 ? 2 : cu->log2_size - 1;
    cu->chroma_mode = chroma_mode_of(cu->chroma_pred_mode, cu->luma_mode[0]);
    intra_predict(e, 1, xc, yc, clog2, cu->chroma_mode, pred);
    cu->cbf_cb[0] = code_block(e, 1, xc, yc, clog2, qpc, 1, 0, pred, cu->coef[1], n / 2);
    intra_predict(e, 2, xc, yc, clog2, cu->chroma_mode, pred);
    cu->cbf_cr[0] = code_block(e, 2, xc, yc, clog2, qpc, 1, 0, pred, cu->coef[2], n / 2);
  } else {
    int pred_y[32 * 32], pred_cb[16 * 16], pred_cr[16 * 16];
    int parts = num_parts(cu->part);
    for (int p = 0; p < parts; p++) {
      int px, py, pw, ph;
      part_geometry(cu->part, n, p, &px, &py, &pw, &ph);
      inter_predict(e, 0, x0 + px, y0 + py, pw, ph, cu->mv[p], pred);
      store_pred(pw, ph, pred, pred_y + py * n + px, n);
      inter_predict(e, 1, xc + px / 2, yc + py / 2, pw / 2, ph / 2, cu->mv[p], pred);
      store_pred(pw / 2, ph / 2, pred, pred_cb + (py / 2) * (n / 2) + px / 2, n / 2);
      inter_predict(e, 2, xc + px / 2, yc + py / 2, pw / 2, ph / 2, cu->mv[p], pred);
      store_pred(pw / 2, ph / 2, pred, pred_cr + (py / 2) * (n / 2) + px / 2, n / 2);
    }
    if (cu->pred == PRED_SKIP) e->force_zero = 1;
    int split = cu->part != PART_2Nx2N;
    int tlog2 = split ? cu->log2_size - 1 : cu->log2_size;
    int tn = 1 << tlog2;
    int tus = split ? 4 : 1;
    for (int t = 0; t < tus; t++) {
      int tx = (t & 1) * tn * split, ty = (t >> 1) * tn * split;
      sub_block(pred_y, n, tx, ty, tn, pred);
      cu->cbf_luma[t] = code_block(e, 0, x0 + tx, y0 + ty, tlog2, qpl, 0, 0, pred,
                                   cu->coef[0] + ty * n + tx, n);
    }
    if (tlog2 > 2) {
      for (int t = 0; t < tus; t++) {
        int tx = (t & 1) * tn / 2 * split, ty = (t >> 1) * tn / 2 * split;
        sub_block(pred_cb, n / 2, tx, ty, tn / 2, pred);
        cu->cbf_cb[t] = code_block(e, 1, xc + tx, yc + ty, tlog2 - 1, qpc, 0, 0, pred,
                                 cu->coef[1] + ty * (n / 2) + tx, n / 2);
        sub_block(pred_cr, n / 2, tx, ty, tn / 2, pred);
        cu->cbf_cr[t] = code_block(e, 2, xc + tx, yc + ty, tlog2 - 1, qpc, 0, 0, pred,
                                 cu->coef[2] + ty * (n / 2) + tx, n / 2);
      }
    } else {
      cu->cbf_cb[0] = code_block(e, 1, xc, yc, 2, qpc, 0, 0, pred_cb, cu->coef[1], n / 2);
      cu->cbf_cr[0] = code_block(e, 2, xc, yc, 2, qpc, 0, 0, pred_cr, cu->coef[2], n / 2);
    }
    e->force_zero = 0;
  }

  /* CBF summary and QP */
  int any = cu_any_cbf(cu);
  cu->root_cbf = intra ? 0 : any;
  cu->qpd_coded = 0;
  cu->qp_delta = 0;
  if (any && !e->qg_delta_coded) {
    cu->qpd_coded = 1;
    cu->qp_delta = qp - e->qg_pred;
    e->qg_delta_coded = 1;
    e->qg_qp = qp;
  }
  cu->qp_y = e->qg_delta_coded ? e->qg_qp : e->qg_pred;
  if (!intra && !any && cu->part == PART_2Nx2N && cu->merge_flag[0]) cu->pred = PRED_SKIP;
  if (any && cu->qp_y != qp) {
    fprintf(stderr, "internal error: CU quantized at QP %d but QpY is %d\n", qp, cu->qp_y);
    exit(2);
  }
  e->qp_prev = cu->qp_y;
  cu_mark(e, cu);
}

int cu_any_cbf(const cu_t *cu) {
  int any = 0;
  for (int t = 0; t < 4; t++) any |= cu->cbf_luma[t] | cu->cbf_cb[t] | cu->cbf_cr[t];
  return any;
}

/* Records prediction, edges, QP and coded state of the CU in the block map */
void cu_mark(enc_t *e, cu_t *cu) {
  int n = 1 << cu->log2_size;
  int x0 = e->ctu_x * CTU_SIZE + cu->x8 * 8;
  int y0 = e->ctu_y * CTU_SIZE + cu->y8 * 8;
  int depth = CTU_LOG2 - cu->log2_size;
  int parts = cu->pred == PRED_INTRA ? 1 : num_parts(cu->part);

  for (int j = 0; j < n; j += 4)
    for (int i = 0; i < n; i += 4) {
      if (!in_picture(e, x0 + i, y0 + j)) continue;
      blk_t *b = blk_at(e, x0 + i, y0 + j);
      b->coded = 1;
      b->recon = 1;
      b->pred = (uint8_t)cu->pred;
      b->depth = (uint8_t)depth;
      b->qp = (int8_t)cu->qp_y;
      b->tu_edge_v = b->tu_edge_h = b->pu_edge_v = b->pu_edge_h = 0;
      if (cu->pred != PRED_INTRA) {
        b->intra_mode = 1;
        for (int p = 0; p < parts; p++) {
          int px, py, pw, ph;
          part_geometry(cu->part, n, p, &px, &py, &pw, &ph);
          if (i >= px && i < px + pw && j >= py && j < py + ph) {
            b->mv = cu->mv[p];
            b->pu_edge_v = i == px;
            b->pu_edge_h = j == py;
          }
        }
      } else {
        b->mv = (mv_t){0, 0};
      }

      /* transform units */
      int split = (cu->pred == PRED_INTRA && cu->part == PART_NxN) ||
                  (cu->pred == PRED_INTER && cu->part != PART_2Nx2N);
      int tn = split ? n / 2 : n;
      int t = split ? (j >= tn) * 2 + (i >= tn) : 0;
      b->tu_edge_v = (i % tn) == 0;
      b->tu_edge_h = (j % tn) == 0;
      b->nz = (uint8_t)(cu->pred != PRED_SKIP && cu->cbf_luma[t]);
    }
}
