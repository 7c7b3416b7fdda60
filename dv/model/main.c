/* Reference model of Alrescha-VENC: test keys in, stream, trace and reconstruction out */
#include <ctype.h>
#include <stdlib.h>
#include <string.h>

#include "alr_model.h"
#include "headers.h"

static void usage(void) {
  fprintf(stderr, "usage: alr_model [-r SEED] CONFIG SOURCE.yuv OUTPREFIX\n");
  exit(2);
}

static int parse_bool(const char *v) { return atoi(v) != 0; }

/* Keys of the testbench and the source generator, which the model ignores */
static int is_testbench_key(const char *k) {
  static const char *keys[] = {"source",   "read_latency_max", "resp_delay_max", "error_ranges",
                               "axis_backpressure", "row_sync", "row_pacing", "stream",
                               "ring",     "ring_size",        "ring_poll",      "soft_reset",
                               "hard_reset", "sim",            "max_cycles",     "progress",
                               "report_s2", "true_vector",     "sao_used",       "draw",
                               "report_s4", "refresh_recovery", "aligned",       "roi_map"};
  for (size_t i = 0; i < sizeof(keys) / sizeof(keys[0]); i++)
    if (!strcmp(k, keys[i])) return 1;
  return 0;
}

static void read_config(const char *path, config_t *c) {
  memset(c, 0, sizeof(*c));
  c->width = 64;
  c->height = 64;
  c->frames = 2;
  c->qp = 32;
  c->max_qp = 51;
  c->sao = 1;
  c->dbk = 1;
  c->amp = 1;
  c->tmvp = 1;
  c->seed = 1;

  FILE *f = fopen(path, "r");
  if (!f) {
    fprintf(stderr, "cannot open %s\n", path);
    exit(2);
  }
  char line[1024];
  int lineno = 0;
  while (fgets(line, sizeof(line), f)) {
    lineno++;
    char *hash = strchr(line, '#');
    if (hash) *hash = 0;
    char *eq = strchr(line, '=');
    char *k = line;
    while (isspace((unsigned char)*k)) k++;
    if (!*k) continue;
    if (!eq) {
      fprintf(stderr, "%s:%d: no '=' in line\n", path, lineno);
      exit(2);
    }
    *eq = 0;
    char *v = eq + 1;
    for (char *t = eq - 1; t >= k && isspace((unsigned char)*t); t--) *t = 0;
    while (isspace((unsigned char)*v)) v++;
    for (char *t = v + strlen(v) - 1; t >= v && isspace((unsigned char)*t); t--) *t = 0;

    if (!strcmp(k, "width")) c->width = atoi(v);
    else if (!strcmp(k, "height")) c->height = atoi(v);
    else if (!strcmp(k, "conf_right")) c->conf_right = atoi(v);
    else if (!strcmp(k, "conf_bottom")) c->conf_bottom = atoi(v);
    else if (!strcmp(k, "format")) {
      if (!strcmp(v, "nv12")) c->p010 = 0;
      else if (!strcmp(v, "p010")) c->p010 = 1;
      else {
        fprintf(stderr, "%s:%d: unknown format %s\n", path, lineno, v);
        exit(2);
      }
    } else if (!strcmp(k, "frames")) c->frames = atoi(v);
    else if (!strcmp(k, "qp")) c->qp = atoi(v);
    else if (!strcmp(k, "min_qp")) c->min_qp = atoi(v);
    else if (!strcmp(k, "max_qp")) c->max_qp = atoi(v);
    else if (!strcmp(k, "qg_depth")) c->qg_depth = atoi(v) == 3 ? 2 : atoi(v);
    else if (!strcmp(k, "rc_mode")) {
      if (!strcmp(v, "fixed")) c->rc_mode = RC_FIXED;
      else if (!strcmp(v, "cbr")) c->rc_mode = RC_CBR;
      else if (!strcmp(v, "vbr")) c->rc_mode = RC_VBR;
      else {
        fprintf(stderr, "%s:%d: unknown rc_mode %s\n", path, lineno, v);
        exit(2);
      }
    } else if (!strcmp(k, "rc_frame_bits")) c->rc_frame_bits = strtol(v, NULL, 0);
    else if (!strcmp(k, "rc_ctu_bits")) c->rc_ctu_bits = strtol(v, NULL, 0);
    else if (!strcmp(k, "rc_peak_bits")) c->rc_peak_bits = strtol(v, NULL, 0);
    else if (!strcmp(k, "aq")) c->aq = parse_bool(v);
    else if (!strcmp(k, "roi")) c->roi = parse_bool(v);
    else if (!strcmp(k, "sao")) c->sao = parse_bool(v);
    else if (!strcmp(k, "dbk")) c->dbk = parse_bool(v);
    else if (!strcmp(k, "amp")) c->amp = parse_bool(v);
    else if (!strcmp(k, "tmvp")) c->tmvp = parse_bool(v);
    else if (!strcmp(k, "idr_period")) c->idr_period = atoi(v);
    else if (!strcmp(k, "refresh_width")) c->refresh_width = atoi(v);
    else if (!strcmp(k, "seed")) c->seed = (unsigned)strtoul(v, NULL, 0);
    else if (!strcmp(k, "force_idr")) {
      for (char *t = strtok(v, ", "); t; t = strtok(NULL, ", "))
        if (c->num_force_idr < 256) c->force_idr[c->num_force_idr++] = atoi(t);
    } else if (!strcmp(k, "reset_frames")) {
      for (char *t = strtok(v, ", "); t; t = strtok(NULL, ", "))
        if (c->num_reset_frames < 256) c->reset_frames[c->num_reset_frames++] = atoi(t);
    } else if (!strcmp(k, "changes")) {
      for (char *t = strtok(v, ", "); t; t = strtok(NULL, ", ")) {
        if (c->num_changes >= 64 ||
            sscanf(t, "%d:%15[a-z_]=%d", &c->change[c->num_changes].frame,
                   c->change[c->num_changes].key, &c->change[c->num_changes].value) != 3) {
          fprintf(stderr, "%s:%d: change '%s' not understood\n", path, lineno, t);
          exit(2);
        }
        c->num_changes++;
      }
    } else if (!strcmp(k, "roi_file")) {
      snprintf(c->roi_file, sizeof(c->roi_file), "%s", v);
    }
    else if (!is_testbench_key(k)) {
      fprintf(stderr, "%s:%d: unknown key %s\n", path, lineno, k);
      exit(2);
    }
  }
  fclose(f);

  if (c->width < 8 || c->height < 8 || c->width % 8 || c->height % 8 || c->width > 1920 ||
      c->height > 1088 || c->conf_right % 2 || c->conf_bottom % 2 || c->qg_depth > 2 ||
      c->frames < 1) {
    fprintf(stderr, "%s: picture size, window, qg_depth or frames out of range\n", path);
    exit(2);
  }
}

