// Engine commands and transform jobs of the sequencer state: the SATDs of
// the skip check, the refinement steps, the luma and chroma predictions of
// the inter and final passes (AMP PUs split into power-of-two wide pieces)
// and every TU job
`include "alr_assert.svh"

module alr_md_cmd
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input  md_state_e              state_i,
    input  cu_desc_t               cu_i,
    input  logic        [3:0]      bit_depth_i,
    input  logic                   fme_room_i,
    input  logic                   pred_idle_i,
    input  logic                   src_ready_i,
    input  logic                   store_free_i,
    input  mv_t         [4:0]      merge_list_i,
    input  logic        [2:0]      skip_idx_i,
    input  pred_e                  choice_i,
    input  logic                   choice_merge_i,
    input  logic                   two_pus_i,
    input  rect_t       [1:0]      pu_box_i,
    input  mv_t         [1:0]      mv_i,
    input  logic                   pu_idx_i,
    input  mv_t                    ref_mv_i,
    input  logic                   ref_quarter_i,
    input  logic        [2:0]      fin_cmd_i,
    input  logic        [1:0]      fin_comp_i,
    input  logic        [3:0]      fin_issued_i,
    input  logic        [2:0]      num_luma_tus_i,
    input  logic        [2:0]      luma_tu_log2_i,
    input  logic        [2:0]      chroma_tu_log2_i,
    input  logic        [2:0]      intra_pu_log2_i,
    input  logic        [4:0]      ip_x_i,
    input  logic        [4:0]      ip_y_i,
    input  logic        [1:0]      ipu_i,
    input  logic        [3:0][5:0] modes_i,
    input  logic                   ip_batch_i,
    input  logic signed [7:0]      qp_luma_i,
    input  logic signed [7:0]      qp_chroma_i,
    output logic                   cmd_exists_o,
    output logic                   fme_cmd_valid_o,
    output fme_cmd_t               fme_cmd_o,
    output blk_place_t             fme_place_o,
    output logic                   job_valid_o,
    output tu_job_t                job_o
);

  logic [5:0] cu_size;

  assign cu_size = 6'd1 << cu_i.log2_size;

  // Luma piece of a PU with a power-of-two width
  function automatic blk_place_t pu_piece(input rect_t r, input logic second);
    blk_place_t       b;
    logic       [5:0] wide_w;
    logic       [5:0] narrow_w;
    logic             pow2;
    pow2 = (r.w == 6'd4) || (r.w == 6'd8) || (r.w == 6'd16) || (r.w == 6'd32);
    wide_w = (r.w == 6'd24) ? 6'd16 : 6'd8;
    narrow_w = (r.w == 6'd24) ? 6'd8 : 6'd4;
    b.comp = CompY;
    b.y = r.y;
    b.h = r.h;
    b.x = r.x;
    if (pow2) begin
      b.log2_w = (r.w == 6'd4) ? 3'd2 : (r.w == 6'd8) ? 3'd3 : (r.w == 6'd16) ? 3'd4 : 3'd5;
    end else if ((6'(r.x) & (wide_w - 6'd1)) == '0) begin
      b.log2_w = second ? ((narrow_w == 6'd8) ? 3'd3 : 3'd2) : ((wide_w == 6'd16) ? 3'd4 : 3'd3);
      b.x = second ? r.x + 5'(wide_w) : r.x;
    end else begin
      b.log2_w = second ? ((wide_w == 6'd16) ? 3'd4 : 3'd3) : ((narrow_w == 6'd8) ? 3'd3 : 3'd2);
      b.x = second ? r.x + 5'(narrow_w) : r.x;
    end
    return b;
  endfunction

  function automatic logic pu_has_two_pieces(input logic [5:0] w);
    return (w == 6'd12) || (w == 6'd24);
  endfunction

  // Prediction commands of the final pass and of the inter candidate:
  // slot k = {PU, piece}; chroma commands follow the luma ones in the final pass
  blk_place_t cmd_place;
  mv_t        cmd_mv;

  always_comb begin
    logic p;
    logic second;
    p = fin_cmd_i[1];
    second = fin_cmd_i[0];
    cmd_place = pu_piece(pu_box_i[p], second);
    cmd_mv = (choice_i == PredSkip || choice_merge_i) ? merge_entry(merge_list_i, skip_idx_i) :
        mv_i[p];
    cmd_exists_o = !fin_cmd_i[2] && (!p || two_pus_i) &&
        (!second || pu_has_two_pieces(pu_box_i[p].w));
  end

  // TU places
  function automatic blk_place_t tu_place(input comp_e comp, input logic [4:0] x0,
                                          input logic [4:0] y0, input logic [2:0] log2_w,
                                          input logic [1:0] idx);
    blk_place_t b;
    b.comp = comp;
    b.log2_w = log2_w;
    b.h = 6'd1 << log2_w;
    b.x = x0 + (idx[0] ? 5'(6'd1 << log2_w) : 5'd0);
    b.y = y0 + (idx[1] ? 5'(6'd1 << log2_w) : 5'd0);
    return b;
  endfunction

  // Engine commands
  always_comb begin
    fme_cmd_valid_o = 1'b0;
    fme_cmd_o = '0;
    fme_cmd_o.bit_depth = bit_depth_i;
    fme_place_o = cmd_place;
    unique case (state_i)
      SSkipIssue: begin
        fme_cmd_valid_o = fme_room_i;
        fme_cmd_o.op = FmeOpSatdLuma;
        fme_cmd_o.x = cu_i.x;
        fme_cmd_o.y = cu_i.y;
        fme_cmd_o.w = cu_size;
        fme_cmd_o.h = cu_size;
        fme_cmd_o.mv = merge_entry(merge_list_i, fin_cmd_i);
        fme_place_o = '{comp: CompY, x: cu_i.x, y: cu_i.y, log2_w: cu_i.log2_size, h: cu_size};
      end
      SRefIssue: begin
        fme_cmd_valid_o = fme_room_i;
        fme_cmd_o.op = FmeOpRefine;
        fme_cmd_o.x = pu_box_i[pu_idx_i].x;
        fme_cmd_o.y = pu_box_i[pu_idx_i].y;
        fme_cmd_o.w = pu_box_i[pu_idx_i].w;
        fme_cmd_o.h = pu_box_i[pu_idx_i].h;
        fme_cmd_o.mv = ref_mv_i;
        fme_cmd_o.quarter_step = ref_quarter_i;
      end
      SMergePred: begin
        fme_cmd_valid_o = fme_room_i && store_free_i;
        fme_cmd_o.op = FmeOpPredLuma;
        fme_cmd_o.x = cu_i.x;
        fme_cmd_o.y = cu_i.y;
        fme_cmd_o.w = cu_size;
        fme_cmd_o.h = cu_size;
        fme_cmd_o.mv = merge_entry(merge_list_i, skip_idx_i);
        fme_place_o = '{comp: CompY, x: cu_i.x, y: cu_i.y, log2_w: cu_i.log2_size, h: cu_size};
      end
      SInterPred, SFinPred: begin
        fme_cmd_valid_o = fme_room_i && cmd_exists_o && store_free_i;
        fme_cmd_o.op = (state_i == SFinPred && fin_comp_i == 2'd1) ? FmeOpPredChroma :
            FmeOpPredLuma;
        fme_cmd_o.x = cmd_place.x;
        fme_cmd_o.y = cmd_place.y;
        fme_cmd_o.w = 6'd1 << cmd_place.log2_w;
        fme_cmd_o.h = cmd_place.h;
        fme_cmd_o.mv = cmd_mv;
      end
      default: begin
      end
    endcase
  end


  // Transform jobs
  logic  [1:0] job_tu_idx;
  comp_e       fin_comp;

  assign fin_comp   = (fin_comp_i == 2'd2) ? CompCr : (fin_comp_i == 2'd1) ? CompCb : CompY;
  assign job_tu_idx = fin_issued_i[1:0];

  always_comb begin
    job_valid_o = 1'b0;
    job_o = '0;
    job_o.qp = qp_luma_i;
    job_o.tag = fin_issued_i;
    unique case (state_i)
      SMergeTq: begin
        job_valid_o = (fin_issued_i == '0) && pred_idle_i;
        job_o.tag   = TagMerge;
        job_o.place = tu_place(CompY, cu_i.x, cu_i.y, cu_i.log2_size, 2'd0);
      end
      SInterTq: begin
        job_valid_o = (fin_issued_i < 4'(num_luma_tus_i));
        job_o.place = tu_place(CompY, cu_i.x, cu_i.y, luma_tu_log2_i, job_tu_idx);
      end
      SIntraTq: begin
        job_valid_o = (fin_issued_i == '0) && pred_idle_i;
        job_o.tag   = TagIntra;
        job_o.intra = 1'b1;
        job_o.place = tu_place(CompY, cu_i.x, cu_i.y, cu_i.log2_size, 2'd0);
      end
      SFinTq: begin
        job_o.final_pass = 1'b1;
        if (fin_comp_i == 2'd0) begin
          job_valid_o = (fin_issued_i < 4'(num_luma_tus_i));
          job_o.place = tu_place(CompY, cu_i.x, cu_i.y, luma_tu_log2_i, job_tu_idx);
        end else begin
          job_valid_o = 1'b1;
          job_o.place = tu_place(fin_comp, cu_i.x >> 1, cu_i.y >> 1, chroma_tu_log2_i, job_tu_idx);
          job_o.qp = qp_chroma_i;
          job_o.tag = {(fin_comp_i == 2'd1) ? TagCompCb : TagCompCr, job_tu_idx};
        end
      end
      SFinIpCopy, SFinIpTq, SChromaJobs: begin
        // Chroma TUs wait for their own prediction, which may still be in flight
        job_valid_o = ((state_i != SFinIpCopy) || !ip_batch_i) &&
            ((fin_issued_i == 4'd0) || pred_idle_i);
        job_o.final_pass = 1'b1;
        job_o.intra = 1'b1;
        if (fin_issued_i == 4'd0) begin
          job_o.place = tu_place(CompY, ip_x_i, ip_y_i, intra_pu_log2_i, 2'd0);
          job_o.dst   = cu_i.nxn;
          job_o.tag   = {TagCompY, ipu_i};
        end else begin
          job_o.place = tu_place(
            (fin_issued_i == 4'd1) ? CompCb : CompCr,
            cu_i.x >> 1,
            cu_i.y >> 1,
            chroma_tu_log2_i,
            2'd0
          );
          job_o.qp = qp_chroma_i;
          job_o.tag = {(fin_issued_i == 4'd1) ? TagCompCb : TagCompCr, 2'd0};
        end
      end
      default: begin
      end
    endcase
    // Residuals read the source copy, which must be complete, and a CU's jobs
    // follow every job of the CU before it through the tail
    job_valid_o = job_valid_o && src_ready_i && store_free_i;

    // Luma takes the mode of its PU and chroma the mode of PU 0
    job_o.scan = block_scan(
      job_o.intra,
      job_o.place.comp,
      job_o.place.log2_w,
      (job_o.place.comp == CompY) ? modes_i[ipu_i] : modes_i[0]
    );
  end


  logic unused_cu;
  assign unused_cu = ^{cu_i.node, cu_i.part, cu_i.intra_only};

endmodule
