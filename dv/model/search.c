/* Stage S1 of one CTU: window, integer search, rough intra search */
#include <stdlib.h>
#include <string.h>

#include "alr_model.h"

/* Predictor and window of the CTU */
static int median3(int a, int b, int c) {
  int lo = a < b ? a : b, hi = a < b ? b : a;
  return c < lo ? lo : c > hi ? hi : c;
}

void window_ctu(enc_t *e) {
  ctu_info_t *info = &e->info;
  int n = e->ctu_idx, cols = e->ctu_cols, cx = e->ctu_x, cy = e->ctu_y;
  int vx[3], vy[3], count = 0;

  memset(info, 0, sizeof(*info));
  if (e->slice_p && cy > 0) {
    if (cx > 0) {
      vx[count] = e->ctu_mv[n - cols - 1].x >> 2;
      vy[count++] = e->ctu_mv[n - cols - 1].y >> 2;
    }
    if (cols >= 2) {
      vx[count] = e->ctu_mv[n - cols].x >> 2;
      vy[count++] = e->ctu_mv[n - cols].y >> 2;
    }
    if (cx + 1 < cols && cols >= 3) {
      vx[count] = e->ctu_mv[n - cols + 1].x >> 2;
      vy[count++] = e->ctu_mv[n - cols + 1].y >> 2;
    }
  }
  int px = 0, py = 0;
  if (count == 3) {
    px = median3(vx[0], vx[1], vx[2]);
    py = median3(vy[0], vy[1], vy[2]);
  } else if (count == 2) {
    px = (vx[0] + vx[1]) / 2;
    py = (vy[0] + vy[1]) / 2;
  } else if (count == 1) {
    px = vx[0];
    py = vy[0];
  }

  /* refresh areas of the CTU */
  if (e->refresh_on) {
    int band_end = e->refresh_col + e->cfg->refresh_width;
    info->refresh_limited = cx < e->refresh_col;
    info->refresh_limit_x = info->refresh_limited ? 32 * e->refresh_col - 8 : 0;
    info->in_band = cx >= e->refresh_col && cx < band_end;
    info->refresh_edge = info->in_band && cx == band_end - 1 && cx + 1 < cols && cy > 0;
  }

  /* keep the window inside the picture extended by 64, and left of the refresh limit */
  if (px < -28 - 32 * cx) px = -28 - 32 * cx;
  if (px > e->src.width - 4 - 32 * cx) px = e->src.width - 4 - 32 * cx;
  if (py < -44 - 32 * cy) py = -44 - 32 * cy;
  if (py > e->src.height + 12 - 32 * cy) py = e->src.height + 12 - 32 * cy;
  if (info->refresh_limited) {
    if (px > info->refresh_limit_x - 68 - 32 * cx) px = info->refresh_limit_x - 68 - 32 * cx;
    if (px < -28 - 32 * cx) px = -28 - 32 * cx;
  }
  info->pmv.x = 4 * px;
  info->pmv.y = 4 * py;
  info->win_x = 32 * cx + px - 36;
  info->win_y = 32 * cy + py - 20;
}

static int ref_sample(enc_t *e, int x, int y) {
  x = clip3(0, e->ref.width - 1, x);
  y = clip3(0, e->ref.height - 1, y);
  return e->ref.plane[0][y * e->ref.stride[0] + x];
}

static int mvd_bits(int v) {
  if (!v) return 1;
  int a = abs(v), l = 0;
  while (a > 1) {
    a >>= 1;
    l++;
  }
  return 3 + 2 * l;
}

/* Node geometry: 0 is 32x32, 1..4 are 16x16, 5..20 are 8x8, in z-order */
void node_geometry(int node, int *x, int *y, int *size) {
  if (node == 0) {
    *x = *y = 0;
    *size = 32;
  } else if (node < 5) {
    int i = node - 1;
    *x = (i & 1) * 16;
    *y = (i >> 1) * 16;
    *size = 16;
  } else {
    int i = node - 5;
    *x = (i >> 2 & 1) * 16 + (i & 1) * 8;
    *y = (i >> 3) * 16 + (i >> 1 & 1) * 8;
    *size = 8;
  }
}

/* Shapes searched per CU, in tie-break order */
static const int shape_part[7] = {PART_2Nx2N, PART_2NxN,  PART_Nx2N, PART_2NxnU,
                                  PART_2NxnD, PART_nLx2N, PART_nRx2N};

int part_bits(int part, int size, int amp) {
  if (part == PART_2Nx2N) return 1;
  if (part == PART_2NxN || part == PART_Nx2N) return (size == 8 || !amp) ? 2 : 3;
  return 4;
}