static void alloc_picture(picture_t *p, int w, int h) {
  p->width = w;
  p->height = h;
  for (int c = 0; c < 3; c++) {
    p->stride[c] = c ? w / 2 : w;
    p->plane[c] = calloc((size_t)p->stride[c] * (c ? h / 2 : h), sizeof(uint16_t));
  }
}

static int read_frame(FILE *f, picture_t *p, int p010) {
  int w = p->width, h = p->height, bytes = p010 ? 2 : 1;
  size_t size = (size_t)w * h * 3 / 2 * bytes;
  uint8_t *buf = malloc(size);
  if (fread(buf, 1, size, f) != size) {
    free(buf);
    return 0;
  }
#define SAMPLE(i) (p010 ? (uint16_t)((buf[2 * (i)] | buf[2 * (i) + 1] << 8) >> 6) : buf[i])
  for (int i = 0; i < w * h; i++) p->plane[0][i] = SAMPLE(i);
  for (int i = 0; i < w * h / 4; i++) {
    p->plane[1][i] = SAMPLE(w * h + 2 * i);
    p->plane[2][i] = SAMPLE(w * h + 2 * i + 1);
  }
#undef SAMPLE
  free(buf);
  return 1;
}

static void write_frame(FILE *f, const picture_t *p, int p010) {
  int w = p->width, h = p->height;
  for (int i = 0; i < w * h * 3 / 2; i++) {
    uint16_t v;
    if (i < w * h)
      v = p->plane[0][i];
    else
      v = p->plane[1 + ((i - w * h) & 1)][(i - w * h) / 2];
    if (p010) {
      v = (uint16_t)(v << 6);
      fputc(v & 0xFF, f);
      fputc(v >> 8, f);
    } else {
      fputc(v, f);
    }
  }
}

