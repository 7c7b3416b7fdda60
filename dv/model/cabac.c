/* Bit writer and CABAC engine */
#include <stdlib.h>
#include <string.h>

#include "alr_model.h"
#include "cabac_ctx.h"

void bb_init(bitbuf_t *b) {
  b->cap = 4096;
  b->buf = malloc(b->cap);
  b->len = 0;
  b->cur = 0;
  b->nbits = 0;
}

void bb_free(bitbuf_t *b) {
  free(b->buf);
  b->buf = NULL;
}

static void bb_byte(bitbuf_t *b, uint8_t v) {
  if (b->len == b->cap) {
    b->cap *= 2;
    b->buf = realloc(b->buf, b->cap);
  }
  b->buf[b->len++] = v;
}

void bb_put(bitbuf_t *b, uint32_t v, int n) {
  for (int i = n - 1; i >= 0; i--) {
    b->cur = (b->cur << 1) | ((v >> i) & 1);
    if (++b->nbits == 8) {
      bb_byte(b, (uint8_t)b->cur);
      b->cur = 0;
      b->nbits = 0;
    }
  }
}

void bb_ue(bitbuf_t *b, uint32_t v) {
  uint32_t code = v + 1;
  int len = 0;
  while ((code >> len) > 1) len++;
  bb_put(b, 0, len);
  bb_put(b, code, len + 1);
}

void bb_se(bitbuf_t *b, int v) { bb_ue(b, v > 0 ? 2 * v - 1 : -2 * v); }

void bb_trailing(bitbuf_t *b) {
  bb_put(b, 1, 1);
  bb_align_zero(b);
}

void bb_align_zero(bitbuf_t *b) {
  while (b->nbits) bb_put(b, 0, 1);
}

/* initValue of every context for initType 0 (I) and 1 (P), HEVC 9.3.2.2.
   Elements that I slices never code take 154. */
static const uint8_t ctx_init_i[CTX_COUNT] = {
    153, 200,
    139, 141, 157,
    154, 154, 154,
    154,
    184, 154, 154, 154,
    184,
    63,
    154, 154, 154, 154, 154, 154,
    154, 154,
    111, 141,
    94, 138, 182, 154,
    110, 110, 124, 125, 140, 153, 125, 127, 140, 109, 111, 143, 127, 111, 79, 108, 123, 63,
    110, 110, 124, 125, 140, 153, 125, 127, 140, 109, 111, 143, 127, 111, 79, 108, 123, 63,
    91, 171, 134, 141,
    111, 111, 125, 110, 110, 94, 124, 108, 124, 107, 125, 141, 179, 153, 125, 107, 125, 141,
    179, 153, 125, 107, 125, 141, 179, 153, 125, 140, 139, 182, 182, 152, 136, 152, 136, 153,
    136, 139, 111, 136, 139, 111,
    140, 92, 137, 138, 140, 152, 138, 139, 153, 74, 149, 92, 139, 107, 122, 152, 140, 179,
    166, 182, 140, 227, 122, 197,
    138, 153, 136, 167, 152, 152};

static const uint8_t ctx_init_p[CTX_COUNT] = {
    153, 185,
    107, 139, 126,
    197, 185, 201,
    149,
    154, 139, 154, 154,
    154,
    152,
    110, 122, 168, 79, 140, 198,
    154, 154,
    153, 111,
    149, 107, 167, 154,
    125, 110, 94, 110, 95, 79, 125, 111, 110, 78, 110, 111, 111, 95, 94, 108, 123, 108,
    125, 110, 94, 110, 95, 79, 125, 111, 110, 78, 110, 111, 111, 95, 94, 108, 123, 108,
    121, 140, 61, 154,
    155, 154, 139, 153, 139, 123, 123, 63, 153, 166, 183, 140, 136, 153, 154, 166, 183, 140,
    136, 153, 154, 166, 183, 140, 136, 153, 154, 170, 153, 123, 123, 107, 121, 107, 121, 167,
    151, 183, 140, 151, 183, 140,
    154, 196, 196, 167, 154, 152, 167, 182, 182, 134, 149, 136, 153, 121, 136, 137, 169, 194,
    166, 167, 154, 167, 137, 182,
    107, 167, 91, 122, 107, 167};

