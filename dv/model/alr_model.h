/* Reference model of Alrescha-VENC: shared types and entry points */
#ifndef ALR_MODEL_H
#define ALR_MODEL_H

#include <stdint.h>
#include <stdio.h>

#define CTU_SIZE 32
#define CTU_LOG2 5
#define MAX_MERGE 5

enum { PRED_SKIP = 0, PRED_INTER = 1, PRED_INTRA = 2 };
enum {
  PART_2Nx2N = 0, PART_2NxN, PART_Nx2N, PART_NxN,
  PART_2NxnU, PART_2NxnD, PART_nLx2N, PART_nRx2N
};
enum { SAO_OFF = 0, SAO_BAND = 1, SAO_EDGE = 2 };
enum { RC_FIXED = 0, RC_CBR = 1, RC_VBR = 2 };

typedef struct {
  int x, y;
} mv_t;

/* Encoder keys of a test file */
typedef struct {
  int width, height, conf_right, conf_bottom;
  int p010;
  int frames;
  int qp, min_qp, max_qp, qg_depth, rc_mode;
  long rc_frame_bits, rc_ctu_bits, rc_peak_bits;
  int aq, roi;
  int sao, dbk, amp, tmvp;
  int idr_period, refresh_width;
  int force_idr[256];
  int num_force_idr;
  int reset_frames[256]; /* frames encoded right after a soft or hard reset */
  int num_reset_frames;
  char roi_file[4096]; /* ROI map, one signed byte per CTU */
  int random_decisions; /* self-check only: legal random choices */
  unsigned seed;
  /* shadow register writes that take effect from a given picture on */
  struct {
    int frame, value;
    char key[16];
  } change[64];
  int num_changes;
} config_t;

/* Planar picture, samples right-aligned in 16 bits */
typedef struct {
  int width, height;
  uint16_t *plane[3];
  int stride[3];
} picture_t;

/* One CU of the syntax buffer, the fields of alr_pkg::cu_syn_t */
typedef struct {
  int x8, y8, log2_size;
  int pred, part;
  int merge_flag[2], merge_idx[2], mvp_flag[2];
  mv_t mvd[2], mv[2];
  int prev_intra_flag[4], mpm_idx[4], rem_mode[4], luma_mode[4];
  int chroma_pred_mode, chroma_mode;
  int root_cbf, cbf_luma[4], cbf_cb[4], cbf_cr[4];
  int qpd_coded, qp_delta, qp_y;
  int guard_level;
  int frame_guard;
  /* coefficients at their place in the CU */
  int16_t coef[3][CTU_SIZE * CTU_SIZE];
} cu_t;

typedef struct {
  int type, band_pos, eo_class;
  int offset[4];
} sao_comp_t;

typedef struct {
  int merge_left, merge_up;
  sao_comp_t comp[3];
} sao_t;

typedef struct {
  int split32, split16[4];
  int num_cu;
  cu_t cu[16];
  sao_t sao;
} ctu_t;

/* Per 4x4 block facts of the current picture */
typedef struct {
  uint8_t coded;      /* CU decoded (merge, AMVP, split and skip contexts) */
  uint8_t recon;      /* samples reconstructed (intra neighbours) */
  uint8_t pred;       /* PRED_SKIP, PRED_INTER or PRED_INTRA */
  uint8_t depth;      /* coding-tree depth */
  uint8_t intra_mode; /* luma intra mode */
  uint8_t nz;         /* luma TU holds a nonzero level */
  uint8_t tu_edge_v, tu_edge_h, pu_edge_v, pu_edge_h;
  int8_t qp;
  mv_t mv;
} blk_t;

typedef struct {
  int inter;
  mv_t mv;
} col_t;

/* Bit writer */
typedef struct {
  uint8_t *buf;
  size_t len, cap;
  uint32_t cur;
  int nbits;
} bitbuf_t;