void ime_ctu(enc_t *e) {
  ime_res_t *r = &e->ime;
  const ctu_info_t *info = &e->info;
  int x0 = e->ctu_x * CTU_SIZE, y0 = e->ctu_y * CTU_SIZE;
  int lambda = e->rc.ime_lambda;
  static const int sample_x[4] = {0, 2, 1, 3};
  long best[21][7][2];
  mv_t best_mv[21][7][2];

  memset(r, 0, sizeof(*r));
  if (!e->slice_p) return;

  int cx = info->win_x + 36 - x0, cy = info->win_y + 20 - y0;
  static int window[72][104];
  int source[32][32];
  for (int y = 0; y < 72; y++)
    for (int x = 0; x < 104; x++) window[y][x] = ref_sample(e, info->win_x + x, info->win_y + y);
  for (int y = 0; y < 32; y++)
    for (int x = 0; x < 32; x++)
      source[y][x] = (x0 + x < e->src.width && y0 + y < e->src.height)
                         ? e->src.plane[0][(y0 + y) * e->src.stride[0] + x0 + x]
                         : 0;
  for (int n = 0; n < 21; n++)
    for (int p = 0; p < 7; p++) best[n][p][0] = best[n][p][1] = -1;

  /* the 145 PUs as rectangles of 4x4 blocks */
  struct {
    int node, shape, pu, rect[4];
  } pus[145];
  int num_pus = 0;
  for (int n = 0; n < 21; n++) {
    int nx, ny, size;
    node_geometry(n, &nx, &ny, &size);
    for (int p = 0; p < (size == 8 ? 3 : 7); p++)
      for (int u = 0; u < (p ? 2 : 1); u++) {
        int ux, uy, uw, uh;
        part_geometry(shape_part[p], size, u, &ux, &uy, &uw, &uh);
        pus[num_pus].node = n;
        pus[num_pus].shape = p;
        pus[num_pus].pu = u;
        pus[num_pus].rect[0] = (nx + ux) / 4;
        pus[num_pus].rect[1] = (ny + uy) / 4;
        pus[num_pus].rect[2] = (nx + ux + uw) / 4;
        pus[num_pus].rect[3] = (ny + uy + uh) / 4;
        num_pus++;
      }
  }

  for (int k = 0; k < 65; k++)
    for (int j = 0; j < 33; j++) {
      int dx = k - 32;
      int dy = (k & 1) ? 16 - j : j - 16;
      if (info->refresh_limited && info->win_x + 71 + dx >= info->refresh_limit_x) continue;
      int sad[8][8];
      long prefix[9][9];

      /* sampled 4x4 SADs */
      for (int by = 0; by < 8; by++)
        for (int bx = 0; bx < 8; bx++) {
          int s = 0;
          if (x0 + 4 * bx < e->src.width && y0 + 4 * by < e->src.height)
            for (int row = 0; row < 4; row++) {
              int sx = 4 * bx + sample_x[row], sy = 4 * by + row;
              s += abs(source[sy][sx] - window[20 + dy + sy][36 + dx + sx]);
            }
          sad[by][bx] = s;
        }
      memset(prefix, 0, sizeof(prefix));
      for (int by = 0; by < 8; by++)
        for (int bx = 0; bx < 8; bx++)
          prefix[by + 1][bx + 1] = sad[by][bx] + prefix[by][bx + 1] + prefix[by + 1][bx] - prefix[by][bx];

      mv_t mv = {4 * (cx + dx), 4 * (cy + dy)};
      long mv_cost = ((long)lambda * (mvd_bits(mv.x - info->pmv.x) + mvd_bits(mv.y - info->pmv.y))) >> 4;

      for (int i = 0; i < num_pus; i++) {
        const int *r4 = pus[i].rect;
        long cost = prefix[r4[3]][r4[2]] - prefix[r4[1]][r4[2]] - prefix[r4[3]][r4[0]] +
                    prefix[r4[1]][r4[0]] + mv_cost;
        long *b = &best[pus[i].node][pus[i].shape][pus[i].pu];
        if (*b < 0 || cost < *b) {
          *b = cost;
          best_mv[pus[i].node][pus[i].shape][pus[i].pu] = mv;
        }
      }
    }

  /* PartMode of every node, then the split bottom-up */
  long j_node[21];
  for (int n = 20; n >= 0; n--) {
    int nx, ny, size;
    node_geometry(n, &nx, &ny, &size);
    int ax = x0 + nx, ay = y0 + ny;
    int outside = ax >= e->src.width || ay >= e->src.height;
    int crossing = !outside && (ax + size > e->src.width || ay + size > e->src.height);
    r->part[n] = PART_2Nx2N;
    if (outside) {
      j_node[n] = 0;
      continue;
    }
    int s = size > 8 && !crossing;
    int shapes = size == 8 ? 3 : (e->cfg->amp ? 7 : 3);
    long j_cu = -1;
    int choice = 0;
    for (int p = 0; p < shapes; p++) {
      long j = best[n][p][0] + (p ? best[n][p][1] : 0) +
               (((long)lambda * (part_bits(shape_part[p], size, e->cfg->amp) + s)) >> 4);
      if (j_cu < 0 || j < j_cu) {
        j_cu = j;
        choice = p;
      }
    }
    r->part[n] = shape_part[choice];
    r->pu_mv[n][0] = best_mv[n][choice][0];
    if (choice) r->pu_mv[n][1] = best_mv[n][choice][1];
    if (size == 8) {
      j_node[n] = j_cu;
      continue;
    }
    int first = n == 0 ? 1 : 5 + 4 * (n - 1);
    long j_split = (((long)lambda * s) >> 4);
    for (int c = 0; c < 4; c++) j_split += j_node[first + c];
    int split = crossing || j_split < j_cu;
    j_node[n] = split ? j_split : j_cu;
    if (n == 0)
      r->split32 = split;
    else
      r->split16[n - 1] = split;
  }
  r->ctu_mv = best_mv[0][PART_2Nx2N][0];
}