static void write_trace(enc_t *e) {
  const ctu_t *t = &e->ctu;
  FILE *f = e->trace;
  fprintf(f, "ctu %d x %d y %d split %d %d%d%d%d ncu %d\n", e->ctu_idx, e->ctu_x, e->ctu_y,
          t->split32, t->split16[0], t->split16[1], t->split16[2], t->split16[3], t->num_cu);
  for (int i = 0; i < t->num_cu; i++) {
    const cu_t *c = &t->cu[i];
    fprintf(f,
            "cu %d %d %d pred %d part %d merge %d %d %d %d mvp %d %d mvd %d %d %d %d "
            "mv %d %d %d %d intra_flag %d %d %d %d mpm %d %d %d %d rem %d %d %d %d "
            "luma %d %d %d %d chroma_syntax %d chroma_mode %d root_cbf %d "
            "cbf_luma %d %d %d %d cbf_cb %d %d %d %d cbf_cr %d %d %d %d qpd_coded %d qpd %d qp %d guard %d frame %d\n",
            c->x8, c->y8, c->log2_size, c->pred, c->part, c->merge_flag[0], c->merge_flag[1],
            c->merge_idx[0], c->merge_idx[1], c->mvp_flag[0], c->mvp_flag[1], c->mvd[0].x,
            c->mvd[0].y, c->mvd[1].x, c->mvd[1].y, c->mv[0].x, c->mv[0].y, c->mv[1].x, c->mv[1].y,
            c->prev_intra_flag[0], c->prev_intra_flag[1], c->prev_intra_flag[2],
            c->prev_intra_flag[3], c->mpm_idx[0], c->mpm_idx[1], c->mpm_idx[2], c->mpm_idx[3],
            c->rem_mode[0], c->rem_mode[1], c->rem_mode[2], c->rem_mode[3], c->luma_mode[0],
            c->luma_mode[1], c->luma_mode[2], c->luma_mode[3], c->chroma_pred_mode,
            c->chroma_mode, c->root_cbf, c->cbf_luma[0], c->cbf_luma[1], c->cbf_luma[2],
            c->cbf_luma[3], c->cbf_cb[0], c->cbf_cb[1], c->cbf_cb[2], c->cbf_cb[3], c->cbf_cr[0],
            c->cbf_cr[1], c->cbf_cr[2], c->cbf_cr[3], c->qpd_coded, c->qp_delta, c->qp_y, c->guard_level, c->frame_guard);
  }
  const sao_t *s = &t->sao;
  fprintf(f, "sao %d %d", s->merge_left, s->merge_up);
  for (int c = 0; c < 3; c++)
    fprintf(f, " %d %d %d %d %d %d %d", s->comp[c].type, s->comp[c].band_pos, s->comp[c].eo_class,
            s->comp[c].offset[0], s->comp[c].offset[1], s->comp[c].offset[2], s->comp[c].offset[3]);
  fprintf(f, "\n");
}

static int after_reset(const config_t *c, int frame) {
  if (frame == 0) return 1;
  for (int i = 0; i < c->num_reset_frames; i++)
    if (c->reset_frames[i] == frame) return 1;
  return 0;
}

