/* Parameter sets, slice segment headers and NAL packing */
#include "alr_model.h"
#include "headers.h"

static void profile_tier_level(bitbuf_t *b, const enc_t *e) {
  int profile = e->bit_depth == 10 ? 2 : 1;
  bb_put(b, 0, 2);
  bb_put(b, 0, 1);
  bb_put(b, (uint32_t)profile, 5);
  for (int j = 0; j < 32; j++) bb_put(b, j == profile || (profile == 1 && j == 2), 1);
  bb_put(b, 1, 1); /* progressive source */
  bb_put(b, 0, 1);
  bb_put(b, 0, 1);
  bb_put(b, 1, 1); /* frame only */
  bb_put(b, 0, 32);
  bb_put(b, 0, 12);
  bb_put(b, 123, 8);
}

void write_vps(bitbuf_t *b, const enc_t *e) {
  bb_put(b, 0, 4);
  bb_put(b, 1, 1);
  bb_put(b, 1, 1);
  bb_put(b, 0, 6);
  bb_put(b, 0, 3);
  bb_put(b, 1, 1);
  bb_put(b, 0xFFFF, 16);
  profile_tier_level(b, e);
  bb_put(b, 1, 1);
  bb_ue(b, 1);
  bb_ue(b, 0);
  bb_ue(b, 0);
  bb_put(b, 0, 6);
  bb_ue(b, 0);
  bb_put(b, 0, 1);
  bb_put(b, 0, 1);
  bb_trailing(b);
}

void write_sps(bitbuf_t *b, const enc_t *e) {
  const config_t *c = e->cfg;
  bb_put(b, 0, 4);
  bb_put(b, 0, 3);
  bb_put(b, 1, 1);
  profile_tier_level(b, e);
  bb_ue(b, 0);
  bb_ue(b, 1);
  bb_ue(b, (uint32_t)c->width);
  bb_ue(b, (uint32_t)c->height);
  int window = c->conf_right || c->conf_bottom;
  bb_put(b, window, 1);
  if (window) {
    bb_ue(b, 0);
    bb_ue(b, (uint32_t)c->conf_right / 2);
    bb_ue(b, 0);
    bb_ue(b, (uint32_t)c->conf_bottom / 2);
  }
  bb_ue(b, (uint32_t)e->bit_depth - 8);
  bb_ue(b, (uint32_t)e->bit_depth - 8);
  bb_ue(b, 12);
  bb_put(b, 1, 1);
  bb_ue(b, 1);
  bb_ue(b, 0);
  bb_ue(b, 0);
  bb_ue(b, 0); /* min CB 8 */
  bb_ue(b, 2); /* CTB 32 */
  bb_ue(b, 0); /* min TB 4 */
  bb_ue(b, 3); /* max TB 32 */
  bb_ue(b, 0);
  bb_ue(b, 0);
  bb_put(b, 0, 1);
  bb_put(b, (uint32_t)c->amp, 1);
  bb_put(b, (uint32_t)c->sao, 1);
  bb_put(b, 0, 1);
  bb_ue(b, 1);
  bb_ue(b, 1); /* one negative picture */
  bb_ue(b, 0);
  bb_ue(b, 0);
  bb_put(b, 1, 1);
  bb_put(b, 0, 1);
  bb_put(b, (uint32_t)c->tmvp, 1);
  bb_put(b, 1, 1);
  bb_put(b, 0, 1);
  bb_put(b, 0, 1);
  bb_trailing(b);
}

void write_pps(bitbuf_t *b, const enc_t *e) {
  const config_t *c = e->cfg;
  bb_ue(b, 0);
  bb_ue(b, 0);
  bb_put(b, 1, 1); /* dependent slice segments */
  bb_put(b, 0, 1);
  bb_put(b, 0, 3);
  bb_put(b, 0, 1);
  bb_put(b, 0, 1);
  bb_ue(b, 0);
  bb_ue(b, 0);
  bb_se(b, 0);
  bb_put(b, 0, 1);
  bb_put(b, 0, 1);
  bb_put(b, 1, 1); /* cu_qp_delta_enabled_flag */
  bb_ue(b, (uint32_t)c->qg_depth);
  bb_se(b, 0);
  bb_se(b, 0);
  bb_put(b, 0, 1);
  bb_put(b, 0, 1);
  bb_put(b, 0, 1);
  bb_put(b, 0, 1);
  bb_put(b, 0, 1);
  bb_put(b, 0, 1);
  bb_put(b, 1, 1); /* loop filter across slices */
  bb_put(b, 1, 1); /* deblocking control present */
  bb_put(b, 0, 1);
  bb_put(b, (uint32_t)!c->dbk, 1);
  if (c->dbk) {
    bb_se(b, 0);
    bb_se(b, 0);
  }
  bb_put(b, 0, 1);
  bb_put(b, 0, 1);
  bb_ue(b, 0);
  bb_put(b, 0, 1);
  bb_put(b, 0, 1);
  bb_trailing(b);
}

void write_slice_header(bitbuf_t *b, const enc_t *e, int row) {
  const config_t *c = e->cfg;
  int first = row == 0;
  bb_put(b, (uint32_t)first, 1);
  if (e->idr) bb_put(b, 0, 1);
  bb_ue(b, 0);
  if (!first) {
    int ctus = e->ctu_cols * e->ctu_rows, bits = 0;
    while ((1 << bits) < ctus) bits++;
    bb_put(b, 1, 1);
    bb_put(b, (uint32_t)(row * e->ctu_cols), bits);
    bb_put(b, 1, 1);
    bb_align_zero(b);
    return;
  }
  bb_ue(b, e->slice_p ? 1 : 2);
  if (!e->idr) {
    bb_put(b, (uint32_t)e->poc & 0xFFFF, 16);
    bb_put(b, 1, 1);
    if (c->tmvp) bb_put(b, (uint32_t)e->tmvp_on, 1);
  }
  if (c->sao) {
    bb_put(b, 1, 1);
    bb_put(b, 1, 1);
  }
  if (e->slice_p) {
    bb_put(b, 0, 1);
    bb_ue(b, 0);
  }
  bb_se(b, e->slice_qp - 26);
  if (c->sao || c->dbk) bb_put(b, 1, 1);
  bb_put(b, 1, 1);
  bb_align_zero(b);
}

/* Annex B: start code, NAL header and emulation prevention */
long write_nal(FILE *out, int type, const bitbuf_t *rbsp) {
  static const uint8_t start[4] = {0, 0, 0, 1};
  uint8_t header[2] = {(uint8_t)(type << 1), 1};
  fwrite(start, 1, 4, out);
  fwrite(header, 1, 2, out);
  int zeros = 0;
  long size = 6;
  for (size_t i = 0; i < rbsp->len; i++) {
    uint8_t v = rbsp->buf[i];
    if (zeros == 2 && v <= 3) {
      fputc(3, out);
      zeros = 0;
    }
    size++;
    fputc(v, out);
    zeros = v == 0 ? zeros + 1 : 0;
  }
  return size;
}