/* Rough intra search on source neighbours */
static int src_sample(enc_t *e, int x, int y) {
  return e->src.plane[0][y * e->src.stride[0] + x];
}

static void rough_neighbours(enc_t *e, int px, int py, int log2, int *ref) {
  int n = 1 << log2;
  int x0 = e->ctu_x * CTU_SIZE, y0 = e->ctu_y * CTU_SIZE;
  int total = 4 * n + 1, any = 0;

  for (int i = 0; i < total; i++) {
    int x, y;
    if (i < 2 * n) {
      x = px - 1;
      y = py + 2 * n - 1 - i;
    } else if (i == 2 * n) {
      x = px - 1;
      y = py - 1;
    } else {
      x = px + i - 2 * n - 1;
      y = py - 1;
    }
    int ax = x0 + x, ay = y0 + y;
    int ok = ax >= 0 && ay >= 0 && ax < e->src.width && ay < e->src.height;
    if (i < n) ok = 0; /* below-left */
    if (y < 0 && e->ctu_y == 0) ok = 0;
    if (x < 0 && e->ctu_x == 0) ok = 0;
    if (y >= 0 && x >= CTU_SIZE) ok = 0;
    if (y < 0 && x > 63) ok = 0;
    ref[i] = ok ? src_sample(e, ax, ay) : -1;
    any |= ok;
  }
  intra_substitute(ref, total, any, e->bit_depth);
}

/* Three best modes of a PU with their SADs */
static void rough_pu(enc_t *e, int px, int py, int log2, int *cand, long *cand_sad) {
  static const int coarse[11] = {0, 1, 2, 6, 10, 14, 18, 22, 26, 30, 34};
  int n = 1 << log2;
  int x0 = e->ctu_x * CTU_SIZE, y0 = e->ctu_y * CTU_SIZE;
  int ref[4 * 32 + 1], pred[32 * 32];
  int modes[15];
  long sads[15];
  int count = 0;

  if (x0 + px + n > e->src.width || y0 + py + n > e->src.height) {
    cand[0] = 0;
    cand[1] = 1;
    cand[2] = 26;
    cand_sad[0] = cand_sad[1] = cand_sad[2] = 0;
    return;
  }
  rough_neighbours(e, px, py, log2, ref);

  for (int pass = 0; pass < 2; pass++) {
    int list[11], len = 0;
    if (pass == 0) {
      for (int i = 0; i < 11; i++) list[len++] = coarse[i];
    } else {
      int m = -1;
      long best = 0;
      for (int i = 0; i < count; i++)
        if (modes[i] >= 2 && (m < 0 || sads[i] < best)) {
          m = modes[i];
          best = sads[i];
        }
      const int offsets[4] = {-2, -1, 1, 2};
      for (int i = 0; i < 4; i++)
        if (m + offsets[i] >= 2 && m + offsets[i] <= 34) list[len++] = m + offsets[i];
    }
    for (int i = 0; i < len; i++) {
      intra_core(ref, log2, list[i], e->bit_depth, 0, 0, pred);
      long sad = 0;
      for (int y = 0; y < n; y++)
        for (int x = 0; x < n; x++) sad += labs((long)src_sample(e, x0 + px + x, y0 + py + y) - pred[y * n + x]);
      modes[count] = list[i];
      sads[count++] = sad;
    }
  }

  /* three best, earlier evaluation first on equal SAD */
  int used[15] = {0};
  for (int k = 0; k < 3; k++) {
    int bi = -1;
    for (int i = 0; i < count; i++)
      if (!used[i] && (bi < 0 || sads[i] < sads[bi])) bi = i;
    used[bi] = 1;
    cand[k] = modes[bi];
    cand_sad[k] = sads[bi];
  }
}

