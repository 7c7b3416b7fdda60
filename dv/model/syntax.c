/* CTU syntax: SAO parameters, coding quadtree, CUs and residuals */
#include <stdlib.h>

#include "alr_model.h"
#include "cabac_ctx.h"

#define BIN(ctx, v) cabac_bin(&e->cabac, (ctx), (v))
#define BYPASS(v) cabac_bypass(&e->cabac, (v))

static void bypass_bits(enc_t *e, uint32_t v, int n) { cabac_bypass_bits(&e->cabac, v, n); }

static void exp_golomb(enc_t *e, unsigned v, int k) {
  while (v >= (1u << k)) {
    BYPASS(1);
    v -= 1u << k;
    k++;
  }
  BYPASS(0);
  bypass_bits(e, v, k);
}

/* SAO */
void code_sao(enc_t *e, const sao_t *s, int rx, int ry) {
  int cmax = (1 << ((e->bit_depth < 10 ? e->bit_depth : 10) - 5)) - 1;
  if (rx > 0) BIN(CTX_SAO_MERGE, s->merge_left);
  if (ry > 0 && !s->merge_left) BIN(CTX_SAO_MERGE, s->merge_up);
  if (s->merge_left || s->merge_up) return;
  for (int c = 0; c < 3; c++) {
    const sao_comp_t *p = &s->comp[c];
    if (c < 2) {
      BIN(CTX_SAO_TYPE, p->type != SAO_OFF);
      if (p->type != SAO_OFF) BYPASS(p->type == SAO_EDGE);
    }
    int type = c == 2 ? s->comp[1].type : p->type;
    if (type == SAO_OFF) continue;
    for (int i = 0; i < 4; i++) {
      int a = abs(p->offset[i]);
      for (int k = 0; k < a; k++) BYPASS(1);
      if (a < cmax) BYPASS(0);
    }
    if (type == SAO_BAND) {
      for (int i = 0; i < 4; i++)
        if (p->offset[i]) BYPASS(p->offset[i] < 0);
      bypass_bits(e, p->band_pos, 5);
    } else if (c < 2) {
      bypass_bits(e, p->eo_class, 2);
    }
  }
}

/* Scans */
void scan_pos(int scan, int size, int i, int *x, int *y) {
  if (scan == 1) {
    *x = i % size;
    *y = i / size;
  } else if (scan == 2) {
    *x = i / size;
    *y = i % size;
  } else {
    int k = 0;
    for (int d = 0; d < 2 * size - 1; d++)
      for (int yy = d; yy >= 0; yy--) {
        int xx = d - yy;
        if (xx < size && yy < size) {
          if (k == i) {
            *x = xx;
            *y = yy;
            return;
          }
          k++;
        }
      }
  }
}

static void code_last(enc_t *e, int v, int ctx_base, int log2, int comp, int *prefix_out,
                      int *suffix_out, int *suffix_len) {
  int prefix, suffix = 0, len = 0;
  if (v < 4) {
    prefix = v;
  } else {
    prefix = 4;
    while (((2 + ((prefix + 1) & 1)) << (((prefix + 1) >> 1) - 1)) <= v && prefix + 1 < 2 * log2)
      prefix++;
    int base = (2 + (prefix & 1)) << ((prefix >> 1) - 1);
    suffix = v - base;
    len = (prefix >> 1) - 1;
  }
  int offset = comp ? 15 : 3 * (log2 - 2) + ((log2 - 1) >> 2);
  int shift = comp ? log2 - 2 : (log2 + 1) >> 2;
  int cmax = 2 * log2 - 1;
  for (int i = 0; i < prefix; i++) BIN(ctx_base + offset + (i >> shift), 1);
  if (prefix < cmax) BIN(ctx_base + offset + (prefix >> shift), 0);
  *prefix_out = prefix;
  *suffix_out = suffix;
  *suffix_len = len;
}

