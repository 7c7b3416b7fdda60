/* Context layout of the CABAC engine */
#ifndef CABAC_CTX_H
#define CABAC_CTX_H

#include "alr_model.h"

enum {
  CTX_SAO_MERGE = 0,
  CTX_SAO_TYPE = 1,
  CTX_SPLIT_CU = 2,     /* 3 */
  CTX_CU_SKIP = 5,      /* 3 */
  CTX_PRED_MODE = 8,
  CTX_PART_MODE = 9,    /* 4 */
  CTX_PREV_INTRA = 13,
  CTX_CHROMA_PRED = 14,
  CTX_MERGE_FLAG = 15,
  CTX_MERGE_IDX = 16,
  CTX_MVP = 17,
  CTX_RQT_ROOT = 18,
  CTX_MVD_G0 = 19,
  CTX_MVD_G1 = 20,
  CTX_QP_DELTA = 21,    /* 2 */
  CTX_CBF_LUMA = 23,    /* 2 */
  CTX_CBF_CHROMA = 25,  /* 4 */
  CTX_LAST_X = 29,      /* 18 */
  CTX_LAST_Y = 47,      /* 18 */
  CTX_CSBF = 65,        /* 4 */
  CTX_SIG = 69,         /* 42 */
  CTX_GT1 = 111,        /* 24 */
  CTX_GT2 = 135,        /* 6 */
  CTX_COUNT = 141
};

void cabac_bin(cabac_t *e, int ctx, int bin);
void cabac_bypass(cabac_t *e, int bin);
void cabac_bypass_bits(cabac_t *e, uint32_t v, int n);

#endif
