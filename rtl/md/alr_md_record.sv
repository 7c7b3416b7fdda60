// Syntax record of a finished CU, with every field that does not apply set
// to zero, and the facts of its 4x4 blocks for the neighbour store
`include "alr_assert.svh"

module alr_md_record
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input  cu_desc_t                cu_i,
    input  pred_e                   choice_i,
    input  logic                    choice_merge_i,
    input  logic                    two_pus_i,
    input  logic                    luma_split_i,
    input  rect_t       [ 1:0]      pu_box_i,
    input  logic        [ 2:0]      skip_idx_i,
    input  mv_t         [ 4:0]      merge_list_i,
    input  logic        [ 1:0]      merge_flag_i,
    input  logic        [ 1:0][2:0] merge_idx_i,
    input  logic        [ 1:0]      mvp_flag_i,
    input  mv_t         [ 1:0]      mvd_i,
    input  mv_t         [ 1:0]      mv_i,
    input  logic        [ 3:0][5:0] best_mode_i,
    input  logic        [ 3:0]      prev_flag_i,
    input  logic        [ 3:0][1:0] mpm_idx_i,
    input  logic        [ 3:0][4:0] rem_i,
    input  logic        [ 3:0]      cbf_luma_i,
    input  logic        [ 3:0]      cbf_cb_i,
    input  logic        [ 3:0]      cbf_cr_i,
    input  logic        [ 2:0]      guard_level_i,
    input  logic                    qp_delta_coded_i,
    input  logic signed [ 6:0]      qp_delta_i,
    input  logic signed [ 6:0]      qp_y_i,
    output logic                    any_residual_o,
    output cu_syn_t                 syn_o,
    output blk_info_t   [63:0]      info_o,
    output logic        [63:0]      info_mask_o
);

  logic [5:0] cu_size;

  assign cu_size = 6'd1 << cu_i.log2_size;

  // Syntax record of the CU
  cu_syn_t syn_d;
  logic    luma_cbf_any;

  assign luma_cbf_any   = |cbf_luma_i;
  assign any_residual_o = luma_cbf_any || (cbf_cb_i != '0) || (cbf_cr_i != '0);

  // A 2Nx2N merge PU infers its luma cbf, so without residual it is coded as skip
  logic       merge_2n;
  logic [2:0] merge_2n_idx;
  mv_t        merge_2n_mv;

  assign merge_2n = (choice_i == PredInter) &&
      (choice_merge_i || (cu_i.part == Part2Nx2N && merge_flag_i[0]));
  assign merge_2n_idx = choice_merge_i ? skip_idx_i : merge_idx_i[0];
  assign merge_2n_mv = choice_merge_i ? merge_entry(merge_list_i, skip_idx_i) : mv_i[0];

  always_comb begin
    logic to_skip;
    syn_d = '0;
    to_skip = (choice_i == PredSkip) || (merge_2n && !any_residual_o);
    syn_d.x8 = cu_i.x[4:3];
    syn_d.y8 = cu_i.y[4:3];
    syn_d.log2_size = cu_i.log2_size;
    syn_d.qp_y = qp_y_i;
    syn_d.guard_level = guard_level_i;
    if (to_skip) begin
      syn_d.pred = PredSkip;
      syn_d.part = Part2Nx2N;
      syn_d.merge_flag = 2'b01;
      syn_d.merge_idx[0] = (choice_i == PredSkip) ? skip_idx_i : merge_2n_idx;
      syn_d.mv[0] = (choice_i == PredSkip) ? merge_entry(merge_list_i, skip_idx_i) : merge_2n_mv;
    end else if (choice_i == PredInter) begin
      syn_d.pred = PredInter;
      syn_d.part = choice_merge_i ? Part2Nx2N : cu_i.part;
      syn_d.rqt_root_cbf = any_residual_o;
      for (int p = 0; p < 2; p++) begin
        if (p == 0 || two_pus_i) begin
          if (choice_merge_i) begin
            syn_d.merge_flag[0] = 1'b1;
            syn_d.merge_idx[0] = skip_idx_i;
            syn_d.mv[0] = merge_entry(merge_list_i, skip_idx_i);
          end else begin
            syn_d.merge_flag[p] = merge_flag_i[p];
            syn_d.merge_idx[p] = merge_flag_i[p] ? merge_idx_i[p] : 3'd0;
            syn_d.mvp_flag[p] = merge_flag_i[p] ? 1'b0 : mvp_flag_i[p];
            syn_d.mvd[p] = merge_flag_i[p] ? '0 : mvd_i[p];
            syn_d.mv[p] = mv_i[p];
          end
        end
      end
      syn_d.cbf_luma = cbf_luma_i;
      syn_d.cbf_cb = cbf_cb_i;
      syn_d.cbf_cr = cbf_cr_i;
      syn_d.qp_delta_coded = qp_delta_coded_i;
      syn_d.qp_delta = qp_delta_i;
    end else begin
      syn_d.pred = PredIntra;
      syn_d.part = cu_i.nxn ? PartNxN : Part2Nx2N;
      syn_d.chroma_pred_mode = ChromaDm;
      syn_d.chroma_mode = best_mode_i[0];
      syn_d.cbf_luma = cbf_luma_i;
      syn_d.cbf_cb = cbf_cb_i;
      syn_d.cbf_cr = cbf_cr_i;
      syn_d.qp_delta_coded = qp_delta_coded_i;
      syn_d.qp_delta = qp_delta_i;
    end
  end

  always_comb begin
    syn_o = syn_d;
    if (syn_d.pred == PredIntra) begin
      for (int k = 0; k < 4; k++) begin
        if (k == 0 || cu_i.nxn) begin
          syn_o.prev_intra_flag[k] = prev_flag_i[k];
          syn_o.mpm_idx[k] = prev_flag_i[k] ? mpm_idx_i[k] : 2'd0;
          syn_o.rem_mode[k] = prev_flag_i[k] ? 5'd0 : rem_i[k];
          syn_o.luma_mode[k] = best_mode_i[k];
        end
      end
    end
  end

  // Facts of the CU's 4x4 blocks
  always_comb begin
    info_mask_o = '0;
    info_o = '0;
    for (int b = 0; b < 64; b++) begin
      logic [4:0] bx;
      logic [4:0] by;
      logic [5:0] rx;
      logic [5:0] ry;
      logic [1:0] t;
      logic       p;
      logic [1:0] k;
      logic [5:0] half;
      bx = 5'(4 * (b % 8));
      by = 5'(4 * (b / 8));
      rx = 6'(bx) - 6'(cu_i.x);
      ry = 6'(by) - 6'(cu_i.y);
      half = cu_size >> 1;
      t = luma_split_i ? {ry >= half, rx >= half} : 2'd0;
      p = two_pus_i && (6'(bx) >= 6'(pu_box_i[1].x)) && (6'(by) >= 6'(pu_box_i[1].y));
      k = cu_i.nxn ? {ry >= 6'd4, rx >= 6'd4} : 2'd0;
      if (bx >= cu_i.x && rx < cu_size && by >= cu_i.y && ry < cu_size) begin
        info_mask_o[b] = 1'b1;
        info_o[b].inter = (syn_d.pred != PredIntra);
        info_o[b].nz = cbf_luma_i[t];
        info_o[b].mv = (syn_d.pred == PredIntra) ? '0 : syn_d.mv[p];
        info_o[b].mode = (syn_d.pred == PredIntra) ? best_mode_i[k] : ModeDc;
        info_o[b].tu_id = zaddr(3'((cu_i.x + (t[0] ? 5'(half) : 5'd0)) >> 2),
                                3'((cu_i.y + (t[1] ? 5'(half) : 5'd0)) >> 2));
        info_o[b].pu_id = (syn_d.pred == PredIntra) ?
            zaddr(3'((cu_i.x + {2'b0, k[0], 2'b0}) >> 2), 3'((cu_i.y + {2'b0, k[1], 2'b0}) >> 2)) :
            zaddr(pu_box_i[p].x[4:2], pu_box_i[p].y[4:2]);
      end
    end
  end

  logic unused_cu;
  assign unused_cu = ^{cu_i.node, cu_i.intra_only};

endmodule