static int is_idr(const config_t *c, int frame, int prev_poc) {
  if (after_reset(c, frame)) return 1;
  for (int i = 0; i < c->num_force_idr; i++)
    if (c->force_idr[i] == frame) return 1;
  return c->idr_period > 0 && ((prev_poc + 1) & 0xFFFF) == c->idr_period;
}

/* Registers written for this picture, as the active configuration copies them */
static void apply_changes(config_t *c, int frame) {
  for (int i = 0; i < c->num_changes; i++) {
    const char *k = c->change[i].key;
    int v = c->change[i].value;
    if (c->change[i].frame != frame) continue;
    if (!strcmp(k, "sao")) c->sao = v != 0;
    else if (!strcmp(k, "dbk")) c->dbk = v != 0;
    else if (!strcmp(k, "amp")) c->amp = v != 0;
    else if (!strcmp(k, "tmvp")) c->tmvp = v != 0;
    else if (!strcmp(k, "qg_depth")) c->qg_depth = v == 3 ? 2 : v;
    else {
      fprintf(stderr, "change of %s at frame %d: the model takes no such change\n", k, frame);
      exit(2);
    }
    if (c->qg_depth < 0 || c->qg_depth > 2) {
      fprintf(stderr, "change at frame %d: qg_depth out of range\n", frame);
      exit(2);
    }
  }
}

/* Fields that the VPS, SPS or PPS carry, so a change of one makes the picture IDR */
static int parameter_sets_differ(const config_t *a, const config_t *b) {
  return a->width != b->width || a->height != b->height || a->conf_right != b->conf_right ||
         a->conf_bottom != b->conf_bottom || a->p010 != b->p010 || a->sao != b->sao ||
         a->dbk != b->dbk || a->amp != b->amp || a->tmvp != b->tmvp ||
         a->qg_depth != b->qg_depth;
}

/* ROI offsets of the CTUs, clamped as alr_fetch clamps them */
static int *read_roi(const char *path, const char *config_path, int count) {
  FILE *f = fopen(path, "rb");
  char joined[8192];
  if (!f && path[0] != '/') {
    const char *slash = strrchr(config_path, '/');
    snprintf(joined, sizeof(joined), "%.*s/%s", slash ? (int)(slash - config_path) : 1,
             slash ? config_path : ".", path);
    f = fopen(joined, "rb");
  }
  if (!f) {
    fprintf(stderr, "cannot open the ROI map %s\n", path);
    exit(2);
  }
  int *map = calloc((size_t)count, sizeof(int));
  for (int n = 0; n < count; n++) {
    int byte = fgetc(f);
    if (byte == EOF) {
      fprintf(stderr, "%s: the ROI map holds fewer than %d CTUs\n", path, count);
      exit(2);
    }
    map[n] = clip3(-51, 51, (int8_t)byte);
  }
  fclose(f);
  return map;
}