static int sig_ctx(int comp, int log2, int xc, int yc, int prev_csbf, int scan) {
  static const int map4[16] = {0, 1, 4, 5, 2, 3, 4, 5, 6, 6, 8, 8, 7, 7, 8, 8};
  int sig;
  if (log2 == 2) {
    sig = map4[(yc << 2) + xc];
  } else if (xc + yc == 0) {
    sig = 0;
  } else {
    int xp = xc & 3, yp = yc & 3;
    if (prev_csbf == 0)
      sig = xp + yp == 0 ? 2 : xp + yp < 3 ? 1 : 0;
    else if (prev_csbf == 1)
      sig = yp == 0 ? 2 : yp == 1 ? 1 : 0;
    else if (prev_csbf == 2)
      sig = xp == 0 ? 2 : xp == 1 ? 1 : 0;
    else
      sig = 2;
    if (comp == 0) {
      if ((xc >> 2) + (yc >> 2) > 0) sig += 3;
      sig += log2 == 3 ? (scan == 0 ? 9 : 15) : 21;
    } else {
      sig += log2 == 3 ? 9 : 12;
    }
  }
  return comp ? 27 + sig : sig;
}

static void residual(enc_t *e, const int16_t *c, int stride, int log2, int comp, int scan) {
  int n = 1 << log2;
  int sbs = n >> 2;
  int last_sb = -1, last_p = -1;
  uint8_t csbf[8][8] = {{0}};

  /* last significant position in scan order */
  for (int s = sbs * sbs - 1; s >= 0 && last_sb < 0; s--) {
    int xs, ys;
    scan_pos(scan, sbs, s, &xs, &ys);
    for (int p = 15; p >= 0; p--) {
      int xp, yp;
      scan_pos(scan, 4, p, &xp, &yp);
      if (c[(ys * 4 + yp) * stride + xs * 4 + xp]) {
        last_sb = s;
        last_p = p;
        break;
      }
    }
  }
  int lx, ly, xs0, ys0;
  scan_pos(scan, sbs, last_sb, &xs0, &ys0);
  scan_pos(scan, 4, last_p, &lx, &ly);
  lx += xs0 * 4;
  ly += ys0 * 4;
  if (scan == 2) {
    int t = lx;
    lx = ly;
    ly = t;
  }
  int px, sx, lenx, py, sy, leny;
  code_last(e, lx, CTX_LAST_X, log2, comp, &px, &sx, &lenx);
  code_last(e, ly, CTX_LAST_Y, log2, comp, &py, &sy, &leny);
  if (px > 3) bypass_bits(e, sx, lenx);
  if (py > 3) bypass_bits(e, sy, leny);

  int greater1_state = 1, first_set = 1;
  for (int s = last_sb; s >= 0; s--) {
    int xs, ys;
    scan_pos(scan, sbs, s, &xs, &ys);
    int any = 0;
    for (int p = 0; p < 16; p++) {
      int xp, yp;
      scan_pos(scan, 4, p, &xp, &yp);
      any |= c[(ys * 4 + yp) * stride + xs * 4 + xp] != 0;
    }
    int right = xs + 1 < sbs ? csbf[xs + 1][ys] : 0;
    int below = ys + 1 < sbs ? csbf[xs][ys + 1] : 0;
    int infer_dc = 0;
    if (s < last_sb && s > 0) {
      BIN(CTX_CSBF + (right | below) + (comp ? 2 : 0), any);
      infer_dc = 1;
    } else {
      any = 1;
    }
    csbf[xs][ys] = (uint8_t)any;
    if (!any) continue;

    int levels[16], count = 0;
    int start = s == last_sb ? last_p - 1 : 15;
    if (s == last_sb) {
      int xp, yp;
      scan_pos(scan, 4, last_p, &xp, &yp);
      levels[count++] = c[(ys * 4 + yp) * stride + xs * 4 + xp];
    }
    int prev_csbf = right + 2 * below;
    for (int p = start; p >= 0; p--) {
      int xp, yp;
      scan_pos(scan, 4, p, &xp, &yp);
      int xc = xs * 4 + xp, yc = ys * 4 + yp;
      int v = c[yc * stride + xc];
      if (p > 0 || !infer_dc) {
        BIN(CTX_SIG + sig_ctx(comp, log2, xc, yc, prev_csbf, scan), v != 0);
        if (v) infer_dc = 0;
      }
      if (v) levels[count++] = v;
    }

    /* greater1 and greater2 flags */
    int ctx_set = (s == 0 || comp) ? 0 : 2;
    if (!first_set && greater1_state == 0) ctx_set++;
    first_set = 0;
    int g1ctx = 1, g2_index = -1;
    int g1[16] = {0}, g2 = 0;
    for (int k = 0; k < count && k < 8; k++) {
      g1[k] = abs(levels[k]) > 1;
      BIN(CTX_GT1 + ctx_set * 4 + (g1ctx < 3 ? g1ctx : 3) + (comp ? 16 : 0), g1[k]);
      if (g1[k]) {
        g1ctx = 0;
        if (g2_index < 0) g2_index = k;
      } else if (g1ctx > 0) {
        g1ctx++;
      }
    }
    greater1_state = g1ctx;
    if (g2_index >= 0) {
      g2 = abs(levels[g2_index]) > 2;
      BIN(CTX_GT2 + ctx_set + (comp ? 4 : 0), g2);
    }

    /* signs and remaining levels */
    for (int k = 0; k < count; k++) BYPASS(levels[k] < 0);
    int rice = 0;
    for (int k = 0; k < count; k++) {
      int a = abs(levels[k]);
      int base = 1 + (k < 8 ? g1[k] : 0) + (k == g2_index ? g2 : 0);
      int coded = k >= 8 || (g1[k] && (k != g2_index || g2));
      if (!coded) continue;
      int rem = a - base;
      int prefix = rem >> rice;
      if (prefix < 4) {
        for (int i = 0; i < prefix; i++) BYPASS(1);
        BYPASS(0);
        bypass_bits(e, rem & ((1 << rice) - 1), rice);
      } else {
        for (int i = 0; i < 4; i++) BYPASS(1);
        exp_golomb(e, rem - (4 << rice), rice + 1);
      }
      if (a > 3 * (1 << rice) && rice < 4) rice++;
    }
  }
}

