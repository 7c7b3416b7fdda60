// Types of the merge and AMVP list builder
package alr_mrg_pkg;

  import alr_pkg::*;

  localparam int unsigned NumMergeCand = 5;
  localparam int unsigned NumAmvpCand = 2;

  // Spatial neighbours in request order
  typedef enum logic [2:0] {
    NbrA0 = 3'd0,
    NbrA1 = 3'd1,
    NbrB0 = 3'd2,
    NbrB1 = 3'd3,
    NbrB2 = 3'd4
  } nbr_idx_e;

  typedef struct packed {
    logic avail;
    mv_t  mv;
  } nbr_mv_t;

  typedef struct packed {
    logic [PicDimW-1:0] pic_x;
    logic [PicDimW-1:0] pic_y;
    logic [4:0]         x;
    logic [4:0]         y;
    logic [5:0]         w;
    logic [5:0]         h;
    part_mode_e         part;
    logic               part_idx;
    logic [PicDimW-1:0] width;
    logic [PicDimW-1:0] height;
    logic               tmvp;
    nbr_mv_t [4:0]      nbr;
    col_mv_t [5:0]      col;
  } mrg_req_t;

  // A blocked entry must not be chosen, because in a refreshed CTU its value
  // could depend on co-located motion outside the refreshed area
  typedef struct packed {
    mv_t [NumMergeCand-1:0]  merge;
    mv_t [NumAmvpCand-1:0]   amvp;
    logic [NumMergeCand-1:0] merge_block;
    logic [NumAmvpCand-1:0]  amvp_block;
  } mrg_res_t;

  typedef struct packed {
    logic [15:0] ime_lambda;
    logic [23:0] azb_limit;
  } skip_cfg_t;

  typedef struct packed {
    logic       usable;
    logic [2:0] best;
    logic [2:0] first;
    logic       azb;
  } skip_res_t;

endpackage