void bb_init(bitbuf_t *b);
void bb_free(bitbuf_t *b);
void bb_put(bitbuf_t *b, uint32_t v, int n);
void bb_ue(bitbuf_t *b, uint32_t v);
void bb_se(bitbuf_t *b, int v);
void bb_trailing(bitbuf_t *b);
void bb_align_zero(bitbuf_t *b);

/* CABAC */
typedef struct {
  uint8_t state[256];
  uint8_t mps[256];
} ctx_set_t;

typedef struct {
  bitbuf_t *out;
  uint32_t low, range;
  int outstanding, first;
  ctx_set_t ctx;
  long bins;
  long shifts; /* renormalization shifts of the range, for the CTU bit count */
  int longest_run;     /* outstanding bits released at once, over the whole stream */
  int longest_carried; /* the same, for runs that a carry turned into zeros */
} cabac_t;

void cabac_init_contexts(ctx_set_t *c, int slice_p, int qp);
void cabac_start(cabac_t *e, bitbuf_t *out);
void cabac_finish(cabac_t *e);
void cabac_terminate(cabac_t *e, int bin);

/* Records of the search stage for one CTU */
typedef struct {
  int split32, split16[4];
  int part[21];
  mv_t pu_mv[21][2];
  mv_t ctu_mv;
} ime_res_t;

typedef struct {
  int split32, split16[4], nxn[16];
  int cand32[3], cand16[4][3], cand8[16][3], cand4[64][3];
} intra_res_t;

typedef struct {
  int ctu_qp, md_lambda, ime_lambda;
  int qg_qp[16]; /* quantizer target per 8x8 in z-order */
  long long bit_allow;
} rc_res_t;

/* Rate-control state across CTUs and pictures */
#define MAX_CTUS 2048
typedef struct {
  long long qf, v0, v0_next, v1;
  int have_previous, detect, changed, cut, q_prev;
  int forced_ctus; /* CTUs that the frame-bit guard ended forced */
  int reserve_ctus; /* CTUs forced as a whole, coded in their reserved forced form */
  long m32[MAX_CTUS];
  long long bits[MAX_CTUS], allow[MAX_CTUS];
  long long bound[MAX_CTUS]; /* frame-bit bound that each CTU left at its end in S2 */
} rc_state_t;

typedef struct {
  int win_x, win_y;
  mv_t pmv;
  int in_band, refresh_limited, refresh_limit_x, refresh_edge;
} ctu_info_t;

/* Stream-level state kept by the frame loop */
typedef struct {
  const config_t *cfg;
  int bit_depth, qp_bd_offset;
  int ctu_cols, ctu_rows;
  int idr, slice_p, poc, slice_qp;
  int frame_num, first_picture; /* coding index, and first picture after a reset */
  int tmvp_on;
  int refresh_on, refresh_col, refresh_next; /* column intra refresh of the picture */
  picture_t src, rec, ref;
  picture_t dbk_work; /* deblocked neighbourhood of the CTU for SAO */
  blk_t *blk;
  int blk_stride;
  col_t *col; /* motion of the reference picture, per 16x16 */
  int qp_prev;    /* qPY_PREV in decoding order */
  int qg_pred, qg_qp, qg_delta_coded;
  int force_zero;
  int syn_qpd_coded;
  int ctu_idx;
  int ctu_x, ctu_y;
  int qg_size;
  ctu_t ctu;
  sao_t *sao_map;
  FILE *trace;
  cabac_t cabac;
  int rc_qp;
  unsigned rng;
  ime_res_t ime;
  intra_res_t intra;
  rc_res_t rc;
  rc_state_t rcs;
  ctu_info_t info;
  mv_t *ctu_mv;   /* 32x32 vectors of this picture, by coding index */
  int *roi_map;   /* ROI offsets by coding index, NULL when ROI is off */
  int bin_used;
  int bin_drops;  /* blocks the bin guard dropped in the picture */
  int ctu_drops;  /* the same in the CTU */
  int pressure[2]; /* bin pressure offsets of I and P pictures */
  int press;      /* offset of the CTU */
  int s2_charge;  /* final cycle guard charge of the CTU */
  int nxn_cus;    /* 8x8 intra-only CUs of the CTU with NxN in the CU list */
  long long bit_flight, bit_base, bit_used; /* frame-bit guard of the CTU */
  int bit_forced;
  int cu_no_residual;
  int cu_kept; /* a block of the CU has kept its residual */
} enc_t;