int block_scan(int intra, int log2, int comp, int mode) {
  if (!intra) return 0;
  if (!(log2 == 2 || (log2 == 3 && comp == 0))) return 0;
  if (mode >= 6 && mode <= 14) return 2;
  if (mode >= 22 && mode <= 30) return 1;
  return 0;
}

static int scan_index(const cu_t *cu, int log2, int comp, int mode) {
  return block_scan(cu->pred == PRED_INTRA, log2, comp, mode);
}

static void code_qp_delta(enc_t *e, const cu_t *cu) {
  int a = abs(cu->qp_delta);
  int prefix = a < 5 ? a : 5;
  for (int i = 0; i < prefix; i++) BIN(CTX_QP_DELTA + (i > 0), 1);
  if (prefix < 5) BIN(CTX_QP_DELTA + (prefix > 0), 0);
  if (a >= 5) exp_golomb(e, a - 5, 0);
  if (a) BYPASS(cu->qp_delta < 0);
}

/* Transform tree of a CU; tus are 1 (no split) or 4 */
static void code_transform_tree(enc_t *e, const cu_t *cu) {
  int n = 1 << cu->log2_size;
  int intra = cu->pred == PRED_INTRA;
  int split = (intra && cu->part == PART_NxN) || (!intra && cu->part != PART_2Nx2N);
  int log2 = cu->log2_size;
  int cb = cu->cbf_cb[0] | cu->cbf_cb[1] | cu->cbf_cb[2] | cu->cbf_cb[3];
  int cr = cu->cbf_cr[0] | cu->cbf_cr[1] | cu->cbf_cr[2] | cu->cbf_cr[3];

  /* depth 0 chroma flags */
  BIN(CTX_CBF_CHROMA + 0, cb);
  BIN(CTX_CBF_CHROMA + 0, cr);

  int tus = split ? 4 : 1;
  int tlog2 = split ? log2 - 1 : log2;
  int tn = 1 << tlog2;
  for (int t = 0; t < tus; t++) {
    int tx = split ? (t & 1) * tn : 0, ty = split ? (t >> 1) * tn : 0;
    int tcb = cb, tcr = cr;
    if (split && tlog2 > 2) {
      tcb = cu->cbf_cb[t];
      tcr = cu->cbf_cr[t];
      if (cb) BIN(CTX_CBF_CHROMA + 1, tcb);
      if (cr) BIN(CTX_CBF_CHROMA + 1, tcr);
    }
    int depth = split;
    int cbf_l = cu->cbf_luma[t];
    if (intra || depth || tcb || tcr)
      BIN(CTX_CBF_LUMA + (depth == 0), cbf_l);
    else if (!cbf_l) {
      fprintf(stderr, "internal error: inferred luma CBF is 1 but the CU has no luma levels\n");
      exit(2);
    }
    int chroma_here = tlog2 > 2 ? (tcb || tcr) : (cb || cr);
    if (cbf_l || chroma_here) {
      if (!e->syn_qpd_coded) {
        if (!cu->qpd_coded) {
          fprintf(stderr, "internal error: QP delta due but not recorded\n");
          exit(2);
        }
        code_qp_delta(e, cu);
        e->syn_qpd_coded = 1;
      }
      int lmode = intra ? cu->luma_mode[split ? t : 0] : 0;
      if (cbf_l) residual(e, cu->coef[0] + ty * n + tx, n, tlog2, 0, scan_index(cu, tlog2, 0, lmode));
      if (tlog2 > 2) {
        int off = (ty / 2) * (n / 2) + tx / 2;
        if (tcb) residual(e, cu->coef[1] + off, n / 2, tlog2 - 1, 1, scan_index(cu, tlog2 - 1, 1, cu->chroma_mode));
        if (tcr) residual(e, cu->coef[2] + off, n / 2, tlog2 - 1, 2, scan_index(cu, tlog2 - 1, 2, cu->chroma_mode));
      } else if (t == 3) {
        if (cb) residual(e, cu->coef[1], n / 2, 2, 1, scan_index(cu, 2, 1, cu->chroma_mode));
        if (cr) residual(e, cu->coef[2], n / 2, 2, 2, scan_index(cu, 2, 2, cu->chroma_mode));
      }
    }
  }
}

