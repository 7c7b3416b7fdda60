/* Decisions of one CTU: the specified rules, or random legal ones for the self-check */
#include <stdlib.h>
#include <string.h>

#include "alr_model.h"

static int ctu_x0(enc_t *e) { return e->ctu_x * CTU_SIZE; }
static int ctu_y0(enc_t *e) { return e->ctu_y * CTU_SIZE; }

static int fits(enc_t *e, int x, int y, int size) {
  return x + size <= e->src.width && y + size <= e->src.height;
}

/* Syntax of the luma modes once the CU is reconstructed */
static void intra_syntax(enc_t *e, cu_t *cu) {
  int n = 1 << cu->log2_size;
  int x0 = ctu_x0(e) + cu->x8 * 8, y0 = ctu_y0(e) + cu->y8 * 8;
  int parts = cu->part == PART_NxN ? 4 : 1;
  for (int p = 0; p < parts; p++) {
    int cand[3];
    int px = x0 + (parts == 4 ? (p & 1) * n / 2 : 0);
    int py = y0 + (parts == 4 ? (p >> 1) * n / 2 : 0);
    intra_mpm(e, px, py, cand);
    int mode = cu->luma_mode[p];
    cu->prev_intra_flag[p] = 0;
    cu->mpm_idx[p] = 0;
    cu->rem_mode[p] = 0;
    for (int i = 0; i < 3; i++)
      if (cand[i] == mode) {
        cu->prev_intra_flag[p] = 1;
        cu->mpm_idx[p] = i;
      }
    if (!cu->prev_intra_flag[p]) {
      int rem = mode;
      for (int i = 0; i < 3; i++) rem -= cand[i] < mode;
      cu->rem_mode[p] = rem;
    }
  }
}

/* PU 0 motion is visible to the lists of PU 1 */
static void store_pu(enc_t *e, int x, int y, int w, int h, mv_t mv) {
  for (int j = y; j < y + h; j += 4)
    for (int i = x; i < x + w; i += 4) {
      blk_t *b = blk_at(e, i, j);
      b->pred = PRED_INTER;
      b->mv = mv;
    }
}



/* Random legal choices, used by the stand-alone self-check to reach every
   syntax element */
static void random_inter(enc_t *e, cu_t *cu) {
  int n = 1 << cu->log2_size;
  int x0 = ctu_x0(e) + cu->x8 * 8, y0 = ctu_y0(e) + cu->y8 * 8;
  static const int amp_parts[4] = {PART_2NxnU, PART_2NxnD, PART_nLx2N, PART_nRx2N};
  int r = (int)(rnd(e) % 8);
  if (r < 3)
    cu->part = PART_2Nx2N;
  else if (r < 5)
    cu->part = r == 3 ? PART_2NxN : PART_Nx2N;
  else
    cu->part = (cu->log2_size > 3 && e->cfg->amp) ? amp_parts[rnd(e) % 4] : PART_2Nx2N;
  for (int p = 0; p < num_parts(cu->part); p++) {
    int px, py, pw, ph;
    mv_t list[MAX_MERGE];
    part_geometry(cu->part, n, p, &px, &py, &pw, &ph);
    cu->merge_flag[p] = rnd(e) % 2;
    if (cu->merge_flag[p]) {
      merge_list(e, x0, y0, n, x0 + px, y0 + py, pw, ph, cu->part, p, list, NULL);
      cu->merge_idx[p] = (int)(rnd(e) % MAX_MERGE);
      cu->mv[p] = list[cu->merge_idx[p]];
    } else {
      amvp_list(e, x0, y0, n, x0 + px, y0 + py, pw, ph, p, list);
      int range = rnd(e) % 8 == 0 ? 800 : 48;
      cu->mv[p].x = (int)(rnd(e) % (2 * range + 1)) - range;
      cu->mv[p].y = (int)(rnd(e) % (2 * range + 1)) - range;
      cu->mvp_flag[p] = rnd(e) % 2;
      cu->mvd[p].x = cu->mv[p].x - list[cu->mvp_flag[p]].x;
      cu->mvd[p].y = cu->mv[p].y - list[cu->mvp_flag[p]].y;
    }
    store_pu(e, x0 + px, y0 + py, pw, ph, cu->mv[p]);
  }
}

