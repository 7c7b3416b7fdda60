/* Merge and AMVP candidate lists, with the temporal candidate */
#include "alr_model.h"

static int same_mv(mv_t a, mv_t b) { return a.x == b.x && a.y == b.y; }

/* Prediction-block availability; a neighbour inside the current CU counts as
   available, so the caller stores PU 0 before it builds the lists of PU 1 */
static int neighbour_mv(enc_t *e, int xcb, int ycb, int ncb, int xn, int yn, mv_t *mv) {
  if (!in_picture(e, xn, yn)) return 0;
  blk_t *b = blk_at(e, xn, yn);
  int same = xn >= xcb && xn < xcb + ncb && yn >= ycb && yn < ycb + ncb;
  if (!same && !b->coded) return 0;
  if (b->pred == PRED_INTRA) return 0;
  *mv = b->mv;
  return 1;
}

static int col_mv(enc_t *e, int x, int y, mv_t *mv) {
  const col_t *c = &e->col[(y >> 4) * ((e->src.width + 15) >> 4) + (x >> 4)];
  if (!c->inter) return 0;
  *mv = c->mv;
  return 1;
}

static int temporal_mv(enc_t *e, int ycb, int xpb, int ypb, int w, int h, mv_t *mv) {
  if (!e->tmvp_on) return 0;
  int xbr = xpb + w, ybr = ypb + h;
  if ((ycb >> CTU_LOG2) == (ybr >> CTU_LOG2) && ybr < e->src.height && xbr < e->src.width &&
      col_mv(e, xbr, ybr, mv))
    return 1;
  return col_mv(e, xpb + w / 2, ypb + h / 2, mv);
}

int merge_list(enc_t *e, int xcb, int ycb, int ncb, int xpb, int ypb, int w, int h, int part,
               int part_idx, mv_t *list, int *num_spatial) {
  mv_t a1, b1, b0, a0, b2, col;
  int n = 0;
  int vertical_split = part == PART_Nx2N || part == PART_nLx2N || part == PART_nRx2N;
  int horizontal_split = part == PART_2NxN || part == PART_2NxnU || part == PART_2NxnD;

  int av_a1 = neighbour_mv(e, xcb, ycb, ncb, xpb - 1, ypb + h - 1, &a1) &&
              !(part_idx == 1 && vertical_split);
  int av_b1 = neighbour_mv(e, xcb, ycb, ncb, xpb + w - 1, ypb - 1, &b1) &&
              !(part_idx == 1 && horizontal_split);
  int av_b0 = neighbour_mv(e, xcb, ycb, ncb, xpb + w, ypb - 1, &b0);
  int av_a0 = neighbour_mv(e, xcb, ycb, ncb, xpb - 1, ypb + h, &a0);
  int av_b2 = neighbour_mv(e, xcb, ycb, ncb, xpb - 1, ypb - 1, &b2);

  int use_a1 = av_a1;
  int use_b1 = av_b1 && !(av_a1 && same_mv(a1, b1));
  int use_b0 = av_b0 && !(av_b1 && same_mv(b1, b0));
  int use_a0 = av_a0 && !(av_a1 && same_mv(a1, a0));
  int use_b2 = av_b2 && !(av_a1 && same_mv(a1, b2)) && !(av_b1 && same_mv(b1, b2)) &&
               use_a1 + use_b1 + use_b0 + use_a0 != 4;

  if (use_a1) list[n++] = a1;
  if (use_b1) list[n++] = b1;
  if (use_b0) list[n++] = b0;
  if (use_a0) list[n++] = a0;
  if (use_b2) list[n++] = b2;
  if (num_spatial) *num_spatial = n;
  if (n < MAX_MERGE && temporal_mv(e, ycb, xpb, ypb, w, h, &col)) list[n++] = col;
  int spatial_and_temporal = n;
  while (n < MAX_MERGE) list[n++] = (mv_t){0, 0};
  return spatial_and_temporal;
}

/* Returns the number of spatial entries, before the temporal candidate and the zero fill */
int amvp_list(enc_t *e, int xcb, int ycb, int ncb, int xpb, int ypb, int w, int h,
              int part_idx, mv_t *list) {
  mv_t a = {0, 0}, b = {0, 0}, m, col;
  int av_a = 0, av_b = 0, n = 0;
  (void)part_idx;

  /* left group */
  int av_a0 = neighbour_mv(e, xcb, ycb, ncb, xpb - 1, ypb + h, &m);
  if (av_a0) {
    a = m;
    av_a = 1;
  }
  int av_a1 = neighbour_mv(e, xcb, ycb, ncb, xpb - 1, ypb + h - 1, &m);
  if (av_a1 && !av_a) {
    a = m;
    av_a = 1;
  }
  int scaled = av_a0 || av_a1;

  /* above group */
  const int bx[3] = {xpb + w, xpb + w - 1, xpb - 1};
  for (int k = 0; k < 3 && !av_b; k++)
    if (neighbour_mv(e, xcb, ycb, ncb, bx[k], ypb - 1, &m)) {
      b = m;
      av_b = 1;
    }
  if (!scaled && av_b) {
    a = b;
    av_a = 1;
  }

  if (av_a) list[n++] = a;
  if (av_b && !(av_a && same_mv(a, b))) list[n++] = b;
  int spatial = n;
  if (n < 2 && temporal_mv(e, ycb, xpb, ypb, w, h, &col)) list[n++] = col;
  while (n < 2) list[n++] = (mv_t){0, 0};
  return spatial;
}
