/* Parameter sets, slice segment headers and NAL packing */
#ifndef HEADERS_H
#define HEADERS_H

#include "alr_model.h"

enum { NAL_TRAIL_R = 1, NAL_IDR_W_RADL = 19, NAL_VPS = 32, NAL_SPS = 33, NAL_PPS = 34 };

void write_vps(bitbuf_t *b, const enc_t *e);
void write_sps(bitbuf_t *b, const enc_t *e);
void write_pps(bitbuf_t *b, const enc_t *e);
void write_slice_header(bitbuf_t *b, const enc_t *e, int row);
/* Returns the bytes of the NAL unit without emulation prevention */
long write_nal(FILE *out, int type, const bitbuf_t *rbsp);

#endif