static void random_cu(enc_t *e, cu_t *cu, int target) {
  int r = (int)(rnd(e) % 10);
  if (!e->slice_p || r < 3) {
    cu->pred = PRED_INTRA;
    cu->part = (cu->log2_size == 3 && rnd(e) % 2) ? PART_NxN : PART_2Nx2N;
    for (int p = 0; p < 4; p++) cu->luma_mode[p] = (int)(rnd(e) % 35);
    if (cu->part != PART_NxN) cu->luma_mode[1] = cu->luma_mode[2] = cu->luma_mode[3] = 0;
    cu->chroma_pred_mode = (int)(rnd(e) % 5);
    cu_reconstruct(e, cu, target);
    intra_syntax(e, cu);
    return;
  }
  int n = 1 << cu->log2_size;
  int x0 = ctu_x0(e) + cu->x8 * 8, y0 = ctu_y0(e) + cu->y8 * 8;
  if (r < 5) {
    mv_t list[MAX_MERGE];
    cu->pred = PRED_SKIP;
    cu->part = PART_2Nx2N;
    merge_list(e, x0, y0, n, x0, y0, n, n, PART_2Nx2N, 0, list, NULL);
    cu->merge_flag[0] = 1;
    cu->merge_idx[0] = (int)(rnd(e) % MAX_MERGE);
    cu->mv[0] = list[cu->merge_idx[0]];
  } else {
    cu->pred = PRED_INTER;
    random_inter(e, cu);
  }
  e->force_zero = rnd(e) % 4 == 0;
  cu_reconstruct(e, cu, target);
  e->force_zero = 0;
}

static void add_cu(enc_t *e, int x, int y, int log2) {
  cu_t *cu = &e->ctu.cu[e->ctu.num_cu++];
  memset(cu, 0, sizeof(*cu));
  cu->x8 = (x - ctu_x0(e)) / 8;
  cu->y8 = (y - ctu_y0(e)) / 8;
  cu->log2_size = log2;
  int lo = e->cfg->min_qp > -e->qp_bd_offset ? e->cfg->min_qp : -e->qp_bd_offset;
  int hi = e->cfg->max_qp < 51 ? e->cfg->max_qp : 51;
  random_cu(e, cu, clip3(lo, hi, e->rc_qp + (int)(rnd(e) % 13) - 6));
}

void decide_ctu(enc_t *e) {
  int x0 = ctu_x0(e), y0 = ctu_y0(e);
  ctu_t *t = &e->ctu;

  if (!e->cfg->random_decisions) {
    rc_ctu(e);
    window_ctu(e);
    ime_ctu(e);
    e->ctu_mv[e->ctu_idx] = e->ime.ctu_mv;
    intra_rough_ctu(e);
    md_ctu(e);
    return;
  }

  /* random split, crossing nodes split */
  t->split32 = !fits(e, x0, y0, 32) || rnd(e) % 3 != 0;
  for (int i = 0; i < 4; i++) {
    int x = x0 + (i & 1) * 16, y = y0 + (i >> 1) * 16;
    if (!t->split32 || !in_picture(e, x, y)) continue;
    t->split16[i] = !fits(e, x, y, 16) || rnd(e) % 2;
  }

  t->num_cu = 0;
  if (!t->split32) {
    add_cu(e, x0, y0, 5);
    return;
  }
  for (int i = 0; i < 4; i++) {
    int x = x0 + (i & 1) * 16, y = y0 + (i >> 1) * 16;
    if (!in_picture(e, x, y)) continue;
    if (!t->split16[i]) {
      add_cu(e, x, y, 4);
      continue;
    }
    for (int k = 0; k < 4; k++) {
      int cx = x + (k & 1) * 8, cy = y + (k >> 1) * 8;
      if (in_picture(e, cx, cy)) add_cu(e, cx, cy, 3);
    }
  }
}

void decide_sao(enc_t *e) {
  sao_t *s = &e->ctu.sao;
  memset(s, 0, sizeof(*s));
  if (!e->cfg->sao) return;
  if (!e->cfg->random_decisions) {
    /* a CTU that ended with the frame-bit guard forced codes no SAO */
    if (!e->bit_forced) sao_ctu(e);
    return;
  }
  int cmax = (1 << ((e->bit_depth < 10 ? e->bit_depth : 10) - 5)) - 1;
  if (e->ctu_x > 0 && rnd(e) % 4 == 0) {
    *s = e->sao_map[e->ctu_idx - 1];
    s->merge_left = 1;
    s->merge_up = 0;
    return;
  }
  if (e->ctu_y > 0 && rnd(e) % 4 == 0) {
    *s = e->sao_map[e->ctu_idx - e->ctu_cols];
    s->merge_left = 0;
    s->merge_up = 1;
    return;
  }
  for (int c = 0; c < 3; c++) {
    sao_comp_t *p = &s->comp[c];
    p->type = c == 2 ? s->comp[1].type : (int)(rnd(e) % 3);
    if (p->type == SAO_OFF) continue;
    p->eo_class = c == 2 ? s->comp[1].eo_class : (int)(rnd(e) % 4);
    p->band_pos = (int)(rnd(e) % 32);
    for (int k = 0; k < 4; k++) {
      int a = (int)(rnd(e) % (cmax + 1));
      if (p->type == SAO_BAND)
        p->offset[k] = rnd(e) % 2 ? -a : a;
      else
        p->offset[k] = k < 2 ? a : -a;
    }
    if (p->type == SAO_EDGE) p->band_pos = 0;
    else p->eo_class = 0;
  }
}