static void code_mvd(enc_t *e, mv_t d) {
  int ax = abs(d.x), ay = abs(d.y);
  BIN(CTX_MVD_G0, ax > 0);
  BIN(CTX_MVD_G0, ay > 0);
  if (ax) BIN(CTX_MVD_G1, ax > 1);
  if (ay) BIN(CTX_MVD_G1, ay > 1);
  if (ax) {
    if (ax > 1) exp_golomb(e, ax - 2, 1);
    BYPASS(d.x < 0);
  }
  if (ay) {
    if (ay > 1) exp_golomb(e, ay - 2, 1);
    BYPASS(d.y < 0);
  }
}

static void code_merge_idx(enc_t *e, int idx) {
  BIN(CTX_MERGE_IDX, idx > 0);
  for (int i = 1; i < MAX_MERGE - 1 && i <= idx; i++) BYPASS(idx > i);
}

static void code_cu(enc_t *e, const cu_t *cu) {
  int x0 = e->ctu_x * CTU_SIZE + cu->x8 * 8;
  int y0 = e->ctu_y * CTU_SIZE + cu->y8 * 8;
  int log2 = cu->log2_size;

  if (e->slice_p) {
    int ctx = 0;
    if (in_picture(e, x0 - 1, y0)) ctx += blk_at(e, x0 - 1, y0)->pred == PRED_SKIP;
    if (in_picture(e, x0, y0 - 1)) ctx += blk_at(e, x0, y0 - 1)->pred == PRED_SKIP;
    BIN(CTX_CU_SKIP + ctx, cu->pred == PRED_SKIP);
    if (cu->pred == PRED_SKIP) {
      code_merge_idx(e, cu->merge_idx[0]);
      return;
    }
    BIN(CTX_PRED_MODE, cu->pred == PRED_INTRA);
  }

  if (cu->pred == PRED_INTRA) {
    if (log2 == 3) BIN(CTX_PART_MODE, cu->part == PART_2Nx2N);
    int parts = cu->part == PART_NxN ? 4 : 1;
    for (int p = 0; p < parts; p++) BIN(CTX_PREV_INTRA, cu->prev_intra_flag[p]);
    for (int p = 0; p < parts; p++) {
      if (cu->prev_intra_flag[p]) {
        BYPASS(cu->mpm_idx[p] > 0);
        if (cu->mpm_idx[p] > 0) BYPASS(cu->mpm_idx[p] > 1);
      } else {
        bypass_bits(e, cu->rem_mode[p], 5);
      }
    }
    if (cu->chroma_pred_mode == 4) {
      BIN(CTX_CHROMA_PRED, 0);
    } else {
      BIN(CTX_CHROMA_PRED, 1);
      bypass_bits(e, cu->chroma_pred_mode, 2);
    }
    code_transform_tree(e, cu);
    return;
  }

  /* inter part mode */
  int part = cu->part;
  BIN(CTX_PART_MODE + 0, part == PART_2Nx2N);
  if (part != PART_2Nx2N) {
    int horizontal = part == PART_2NxN || part == PART_2NxnU || part == PART_2NxnD;
    BIN(CTX_PART_MODE + 1, horizontal);
    if (log2 > 3 && e->cfg->amp) {
      int symmetric = part == PART_2NxN || part == PART_Nx2N;
      BIN(CTX_PART_MODE + 3, symmetric);
      if (!symmetric) BYPASS(part == PART_2NxnD || part == PART_nRx2N);
    }
  }

  for (int p = 0; p < num_parts(part); p++) {
    BIN(CTX_MERGE_FLAG, cu->merge_flag[p]);
    if (cu->merge_flag[p]) {
      code_merge_idx(e, cu->merge_idx[p]);
    } else {
      code_mvd(e, cu->mvd[p]);
      BIN(CTX_MVP, cu->mvp_flag[p]);
    }
  }
  if (!(part == PART_2Nx2N && cu->merge_flag[0])) BIN(CTX_RQT_ROOT, cu->root_cbf);
  if (cu->root_cbf) code_transform_tree(e, cu);
}