/* transform.c */
void fwd_transform(const int *resid, int *coef, int log2, int dst, int bit_depth);
void inv_transform(const int *coef, int *resid, int log2, int dst, int bit_depth);
void quantize(const int *coef, int16_t *level, int log2, int qp, int bit_depth, int intra);
void dequantize(const int16_t *level, int *coef, int log2, int qp, int bit_depth);
int chroma_qp(int qp_y, int qp_bd_offset);

/* predict.c */
void intra_predict(enc_t *e, int comp, int x, int y, int log2, int mode, int *pred);
void intra_core(const int *ref, int log2, int mode, int bd, int filter, int edge, int *pred);
void intra_substitute(int *ref, int total, int any, int bd);
void inter_predict(enc_t *e, int comp, int x, int y, int w, int h, mv_t mv, int *pred);

/* mvpred.c */
int merge_list(enc_t *e, int xcb, int ycb, int ncb, int xpb, int ypb, int w, int h,
               int part, int part_idx, mv_t *list, int *num_spatial);
int amvp_list(enc_t *e, int xcb, int ycb, int ncb, int xpb, int ypb, int w, int h,
              int part_idx, mv_t *list);

/* loopfilter.c */
void deblock_picture(enc_t *e, picture_t *pic);
void deblock_window(enc_t *e, picture_t *work, int x0, int y0);
void sao_picture(enc_t *e, const picture_t *in, picture_t *out);

/* syntax.c */
void code_sao(enc_t *e, const sao_t *s, int rx, int ry);
void scan_pos(int scan, int size, int i, int *x, int *y);
int block_scan(int intra, int log2, int comp, int mode);
void code_ctu(enc_t *e);

/* rc.c */
void rc_frame_start(enc_t *e);
void rc_frame_close(enc_t *e);
void rc_ctu(enc_t *e);
int guard_sao_max(const enc_t *e);
int guard_sao_off(const enc_t *e);
int guard_split(void);
int guard_intra_cbf(void);
int guard_res_extra(void);
int guard_forced_cu(const enc_t *e, int size);
int guard_end(const enc_t *e, int n);
int guard_header(const enc_t *e, int n);
long long guard_forced_ctu(const enc_t *e, int n);
int md_lambda_of(int q);

/* search.c */
void window_ctu(enc_t *e);
void ime_ctu(enc_t *e);
void intra_rough_ctu(enc_t *e);
void node_geometry(int node, int *x, int *y, int *size);
int part_bits(int part, int size, int amp);

/* md.c */
void md_ctu(enc_t *e);

/* decide.c */
void decide_ctu(enc_t *e);
void decide_sao(enc_t *e);

/* sao.c */
void sao_ctu(enc_t *e);

/* encode.c */
blk_t *blk_at(enc_t *e, int x, int y);
int in_picture(enc_t *e, int x, int y);
void part_geometry(int part, int ncb, int idx, int *x, int *y, int *w, int *h);
int num_parts(int part);
int qp_pred(enc_t *e, int xqg, int yqg);
void cu_reconstruct(enc_t *e, cu_t *cu, int target_qp);
void cu_mark(enc_t *e, cu_t *cu);
void intra_mpm(enc_t *e, int x, int y, int *cand);
int chroma_mode_of(int chroma_pred_mode, int luma_mode);
unsigned rnd(enc_t *e);

int cu_any_cbf(const cu_t *cu);

static inline int clip3(int lo, int hi, int v) { return v < lo ? lo : v > hi ? hi : v; }

#endif