/* Range table and state transitions */
static const uint8_t range_lps[64][4] = {
    {128, 176, 208, 240}, {128, 167, 197, 227}, {128, 158, 187, 216}, {123, 150, 178, 205},
    {116, 142, 169, 195}, {111, 135, 160, 185}, {105, 128, 152, 175}, {100, 122, 144, 166},
    {95, 116, 137, 158},  {90, 110, 130, 150},  {85, 104, 123, 142},  {81, 99, 117, 135},
    {77, 94, 111, 128},   {73, 89, 105, 122},   {69, 85, 100, 116},   {66, 80, 95, 110},
    {62, 76, 90, 104},    {59, 72, 86, 99},     {56, 69, 81, 94},     {53, 65, 77, 89},
    {51, 62, 73, 85},     {48, 59, 69, 80},     {46, 56, 66, 76},     {43, 53, 63, 72},
    {41, 50, 59, 69},     {39, 48, 56, 65},     {37, 45, 54, 62},     {35, 43, 51, 59},
    {33, 41, 48, 56},     {32, 39, 46, 53},     {30, 37, 43, 50},     {29, 35, 41, 48},
    {27, 33, 39, 45},     {26, 31, 37, 43},     {24, 30, 35, 41},     {23, 28, 33, 39},
    {22, 27, 32, 37},     {21, 26, 30, 35},     {20, 24, 29, 33},     {19, 23, 27, 31},
    {18, 22, 26, 30},     {17, 21, 25, 28},     {16, 20, 23, 27},     {15, 19, 22, 25},
    {14, 18, 21, 24},     {14, 17, 20, 23},     {13, 16, 19, 22},     {12, 15, 18, 21},
    {12, 14, 17, 20},     {11, 14, 16, 19},     {11, 13, 15, 18},     {10, 12, 15, 17},
    {10, 12, 14, 16},     {9, 11, 13, 15},      {9, 11, 12, 14},      {8, 10, 12, 14},
    {8, 9, 11, 13},       {7, 9, 11, 12},       {7, 9, 10, 12},       {7, 8, 10, 11},
    {6, 8, 9, 11},        {6, 7, 9, 10},        {6, 7, 8, 9},         {2, 2, 2, 2}};

static const uint8_t next_lps[64] = {
    0,  0,  1,  2,  2,  4,  4,  5,  6,  7,  8,  9,  9,  11, 11, 12, 13, 13, 15, 15, 16, 16,
    18, 18, 19, 19, 21, 21, 22, 22, 23, 24, 24, 25, 26, 26, 27, 27, 28, 29, 29, 30, 30, 30,
    31, 32, 32, 33, 33, 33, 34, 34, 35, 35, 35, 36, 36, 36, 37, 37, 37, 38, 38, 63};

void cabac_init_contexts(ctx_set_t *c, int slice_p, int qp) {
  const uint8_t *init = slice_p ? ctx_init_p : ctx_init_i;
  int q = clip3(0, 51, qp);
  for (int i = 0; i < CTX_COUNT; i++) {
    int slope = (init[i] >> 4) * 5 - 45;
    int offset = ((init[i] & 15) << 3) - 16;
    int pre = clip3(1, 126, ((slope * q) >> 4) + offset);
    c->mps[i] = pre > 63;
    c->state[i] = pre > 63 ? pre - 64 : 63 - pre;
  }
}

void cabac_start(cabac_t *e, bitbuf_t *out) {
  e->out = out;
  e->low = 0;
  e->range = 510;
  e->outstanding = 0;
  e->first = 1;
}

static void put_bit(cabac_t *e, int bit) {
  if (e->first)
    e->first = 0;
  else
    bb_put(e->out, bit, 1);

  if (e->outstanding > e->longest_run) e->longest_run = e->outstanding;
  if (bit && e->outstanding > e->longest_carried) e->longest_carried = e->outstanding;
  for (; e->outstanding > 0; e->outstanding--) bb_put(e->out, 1 - bit, 1);
}

static void renorm(cabac_t *e) {
  while (e->range < 256) {
    if (e->low < 256) {
      put_bit(e, 0);
    } else if (e->low >= 512) {
      e->low -= 512;
      put_bit(e, 1);
    } else {
      e->low -= 256;
      e->outstanding++;
    }
    e->range <<= 1;
    e->low <<= 1;
    e->shifts++;
  }
}

void cabac_bin(cabac_t *e, int ctx, int bin) {
  uint8_t *state = &e->ctx.state[ctx];
  uint8_t *mps = &e->ctx.mps[ctx];
  uint32_t lps = range_lps[*state][(e->range >> 6) & 3];
  e->bins++;
  e->range -= lps;
  if (bin != *mps) {
    e->low += e->range;
    e->range = lps;
    if (*state == 0) *mps = 1 - *mps;
    *state = next_lps[*state];
  } else if (*state < 62) {
    (*state)++;
  }
  renorm(e);
}

void cabac_bypass(cabac_t *e, int bin) {
  e->bins++;
  e->shifts++;
  e->low <<= 1;
  if (bin) e->low += e->range;
  if (e->low >= 1024) {
    put_bit(e, 1);
    e->low -= 1024;
  } else if (e->low < 512) {
    put_bit(e, 0);
  } else {
    e->low -= 512;
    e->outstanding++;
  }
}

void cabac_bypass_bits(cabac_t *e, uint32_t v, int n) {
  for (int i = n - 1; i >= 0; i--) cabac_bypass(e, (v >> i) & 1);
}

void cabac_terminate(cabac_t *e, int bin) {
  e->bins++;
  e->range -= 2;
  if (bin) {
    e->low += e->range;
    e->range = 2;
    renorm(e);
  } else {
    renorm(e);
  }
}

/* Flush after a terminating 1; the last written bit is the stop bit */
void cabac_finish(cabac_t *e) {
  put_bit(e, (e->low >> 9) & 1);
  bb_put(e->out, ((e->low >> 7) & 3) | 1, 2);
}