static void encode_frame(enc_t *e, FILE *stream) {
  const config_t *c = e->cfg;
  bitbuf_t b;
  ctx_set_t saved;

  long long params_bytes = 0, picture_bytes = 0;
  long stream_start = ftell(stream);
  if (e->idr) {
    bb_init(&b);
    write_vps(&b, e);
    params_bytes += write_nal(stream, NAL_VPS, &b);
    bb_free(&b);
    bb_init(&b);
    write_sps(&b, e);
    params_bytes += write_nal(stream, NAL_SPS, &b);
    bb_free(&b);
    bb_init(&b);
    write_pps(&b, e);
    params_bytes += write_nal(stream, NAL_PPS, &b);
    bb_free(&b);
  }
  picture_bytes = params_bytes;
  rc_frame_start(e);
  e->bin_drops = 0;

  memset(e->blk, 0, sizeof(blk_t) * (size_t)e->blk_stride * ((e->src.height + 3) / 4 + 1));
  e->qp_prev = e->slice_qp;
  for (int row = 0; row < e->ctu_rows; row++) {
    bb_init(&b);
    write_slice_header(&b, e, row);
    cabac_start(&e->cabac, &b);
    if (row == 0)
      cabac_init_contexts(&e->cabac.ctx, e->slice_p, e->slice_qp);
    else
      e->cabac.ctx = saved;
    long long header_bits = 8 * (params_bytes + 6 + (long long)b.len);
    params_bytes = 0;
    for (int col = 0; col < e->ctu_cols; col++) {
      e->ctu_x = col;
      e->ctu_y = row;
      e->ctu_idx = row * e->ctu_cols + col;
      memset(&e->ctu, 0, sizeof(e->ctu));
      decide_ctu(e);
      decide_sao(e);
      e->sao_map[e->ctu_idx] = e->ctu.sao;
      e->cabac.shifts = 0;
      code_ctu(e);
      cabac_terminate(&e->cabac, col == e->ctu_cols - 1);
      e->rcs.bits[e->ctu_idx] = e->cabac.shifts + (col == 0 ? header_bits : 0);
      write_trace(e);
      printf("ctu %d charge %d nxn %d\n", e->ctu_idx, e->s2_charge, e->nxn_cus);
    }
    cabac_finish(&e->cabac);
    e->rcs.bits[e->ctu_idx] += 2 + (8 - b.nbits) % 8;
    bb_align_zero(&b);
    saved = e->cabac.ctx;
    picture_bytes += write_nal(stream, e->idr ? NAL_IDR_W_RADL : NAL_TRAIL_R, &b);
    bb_free(&b);
  }

  long long counted = 0;
  for (int n = 0; n < e->ctu_cols * e->ctu_rows; n++) counted += e->rcs.bits[n];
  if (counted != 8 * picture_bytes) {
    fprintf(stderr, "internal error: CTU bits add up to %lld, the picture has %lld\n", counted,
            8 * picture_bytes);
    exit(2);
  }
  rc_frame_close(e);
  printf("picture %d %s bits %lld stream_bytes %ld buffer %lld forced %d reserve %d bin_drops %d\n",
         e->frame_num, e->idr ? "idr" : "p", counted, ftell(stream) - stream_start, e->rcs.v1,
         e->rcs.forced_ctus, e->rcs.reserve_ctus, e->bin_drops);

  /* loop filters, then the picture becomes the next reference */
  if (c->dbk) deblock_picture(e, &e->rec);
  if (c->sao)
    sao_picture(e, &e->rec, &e->ref);
  else
    for (int k = 0; k < 3; k++)
      memcpy(e->ref.plane[k], e->rec.plane[k],
             sizeof(uint16_t) * e->rec.stride[k] * (k ? e->rec.height / 2 : e->rec.height));

  int w16 = (e->src.width + 15) >> 4;
  for (int y = 0; y < e->src.height; y += 16)
    for (int x = 0; x < e->src.width; x += 16) {
      blk_t *bk = blk_at(e, x, y);
      col_t *cm = &e->col[(y >> 4) * w16 + (x >> 4)];
      cm->inter = bk->pred != PRED_INTRA;
      cm->mv = cm->inter ? bk->mv : (mv_t){0, 0};
    }
}

