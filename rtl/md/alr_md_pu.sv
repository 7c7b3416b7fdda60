// Inter PUs of the S2 sequencer. We request the merge list of the CU for the
// skip check and then the lists of each searched PU, take its IME vector
// through the half and quarter refinement steps, and code the final vector
// as a merge index or an AMVP predictor with its difference. When the cycle
// guard drops both steps and the IME vector is no merge candidate, the PU
// takes the first merge candidate within three quarter samples of it.
`include "alr_assert.svh"

module alr_md_pu
  import alr_pkg::*;
  import alr_md_pkg::*;
  import alr_mrg_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             clear_i,
    input md_state_e                        state_i,
    input frame_cfg_t                       cfg_i,
    input col_mv_t    [           5:0]      col_i,
    input logic       [   PicDimW-1:0]      pic_x_i,
    input logic       [   PicDimW-1:0]      pic_y_i,
    input cu_desc_t                         cu_i,
    input logic                             two_pus_i,
    input rect_t      [           1:0]      pu_box_i,
    input mv_t        [NumCuNodes-1:0][1:0] ime_mv_i,
    input logic       [          15:0]      ime_lambda_i,
    input logic       [           5:0]      q_index_i,
    input logic                             pred_idle_i,
    input logic                             ref_half_en_i,
    input logic                             ref_quarter_en_i,

    // Merge lists and skip check
    output logic            mrg_req_valid_o,
    output mrg_req_t        mrg_req_o,
    input  logic            mrg_res_valid_i,
    input  mrg_res_t        mrg_res_i,
    output logic            skip_start_o,
    output skip_cfg_t       skip_cfg_o,
    output rect_t           pu_rect_o,
    input  nbr_mv_t   [4:0] pu_nbr_i,
    output mv_t       [4:0] merge_list_o,

    // Fractional refinement
    output mv_t  [NumMergeCand-1:0] ref_merge_o,
    output mv_t  [             1:0] ref_amvp_o,
    output logic [NumMergeCand-1:0] ref_merge_block_o,
    output logic [             1:0] ref_amvp_block_o,
    output logic                    ref_quarter_o,
    output logic                    ref_done_o,
    output mv_t                     ref_mv_o,
    input  logic                    ref_best_valid_i,
    input  mv_t                     ref_best_mv_i,

    // PU being coded and the coded PUs of the CU
    output logic                   pu_idx_o,
    output logic                   pu_next_o,
    output logic                   pu_first_o,
    output logic  [RateW-1:0]      pu_rate_o,
    output logic                   pu0_valid_o,
    output rect_t                  pu0_rect_o,
    output mv_t                    pu0_mv_o,
    output logic  [      1:0]      merge_flag_o,
    output logic  [      1:0][2:0] merge_idx_o,
    output logic  [      1:0]      mvp_flag_o,
    output mv_t   [      1:0]      mvd_o,
    output mv_t   [      1:0]      mv_o
);
  logic [5:0] cu_size;

  assign cu_size = 6'd1 << cu_i.log2_size;

  // Merge list of the CU and coded PUs
  mv_t  [             4:0]      merge_list_q;
  logic [             1:0]      pu_q;
  logic [             1:0]      merge_flag_q;
  logic [             1:0][2:0] merge_idx_q;
  logic [             1:0]      mvp_flag_q;
  mv_t  [             1:0]      mvd_q;
  mv_t  [             1:0]      mv_q;

  // Lists and vector of the PU being refined and coded
  mv_t  [NumMergeCand-1:0]      pu_merge_q;
  mv_t  [             1:0]      pu_amvp_q;
  logic [NumMergeCand-1:0]      pu_merge_block_q;
  logic [             1:0]      pu_amvp_block_q;
  mv_t                          pu_mv_q;
  logic                         ref_quarter_q;
  logic                         ref_done_q;
  mv_t                          ime_mv;

  assign ime_mv = ime_mv_i[cu_i.node][pu_q[0]];

  // Merge candidate within the reach of both steps
  logic [NumMergeCand-1:0] near;
  logic [NumMergeCand-1:0] same;
  mv_t                     snap_mv;

  function automatic logic within_three(input logic [15:0] a, input logic [15:0] b);
    logic signed [16:0] diff;
    diff = 17'($signed(a)) - 17'($signed(b));
    return (diff >= -17'sd3) && (diff <= 17'sd3);
  endfunction

  always_comb begin
    for (int k = 0; k < NumMergeCand; k++) begin
      near[k] = !pu_merge_block_q[k] && within_three(pu_merge_q[k].x, pu_mv_q.x) &&
          within_three(pu_merge_q[k].y, pu_mv_q.y);
      same[k] = !pu_merge_block_q[k] && (pu_merge_q[k] == pu_mv_q);
    end
    snap_mv = pu_mv_q;
    for (int k = NumMergeCand - 1; k >= 0; k--) begin
      if (near[k] && same == '0) begin
        snap_mv = pu_merge_q[k];
      end
    end
  end

  // Coding of the final vector
  pu_code_t final_code;
  mv_t      final_pred;

  assign final_code = pu_code(pu_mv_q, pu_merge_q, pu_amvp_q, pu_merge_block_q, pu_amvp_block_q);
  assign final_pred = pu_amvp_q[final_code.mvp_flag];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_list_q <= '0;
      pu_q <= '0;
      merge_flag_q <= '0;
      merge_idx_q <= '0;
      mvp_flag_q <= '0;
      mvd_q <= '0;
      mv_q <= '0;
      pu_merge_q <= '0;
      pu_amvp_q <= '0;
      pu_merge_block_q <= '0;
      pu_amvp_block_q <= '0;
      pu_mv_q <= '0;
      ref_quarter_q <= 1'b0;
      ref_done_q <= 1'b0;
    end else if (clear_i) begin
      ref_done_q <= 1'b0;
    end else begin
      unique case (state_i)
        SCuStart: begin
          pu_q <= '0;
          merge_flag_q <= '0;
          merge_idx_q <= '0;
          mvp_flag_q <= '0;
          mvd_q <= '0;
          mv_q <= '0;
        end
        SMrgWait: begin
          if (mrg_res_valid_i) begin
            merge_list_q <= mrg_res_i.merge;
          end
        end
        SPuWait: begin
          if (mrg_res_valid_i) begin
            pu_merge_q <= mrg_res_i.merge;
            pu_amvp_q <= mrg_res_i.amvp;
            pu_merge_block_q <= mrg_res_i.merge_block;
            pu_amvp_block_q <= mrg_res_i.amvp_block;
            pu_mv_q <= ime_mv;
            ref_quarter_q <= 1'b0;
          end
        end
        SPuSnap: begin
          pu_mv_q <= snap_mv;
        end
        SRefWait: begin
          if (ref_best_valid_i) begin
            pu_mv_q <= ref_best_mv_i;
            ref_done_q <= 1'b1;
          end
          if ((ref_best_valid_i || ref_done_q) && pred_idle_i) begin
            ref_done_q <= 1'b0;
            if (!ref_quarter_q && ref_quarter_en_i) begin
              ref_quarter_q <= 1'b1;
            end
          end
        end
        SPuFix: begin
          mv_q[pu_q[0]] <= pu_mv_q;
          merge_flag_q[pu_q[0]] <= final_code.merge;
          merge_idx_q[pu_q[0]] <= final_code.merge_idx;
          mvp_flag_q[pu_q[0]] <= final_code.mvp_flag;
          if (!final_code.merge) begin
            mvd_q[pu_q[0]].x <= pu_mv_q.x - final_pred.x;
            mvd_q[pu_q[0]].y <= pu_mv_q.y - final_pred.y;
          end
          pu_q <= pu_next_o ? 2'd1 : '0;
        end
        default: ;
      endcase
    end
  end

  assign pu_next_o  = (pu_q == '0) && two_pus_i;
  assign pu_first_o = (pu_q == '0);
  assign pu_rate_o  = RateW'(final_code.rate);
  assign pu_idx_o   = pu_q[0];

  // Merge request of the PU being decided
  always_comb begin
    mrg_req_o.pic_x = pic_x_i;
    mrg_req_o.pic_y = pic_y_i;
    mrg_req_o.x = pu_rect_o.x;
    mrg_req_o.y = pu_rect_o.y;
    mrg_req_o.w = pu_rect_o.w;
    mrg_req_o.h = pu_rect_o.h;
    mrg_req_o.part = (state_i == SMrgReq) ? Part2Nx2N : cu_i.part;
    mrg_req_o.part_idx = (state_i == SMrgReq) ? 1'b0 : pu_q[0];
    mrg_req_o.width = cfg_i.width;
    mrg_req_o.height = cfg_i.height;
    mrg_req_o.tmvp = cfg_i.tmvp_en && (cfg_i.slice_type == SliceP);
    mrg_req_o.nbr = pu_nbr_i;
    mrg_req_o.col = col_i;
  end

  assign pu_rect_o = (state_i == SMrgReq || state_i == SMrgWait) ?
      '{x: cu_i.x, y: cu_i.y, w: cu_size, h: cu_size}
      : pu_box_i[pu_q[0]];

  // Merge requests go out from the request states
  assign mrg_req_valid_o = (state_i == SMrgReq) || (state_i == SPuReq);
  assign skip_start_o = (state_i == SMrgWait) && mrg_res_valid_i;
  assign skip_cfg_o.ime_lambda = ime_lambda_i;
  assign skip_cfg_o.azb_limit = 24'(AzbThr[q_index_i]) << (2 * (cu_i.log2_size - 3'd3));

  assign merge_list_o = merge_list_q;
  assign ref_merge_o = pu_merge_q;
  assign ref_amvp_o = pu_amvp_q;
  assign ref_merge_block_o = pu_merge_block_q;
  assign ref_amvp_block_o = pu_amvp_block_q;
  assign ref_quarter_o = ref_quarter_q;
  assign ref_done_o = ref_done_q;
  assign ref_mv_o = pu_mv_q;
  assign pu0_valid_o = (pu_q == 2'd1);
  assign pu0_rect_o = pu_box_i[0];
  assign pu0_mv_o = mv_q[0];
  assign merge_flag_o = merge_flag_q;
  assign merge_idx_o = merge_idx_q;
  assign mvp_flag_o = mvp_flag_q;
  assign mvd_o = mvd_q;
  assign mv_o = mv_q;

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i, cu_i.intra_only, cu_i.nxn};

  `ALR_ASSERT(pu_snap_unrefined, state_i == SPuSnap |-> !ref_half_en_i)

  `ALR_ASSERT(pu_node_range, state_i == SPuWait && mrg_res_valid_i |-> cu_i.node < 5'(NumCuNodes))

endmodule