/* Band-edge PUs must not read the unrefreshed above-right samples. The
   excluded modes leave the candidates, 1, 26 and 10 fill them up, and the
   PU's split SAD becomes that of its first kept candidate. */
static int edge_excluded(int set, int mode) {
  switch (set) {
    case 0: return mode != 1 && mode != 10 && mode != 26;
    case 1: return mode == 0 || (mode >= 19 && mode <= 24) || mode >= 27;
    default: return mode == 0 || mode >= 27;
  }
}

static void restrict_edge_pu(int set, int *cand, long *cand_sad) {
  static const int fill[3] = {1, 26, 10};
  int kept[3], count = 0;
  long sad = cand_sad[2];
  for (int k = 0; k < 3; k++)
    if (!edge_excluded(set, cand[k])) {
      if (count == 0) sad = cand_sad[k];
      kept[count++] = cand[k];
    }
  cand_sad[0] = sad;
  for (int f = 0; f < 3 && count < 3; f++) {
    int present = 0;
    for (int k = 0; k < count; k++) present |= kept[k] == fill[f];
    if (!present) kept[count++] = fill[f];
  }
  for (int k = 0; k < 3; k++) cand[k] = kept[k];
}

void intra_rough_ctu(enc_t *e) {
  intra_res_t *r = &e->intra;
  int x0 = e->ctu_x * CTU_SIZE, y0 = e->ctu_y * CTU_SIZE;
  long lambda = e->rc.ime_lambda;
  long sad4[64][3], sad8[16][3], sad16[4][3], sad32[3];

  memset(r, 0, sizeof(*r));
  for (int i = 0; i < 64; i++) {
    int px = (i >> 4 & 1) * 16 + (i >> 2 & 1) * 8 + (i & 1) * 4;
    int py = (i >> 5) * 16 + (i >> 3 & 1) * 8 + (i >> 1 & 1) * 4;
    rough_pu(e, px, py, 2, r->cand4[i], sad4[i]);
  }
  for (int i = 0; i < 16; i++) {
    int px = (i >> 2 & 1) * 16 + (i & 1) * 8, py = (i >> 3) * 16 + (i >> 1 & 1) * 8;
    rough_pu(e, px, py, 3, r->cand8[i], sad8[i]);
  }
  for (int i = 0; i < 4; i++) rough_pu(e, (i & 1) * 16, (i >> 1) * 16, 4, r->cand16[i], sad16[i]);
  rough_pu(e, 0, 0, 5, r->cand32, sad32);

  /* PUs along the top and right edges of the last band column */
  if (e->info.refresh_edge) {
    restrict_edge_pu(0, r->cand32, sad32);
    restrict_edge_pu(1, r->cand16[1], sad16[1]);
    restrict_edge_pu(2, r->cand8[5], sad8[5]);
    restrict_edge_pu(2, r->cand4[21], sad4[21]);
    restrict_edge_pu(2, r->cand4[20], sad4[20]);
  }

  /* 8x8 CUs */
  long cost8[16], cost16[4];
  for (int i = 0; i < 16; i++) {
    int px = (i >> 2 & 1) * 16 + (i & 1) * 8, py = (i >> 3) * 16 + (i >> 1 & 1) * 8;
    if (x0 + px >= e->src.width || y0 + py >= e->src.height) {
      cost8[i] = 0;
      continue;
    }
    long whole = sad8[i][0] + ((lambda * 4) >> 4);
    long nxn = sad4[4 * i][0] + sad4[4 * i + 1][0] + sad4[4 * i + 2][0] + sad4[4 * i + 3][0] +
               ((lambda * 13) >> 4);
    r->nxn[i] = nxn < whole;
    cost8[i] = r->nxn[i] ? nxn : whole;
  }

  /* 16x16 and 32x32 CUs */
  for (int i = 0; i < 4; i++) {
    int px = (i & 1) * 16, py = (i >> 1) * 16;
    int ax = x0 + px, ay = y0 + py;
    if (ax >= e->src.width || ay >= e->src.height) {
      cost16[i] = 0;
      continue;
    }
    int crossing = ax + 16 > e->src.width || ay + 16 > e->src.height;
    int s = !crossing;
    long whole = sad16[i][0] + ((lambda * (3 + s)) >> 4);
    long split = cost8[4 * i] + cost8[4 * i + 1] + cost8[4 * i + 2] + cost8[4 * i + 3] + ((lambda * s) >> 4);
    r->split16[i] = crossing || split < whole;
    cost16[i] = r->split16[i] ? split : whole;
  }
  int crossing = x0 + 32 > e->src.width || y0 + 32 > e->src.height;
  int s = !crossing;
  long whole = sad32[0] + ((lambda * (3 + s)) >> 4);
  long split = cost16[0] + cost16[1] + cost16[2] + cost16[3] + ((lambda * s) >> 4);
  r->split32 = crossing || split < whole;
}