int main(int argc, char **argv) {
  config_t cfg;
  int arg = 1;
  int random_seed = -1;
  if (argc > 2 && !strcmp(argv[1], "-r")) {
    random_seed = atoi(argv[2]);
    arg = 3;
  }
  if (argc - arg != 3) usage();
  read_config(argv[arg], &cfg);
  if (random_seed >= 0) {
    cfg.random_decisions = 1;
    cfg.seed = (unsigned)random_seed;
  }

  FILE *src = fopen(argv[arg + 1], "rb");
  if (!src) {
    fprintf(stderr, "cannot open %s\n", argv[arg + 1]);
    return 2;
  }
  char path[4096];
  snprintf(path, sizeof(path), "%s.hevc", argv[arg + 2]);
  FILE *stream = fopen(path, "wb");
  snprintf(path, sizeof(path), "%s.trace", argv[arg + 2]);
  FILE *trace = fopen(path, "w");
  snprintf(path, sizeof(path), "%s.yuv", argv[arg + 2]);
  FILE *recon = fopen(path, "wb");
  if (!stream || !trace || !recon) {
    fprintf(stderr, "cannot write the outputs at %s\n", argv[arg + 2]);
    return 2;
  }

  enc_t e;
  memset(&e, 0, sizeof(e));
  e.cfg = &cfg;
  e.bit_depth = cfg.p010 ? 10 : 8;
  e.qp_bd_offset = 6 * (e.bit_depth - 8);
  e.ctu_cols = (cfg.width + CTU_SIZE - 1) / CTU_SIZE;
  e.ctu_rows = (cfg.height + CTU_SIZE - 1) / CTU_SIZE;
  e.qg_size = CTU_SIZE >> cfg.qg_depth;
  e.trace = trace;
  e.rng = cfg.seed * 2654435761u + 1;
  alloc_picture(&e.src, cfg.width, cfg.height);
  alloc_picture(&e.rec, cfg.width, cfg.height);
  alloc_picture(&e.ref, cfg.width, cfg.height);
  alloc_picture(&e.dbk_work, cfg.width, cfg.height);
  e.blk_stride = (cfg.width + 3) / 4 + 1;
  e.blk = calloc((size_t)e.blk_stride * ((cfg.height + 3) / 4 + 1), sizeof(blk_t));
  e.col = calloc((size_t)((cfg.width + 15) / 16) * ((cfg.height + 15) / 16), sizeof(col_t));
  e.sao_map = calloc((size_t)e.ctu_cols * e.ctu_rows, sizeof(sao_t));
  e.ctu_mv = calloc((size_t)e.ctu_cols * e.ctu_rows, sizeof(mv_t));
  if (cfg.roi && cfg.roi_file[0]) e.roi_map = read_roi(cfg.roi_file, argv[arg], e.ctu_cols * e.ctu_rows);

  config_t previous = cfg;
  for (int f = 0; f < cfg.frames; f++) {
    if (!read_frame(src, &e.src, cfg.p010)) {
      fprintf(stderr, "%s: source ends before frame %d\n", argv[arg + 1], f);
      return 2;
    }
    apply_changes(&cfg, f);
    e.qg_size = CTU_SIZE >> cfg.qg_depth;
    e.idr = is_idr(&cfg, f, e.poc) || parameter_sets_differ(&cfg, &previous);
    previous = cfg;
    e.slice_p = !e.idr;
    e.poc = e.idr ? 0 : (e.poc + 1) & 0xFFFF;
    e.tmvp_on = cfg.tmvp && !e.idr;
    e.frame_num = f;
    e.first_picture = after_reset(&cfg, f);
    if (e.first_picture) {
      e.rcs.have_previous = 0;
      e.pressure[0] = e.pressure[1] = 0;
    }

    /* refresh band position, kept for the next P picture */
    if (e.idr) e.refresh_next = 0;
    e.refresh_on = !e.idr && cfg.refresh_width > 0;
    e.refresh_col = e.idr ? 0 : e.refresh_next;
    if (!e.idr)
      e.refresh_next = e.refresh_col + cfg.refresh_width >= e.ctu_cols ? 0 : e.refresh_col + cfg.refresh_width;
    e.slice_qp = cfg.qp;
    e.rc_qp = e.slice_qp;
    encode_frame(&e, stream);
    write_frame(recon, &e.ref, cfg.p010);
  }

  printf("cabac longest_outstanding %d longest_carried %d\n", e.cabac.longest_run,
         e.cabac.longest_carried);

  fclose(src);
  fclose(stream);
  fclose(trace);
  fclose(recon);
  return 0;
}