static void code_quadtree(enc_t *e, int x0, int y0, int log2, int *index) {
  int size = 1 << log2;
  if (x0 >= e->src.width || y0 >= e->src.height) return;
  int inside = x0 + size <= e->src.width && y0 + size <= e->src.height;
  int split;
  if (log2 == 5)
    split = e->ctu.split32;
  else if (log2 == 4)
    split = e->ctu.split16[((y0 >> 4) & 1) * 2 + ((x0 >> 4) & 1)];
  else
    split = 0;
  if (inside && log2 > 3) {
    int depth = CTU_LOG2 - log2, ctx = 0;
    if (in_picture(e, x0 - 1, y0)) ctx += blk_at(e, x0 - 1, y0)->depth > depth;
    if (in_picture(e, x0, y0 - 1)) ctx += blk_at(e, x0, y0 - 1)->depth > depth;
    BIN(CTX_SPLIT_CU + ctx, split);
  } else if (!inside && !split) {
    fprintf(stderr, "internal error: CU crossing the picture edge is not split\n");
    exit(2);
  }
  if (size >= e->qg_size) e->syn_qpd_coded = 0;
  if (split) {
    int h = size / 2;
    code_quadtree(e, x0, y0, log2 - 1, index);
    code_quadtree(e, x0 + h, y0, log2 - 1, index);
    code_quadtree(e, x0, y0 + h, log2 - 1, index);
    code_quadtree(e, x0 + h, y0 + h, log2 - 1, index);
  } else {
    code_cu(e, &e->ctu.cu[(*index)++]);
  }
}

void code_ctu(enc_t *e) {
  int index = 0;
  if (e->cfg->sao) code_sao(e, &e->ctu.sao, e->ctu_x, e->ctu_y);
  code_quadtree(e, e->ctu_x * CTU_SIZE, e->ctu_y * CTU_SIZE, CTU_LOG2, &index);
  if (index != e->ctu.num_cu) {
    fprintf(stderr, "internal error: %d CUs coded, %d recorded\n", index, e->ctu.num_cu);
    exit(2);
  }
}
