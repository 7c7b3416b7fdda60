// CU state machine of the S2 sequencer. It walks the CUs of the CTU in
// z-order and steps each one through the skip check, the merge, intra and
// searched-vector evaluations, the decision and the final pass. It owns the
// CU's choice and the counters that pace the engine commands and transform
// jobs; the costs, vectors and intra modes are kept by their own blocks.
`include "alr_assert.svh"

module alr_md_fsm
  import alr_pkg::*;
  import alr_md_pkg::*;
  import alr_mrg_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  slice_type_e               slice_type_i,
    input  logic                      slot_start_i,
    input  ctu_token_t                token_i,
    input  logic                      refresh_band_i,
    output md_state_e                 state_o,
    output logic        [PicDimW-1:0] pic_x_o,
    output logic        [PicDimW-1:0] pic_y_o,
    output logic                      intra_only_o,
    output logic        [        4:0] cu_idx_o,
    output logic                      cu_done_o,
    input  logic                      cu_intra_only_i,
    input  logic                      cu_nxn_i,
    input  logic        [        4:0] num_cu_i,
    input  logic                      line_done_i,
    input  logic                      copy_busy_i,
    input  logic                      end_busy_i,

    // Overlap with the tail of the previous CU
    input  logic tail_busy_i,
    input  logic handover_ok_i,
    output logic handover_o,

    // Cycle guard level of the CU
    input logic guard_ready_i,
    input logic level_valid_i,
    input logic one_cand_i,
    input logic no_intra_check_i,
    input logic no_merge_res_i,
    input logic ref_half_en_i,
    input logic ref_quarter_en_i,

    // Skip check, searched vectors and refinement
    input logic mrg_res_valid_i,
    input logic skip_done_i,
    input logic skip_azb_i,
    input logic skip_usable_i,
    input logic pu_next_i,
    input logic ref_best_valid_i,
    input logic ref_done_i,
    input logic ref_quarter_i,

    // Costs and decision
    input  logic eval_done_i,
    input  logic early_skip_i,
    input  logic skip_ok_i,
    input  logic cost_last_i,
    input  logic decide_skip_i,
    input  logic decide_merge_i,
    input  logic decide_inter_i,
    input  logic fg_force_i,
    output logic inter_end_o,

    // Intra candidates and predictions
    input logic cand_rows_ok_i,
    input logic cand_taken_i,
    input logic cand_done_i,
    input logic copy_end_i,
    input logic luma_copy_i,
    input logic ip_batch_i,
    input logic ipred_cmd_ready_i,

    // Engine and transform progress
    input logic       fme_fire_i,
    input logic       cmd_exists_i,
    input logic       pred_idle_i,
    input logic       job_fire_i,
    input logic       tu_gen_idle_i,
    input logic       tu_idle_i,
    input logic [2:0] num_luma_tus_i,
    input logic [2:0] num_chroma_tus_i,
    input logic       done_valid_i,
    input logic [3:0] done_tag_i,
    input logic       done_keep_i,

    // Choice and final pass
    output pred_e       choice_o,
    output logic        choice_merge_o,
    output logic  [1:0] ipu_o,
    output logic  [2:0] fin_cmd_o,
    output logic  [3:0] fin_issued_o,
    output logic  [1:0] fin_comp_o,
    output logic  [3:0] fin_keep_o,
    output logic  [3:0] fin_cb_o,
    output logic  [3:0] fin_cr_o
);
  md_state_e               state_q;
  md_state_e               state_d;
  logic      [PicDimW-1:0] pic_x_q;
  logic      [PicDimW-1:0] pic_x_d;
  logic      [PicDimW-1:0] pic_y_q;
  logic      [PicDimW-1:0] pic_y_d;
  logic                    intra_only_q;
  logic                    intra_only_d;
  logic      [        4:0] cu_idx_q;
  logic      [        4:0] cu_idx_d;
  pred_e                   choice_q;
  pred_e                   choice_d;
  logic                    choice_merge_q;
  logic                    choice_merge_d;
  logic      [        1:0] ipu_q;
  logic      [        1:0] ipu_d;
  logic      [        2:0] fin_cmd_q;
  logic      [        2:0] fin_cmd_d;
  logic      [        3:0] fin_issued_q;
  logic      [        3:0] fin_issued_d;
  logic      [        1:0] fin_comp_q;
  logic      [        1:0] fin_comp_d;
  logic                    chroma_pre_q;
  logic                    chroma_pre_d;
  logic      [        3:0] fin_keep_q;
  logic      [        3:0] fin_keep_d;
  logic      [        3:0] fin_cb_q;
  logic      [        3:0] fin_cb_d;
  logic      [        3:0] fin_cr_q;
  logic      [        3:0] fin_cr_d;

  // The CU is finished once its candidates and transform jobs are all back
  assign cu_done_o = (state_q == SCuWait) && (cu_intra_only_i || one_cand_i || cand_done_i) &&
      tu_idle_i;

  // The next CU starts while this one's last transforms run
  assign handover_o = (state_q == SFinTqWait) && !tu_idle_i && handover_ok_i;

  // The searched vectors are predicted and their window is known
  assign inter_end_o = (state_q == SInterPred) && (fin_cmd_q == 3'd4) && pred_idle_i;

  // Next state
  always_comb begin
    state_d = state_q;
    pic_x_d = pic_x_q;
    pic_y_d = pic_y_q;
    intra_only_d = intra_only_q;
    cu_idx_d = cu_idx_q;
    choice_d = choice_q;
    choice_merge_d = choice_merge_q;
    ipu_d = ipu_q;
    fin_cmd_d = fin_cmd_q;
    fin_issued_d = fin_issued_q;
    fin_comp_d = fin_comp_q;
    chroma_pre_d = chroma_pre_q;
    fin_keep_d = fin_keep_q;
    fin_cb_d = fin_cb_q;
    fin_cr_d = fin_cr_q;

    unique case (state_q)
      SIdle: begin
        if (slot_start_i && token_i.valid) begin
          pic_x_d = PicDimW'(token_i.ctu_x) << CtuLog2;
          pic_y_d = PicDimW'(token_i.ctu_y) << CtuLog2;
          intra_only_d = (slice_type_i == SliceI) || refresh_band_i;
          state_d = SPrep;
        end
      end
      SPrep: begin
        state_d = SWalk;
      end
      SWalk: begin
        // The source keeps loading while the first CU starts; transform
        // jobs wait for all of it and candidates for their own rows
        if (line_done_i && guard_ready_i) begin
          cu_idx_d = '0;
          state_d  = (num_cu_i == '0) ? SCtuEnd : SCuStart;
        end
      end
      SCuStart: begin
        choice_merge_d = 1'b0;
        choice_d = cu_intra_only_i ? PredIntra : PredInter;
        ipu_d = '0;
        fin_keep_d = '0;
        fin_cb_d = '0;
        fin_cr_d = '0;
        fin_cmd_d = '0;
        state_d = SCuLevel;
      end
      SCuLevel: begin
        if (level_valid_i) begin
          state_d = SCandNbr;
        end
      end

      // Merge list of the CU and skip candidates
      SMrgReq: begin
        state_d = SMrgWait;
      end
      SMrgWait: begin
        if (mrg_res_valid_i) begin
          fin_cmd_d = '0;
          state_d   = SSkipIssue;
        end
      end
      SSkipIssue: begin
        if (fme_fire_i) begin
          fin_cmd_d = fin_cmd_q + 3'd1;
          if (fin_cmd_q == 3'(NumMergeCand - 1)) begin
            state_d = SSkipWait;
          end
        end
      end
      SSkipWait: begin
        if (skip_done_i) begin
          if (skip_azb_i) begin
            choice_d = PredSkip;
            fin_cmd_d = '0;
            fin_comp_d = '0;
            state_d = SFinPred;
          end else if (skip_usable_i && !no_merge_res_i) begin
            state_d = SMergePred;
          end else begin
            state_d = SCandRun;
          end
        end
      end
      SMergePred: begin
        if (fme_fire_i) begin
          fin_issued_d = '0;
          state_d = SMergeTq;
        end
      end
      // The residual passes of merge, intra and the searched vectors do not
      // wait for their statistics: each moves on once its beats have been
      // read from the store, and the costs are formed when all are back.
      SMergeTq: begin
        if (job_fire_i) begin
          fin_issued_d = 4'd1;
        end
        if (fin_issued_q != '0 && tu_gen_idle_i) begin
          state_d = SCandRun;
        end
      end

      // Searched vectors, PU by PU
      SPuReq: begin
        state_d = SPuWait;
      end
      SPuWait: begin
        if (mrg_res_valid_i) begin
          state_d = ref_half_en_i ? SRefIssue : SPuSnap;
        end
      end

      SPuSnap: begin
        state_d = SPuFix;
      end

      // Half step around the IME vector, then quarter step around its best point
      SRefIssue: begin
        if (fme_fire_i) begin
          state_d = SRefWait;
        end
      end
      SRefWait: begin
        // The command's own result must leave the router before the next one
        if ((ref_best_valid_i || ref_done_i) && pred_idle_i) begin
          if (!ref_quarter_i && ref_quarter_en_i) begin
            state_d = SRefIssue;
          end else begin
            state_d = SPuFix;
          end
        end
      end

      SPuFix: begin
        if (pu_next_i) begin
          state_d = SPuReq;
        end else begin
          fin_cmd_d = '0;
          state_d   = SInterPred;
        end
      end
      SInterPred: begin
        if ((fme_fire_i || !cmd_exists_i) && !fin_cmd_q[2]) begin
          fin_cmd_d = fin_cmd_q + 3'd1;
        end
        if (inter_end_o) begin
          fin_issued_d = '0;
          // Without the merge residual the searched vectors skip their
          // residual pass, and the rule decides in place of the costs
          state_d = no_merge_res_i ? SDecideCost : SInterTq;
        end
      end
      SInterTq: begin
        if (job_fire_i) begin
          fin_issued_d = fin_issued_q + 4'd1;
        end
        if (fin_issued_q == 4'(num_luma_tus_i) && tu_gen_idle_i) begin
          state_d = SEvalWait;
        end
      end
      SEvalWait: begin
        if (eval_done_i) begin
          if (early_skip_i) begin
            choice_d = PredSkip;
            fin_cmd_d = '0;
            fin_comp_d = '0;
            state_d = SFinPred;
          end else begin
            state_d = SDecideCost;
          end
        end
      end
      SDecideCost: begin
        if (cost_last_i) begin
          state_d = SDecide;
        end
      end

      // Intra candidates of one PU; in P pictures they run beside the inter work
      SCandNbr: begin
        // Candidates read neighbours that the previous CU may still be reconstructing
        if (cand_rows_ok_i && (!tail_busy_i || one_cand_i)) begin
          state_d = cu_intra_only_i ? SCandRun : SMrgReq;
        end
      end
      SCandRun: begin
        if (cand_taken_i) begin
          if (cu_intra_only_i && ipu_q == '0) begin
            // Intra-only CUs predict their chroma once the mode of PU 0 is known,
            // ahead of the luma TUs
            chroma_pre_d = 1'b1;
            fin_comp_d = 2'd1;
            state_d = SFinIpNbr;
          end else if (cu_intra_only_i) begin
            fin_comp_d = '0;
            fin_issued_d = '0;
            state_d = SFinIpCopy;
          end else if (no_intra_check_i) begin
            state_d = SPuReq;
            if (early_skip_i) begin
              choice_d = PredSkip;
              fin_cmd_d = '0;
              fin_comp_d = '0;
              state_d = SFinPred;
            end
          end else begin
            state_d = SIntraPred;
          end
        end
      end
      SIntraCopy: begin
        if (copy_end_i) begin
          state_d = SIntraTq;
          fin_issued_d = '0;
        end
      end
      SIntraPred: begin
        if (tail_busy_i) begin
          state_d = SIntraPred;
        end else if (luma_copy_i) begin
          state_d = SIntraCopy;
        end else if (ipred_cmd_ready_i) begin
          state_d = SIntraTq;
          fin_issued_d = '0;
        end
      end
      SIntraTq: begin
        if (job_fire_i) begin
          fin_issued_d = 4'd1;
        end
        if (fin_issued_q != '0 && tu_gen_idle_i) begin
          if (early_skip_i) begin
            choice_d = PredSkip;
            fin_cmd_d = '0;
            fin_comp_d = '0;
            state_d = SFinPred;
          end else begin
            state_d = SPuReq;
          end
        end
      end
      SDecide: begin
        fin_cmd_d  = '0;
        fin_comp_d = '0;
        if (fg_force_i) begin
          // Frame-bit guard: skip with m*, else intra without residual
          choice_d = skip_ok_i ? PredSkip : PredIntra;
          ipu_d = '0;
          state_d = skip_ok_i ? SFinPred : SFinIpNbr;
        end else if (decide_skip_i) begin
          choice_d = PredSkip;
          state_d  = SFinPred;
        end else if (decide_merge_i) begin
          choice_d = PredInter;
          choice_merge_d = 1'b1;
          state_d = SFinPred;
        end else if (decide_inter_i) begin
          // The searched vectors were predicted last, so their luma is in place
          choice_d = PredInter;
          fin_comp_d = 2'd1;
          state_d = SFinPred;
        end else begin
          choice_d = PredIntra;
          ipu_d = '0;
          state_d = SFinIpNbr;
        end
      end

      // Final pass of skip and inter CUs: luma then chroma prediction
      SFinPred: begin
        if (fme_fire_i || !cmd_exists_i) begin
          fin_cmd_d = fin_cmd_q + 3'd1;
          if (fin_cmd_q == 3'd3) begin
            fin_cmd_d = '0;
            if (fin_comp_q == 2'd0) begin
              fin_comp_d = 2'd1;
            end else begin
              state_d = SFinPredWait;
            end
          end
        end
      end
      SFinPredWait: begin
        if (pred_idle_i) begin
          fin_comp_d = '0;
          fin_issued_d = '0;
          state_d = (choice_q == PredSkip) ? SCuWait : SFinTq;
        end
      end
      SFinTq: begin
        // Luma TUs, then the Cb TUs and the Cr TUs, each in z-order
        if (job_fire_i) begin
          if (fin_issued_q + 4'd1 < 4'((fin_comp_q == 2'd0) ? num_luma_tus_i : num_chroma_tus_i))
          begin
            fin_issued_d = fin_issued_q + 4'd1;
          end else if (fin_comp_q != 2'd2) begin
            fin_comp_d   = fin_comp_q + 2'd1;
            fin_issued_d = '0;
          end else begin
            state_d = SFinTqWait;
          end
        end
      end
      SFinTqWait: begin
        if (tu_idle_i) begin
          state_d = SCuWait;
        end else if (handover_ok_i) begin
          cu_idx_d = cu_idx_q + 5'd1;
          state_d  = SCuStart;
        end
      end

      // Final pass of intra CUs. N×N luma TUs go one at a time, because each
      // predicts from the last; the other TUs of the CU are predicted back to
      // back and then quantized together.
      SFinIpNbr: begin
        // The luma copy shares the store port with chroma predictions still in flight
        if (fin_comp_q != 2'd0 || !luma_copy_i) begin
          state_d = SFinIpCmd;
        end else if (pred_idle_i) begin
          state_d = SFinIpCopy;
        end
      end
      SFinIpCopy: begin
        // A 4x4 N×N TU is copied and sent to the transform in the same cycle
        if (ip_batch_i) begin
          if (copy_end_i) begin
            if (cu_intra_only_i) begin
              fin_issued_d = '0;
              state_d = SFinIpTq;
            end else begin
              fin_comp_d = fin_comp_q + 2'd1;
              state_d = SFinIpNbr;
            end
          end
        end else if (job_fire_i) begin
          state_d = SFinIpDone;
        end
      end
      SFinIpCmd: begin
        if (ipred_cmd_ready_i && !tail_busy_i) begin
          if (chroma_pre_q) begin
            fin_comp_d = (fin_comp_q == 2'd1) ? 2'd2 : 2'd0;
            chroma_pre_d = (fin_comp_q == 2'd1);
            fin_issued_d = (fin_comp_q == 2'd2 && cu_nxn_i) ? 4'd1 : 4'd0;
            state_d = (fin_comp_q == 2'd1) ? SFinIpNbr : cu_nxn_i ? SChromaJobs : SFinIpNbr;
          end else if (ip_batch_i && fin_comp_q != 2'd2 && !cu_intra_only_i) begin
            fin_comp_d = fin_comp_q + 2'd1;
            state_d = SFinIpNbr;
          end else begin
            state_d = SFinIpWait;
          end
        end
      end
      SFinIpWait: begin
        if (pred_idle_i) begin
          fin_issued_d = '0;
          state_d = SFinIpTq;
        end
      end
      SChromaJobs: begin
        if (job_fire_i) begin
          fin_issued_d = (fin_issued_q == 4'd1) ? 4'd2 : 4'd0;
          state_d = (fin_issued_q == 4'd1) ? SChromaJobs : SFinIpCopy;
        end
      end
      SFinIpTq: begin
        if (job_fire_i) begin
          if (ip_batch_i && fin_issued_q != 4'd2) begin
            fin_issued_d = fin_issued_q + 4'd1;
          end else begin
            state_d = SFinIpDone;
          end
        end
      end
      SFinIpDone: begin
        // An N×N luma TU is complete with its last reconstruction beat, so
        // the next PU starts on that pulse rather than on the idle engine
        if (tu_idle_i || (!ip_batch_i && ipu_q != 2'd3 && done_valid_i &&
                          done_tag_i == {2'b0, ipu_q})) begin
          if (ip_batch_i || ipu_q == 2'd3) begin
            fin_comp_d = '0;
            state_d = SCuWait;
          end else begin
            ipu_d   = ipu_q + 2'd1;
            state_d = SCandNbr;
          end
        end
      end

      // Candidates of an early skip are still in flight; let them finish
      SCuWait: begin
        if (cu_done_o) begin
          if (cu_idx_q + 5'd1 == num_cu_i) begin
            state_d = SCtuEnd;
          end else begin
            cu_idx_d = cu_idx_q + 5'd1;
            state_d  = SCuStart;
          end
        end
      end
      SCtuEnd: begin
        if (!copy_busy_i) begin
          state_d = SCtuWait;
        end
      end
      default: begin
        if (!end_busy_i) begin
          state_d = SIdle;
        end
      end
    endcase

    // Coded block flags of the final TUs; those of a CU in its tail go there
    if (done_valid_i && !tail_busy_i) begin
      unique case (done_tag_i[3:2])
        TagCompCb: fin_cb_d[done_tag_i[1:0]] = done_keep_i;
        TagCompCr: fin_cr_d[done_tag_i[1:0]] = done_keep_i;
        default:   fin_keep_d[done_tag_i[1:0]] = done_keep_i;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SIdle;
      pic_x_q <= '0;
      pic_y_q <= '0;
      intra_only_q <= 1'b0;
      cu_idx_q <= '0;
      choice_q <= PredIntra;
      choice_merge_q <= 1'b0;
      ipu_q <= '0;
      fin_cmd_q <= '0;
      fin_issued_q <= '0;
      fin_comp_q <= '0;
      chroma_pre_q <= 1'b0;
      fin_keep_q <= '0;
      fin_cb_q <= '0;
      fin_cr_q <= '0;
    end else if (clear_i) begin
      state_q <= SIdle;
    end else begin
      state_q <= state_d;
      pic_x_q <= pic_x_d;
      pic_y_q <= pic_y_d;
      intra_only_q <= intra_only_d;
      cu_idx_q <= cu_idx_d;
      choice_q <= choice_d;
      choice_merge_q <= choice_merge_d;
      ipu_q <= ipu_d;
      fin_cmd_q <= fin_cmd_d;
      fin_issued_q <= fin_issued_d;
      fin_comp_q <= fin_comp_d;
      chroma_pre_q <= chroma_pre_d;
      fin_keep_q <= fin_keep_d;
      fin_cb_q <= fin_cb_d;
      fin_cr_q <= fin_cr_d;
    end
  end

  assign state_o = state_q;
  assign pic_x_o = pic_x_q;
  assign pic_y_o = pic_y_q;
  assign intra_only_o = intra_only_q;
  assign cu_idx_o = cu_idx_q;
  assign choice_o = choice_q;
  assign choice_merge_o = choice_merge_q;
  assign ipu_o = ipu_q;
  assign fin_cmd_o = fin_cmd_q;
  assign fin_issued_o = fin_issued_q;
  assign fin_comp_o = fin_comp_q;
  assign fin_keep_o = fin_keep_q;
  assign fin_cb_o = fin_cb_q;
  assign fin_cr_o = fin_cr_q;

  logic unused_token;
  assign unused_token = ^{token_i};

  `ALR_ASSERT(seq_known_state, !$isunknown(state_q))
  `ALR_ASSERT(seq_slot_while_busy, slot_start_i && token_i.valid |-> state_q == SIdle)
  `ALR_ASSERT(seq_handover_not_last, handover_o |-> cu_idx_q + 5'd1 < num_cu_i)

endmodule
