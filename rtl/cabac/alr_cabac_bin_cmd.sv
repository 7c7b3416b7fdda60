// Bin command of each binarizer state. We turn the CU record, the SAO
// parameters and the pending bypass string into at most one command a cycle,
// and a regular bin followed by a bypass string carries the string's first
// group, whose rest goes back to the sequencer.
module alr_cabac_bin_cmd
  import alr_pkg::*;
  import alr_cabac_pkg::*;
  import alr_cabac_bin_pkg::*;
(
    input bin_state_e               state_i,
    input logic       [CtuColW-1:0] ctu_x_i,
    input logic       [CtuRowW-1:0] ctu_y_i,
    input logic                     row_last_i,
    input logic                     amp_en_i,
    input logic                     p_slice_i,

    // SAO
    input logic            sao_merge_left_i,
    input logic            sao_merge_up_i,
    input logic      [1:0] sao_comp_i,
    input sao_type_e       sao_type_i,

    // CU and its neighbour contexts
    // The final vectors, luma modes and cbfs of the record are not coded here
    /* verilator lint_off UNUSEDSIGNAL */
    input cu_syn_t       cu_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [1:0] pu_i,
    input logic    [2:0] bin_index_i,
    input logic    [2:0] num_pu_i,
    input logic          node32_inside_i,
    input logic          node16_inside_i,
    input logic    [1:0] split_ctx32_i,
    input logic    [1:0] split_ctx16_i,
    input logic    [1:0] skip_ctx_i,

    // Pending bypass string
    input logic [        3:0] str_head_i,
    input logic [StrLenW-1:0] str_len_i,
    input logic [        2:0] str_count_i,

    output logic     emit_valid_o,
    output bin_cmd_t emit_cmd_o,
    output logic     part_last_bin_o,
    output bin_str_t pair_rest_o,
    output logic     intra_last_pu_o,
    output logic     mvd_x_nz_o,
    output logic     mvd_y_nz_o,
    output bin_str_t mvd_y_str_o
);
  logic [1:0] x8;
  logic [1:0] y8;
  logic [2:0] log2_size;
  logic       is_skip;
  logic       is_intra;

  assign x8 = cu_i.x8;
  assign y8 = cu_i.y8;
  assign log2_size = cu_i.log2_size;
  assign is_skip = (cu_i.pred == PredSkip);
  assign is_intra = (cu_i.pred == PredIntra);

  // Motion vector difference of the current PU
  logic signed [15:0] mvd_x;
  logic signed [15:0] mvd_y;
  logic        [15:0] mvd_abs_x;
  logic        [15:0] mvd_abs_y;

  assign mvd_x = cu_i.mvd[pu_i[0]].x;
  assign mvd_y = cu_i.mvd[pu_i[0]].y;
  assign mvd_abs_x = mvd_x[15] ? 16'(-mvd_x) : 16'(mvd_x);
  assign mvd_abs_y = mvd_y[15] ? 16'(-mvd_y) : 16'(mvd_y);
  assign mvd_x_nz_o = (mvd_x != '0);
  assign mvd_y_nz_o = (mvd_y != '0);

  // Bypass strings that follow a regular bin
  bin_str_t merge_str;
  bin_str_t chroma_str;
  bin_str_t mvd_x_str;
  bin_str_t mvd_y_str;
  bin_str_t mvd_first_str;

  assign merge_str = unary_string(6'(cu_i.merge_idx[pu_i[0]]) - 6'd1, 6'd3);
  assign chroma_str = fixed_string(8'(cu_i.chroma_pred_mode), 4'd2);
  assign mvd_x_str = (mvd_abs_x > 16'd1) ? eg_string(
      17'(mvd_abs_x - 16'd2), 2'd1, 1'b1, mvd_x[15]
  ) : {mvd_x[15], {(StrW - 1) {1'b0}}, StrLenW'(1)};
  assign mvd_y_str = (mvd_abs_y > 16'd1) ? eg_string(
      17'(mvd_abs_y - 16'd2), 2'd1, 1'b1, mvd_y[15]
  ) : {mvd_y[15], {(StrW - 1) {1'b0}}, StrLenW'(1)};
  assign mvd_first_str = (mvd_x != '0) ? mvd_x_str : mvd_y_str;
  assign mvd_y_str_o = mvd_y_str;
  assign intra_last_pu_o = (3'(pu_i) + 3'd1 == num_pu_i);

  // The prefix of the first intra mode comes with the last prev_intra_luma_pred_flag
  bin_str_t intra_first_str;

  assign intra_first_str = cu_i.prev_intra_flag[0] ? unary_string(
      6'(cu_i.mpm_idx[0]), 6'd2
  ) : fixed_string(
      8'(cu_i.rem_mode[0]), 4'd5
  );

  // What is left of the string after the pair, sent from BStr
  always_comb begin
    case (state_i)
      BPrevIntra: pair_rest_o = string_rest(intra_first_str);
      BMvdGt1X: pair_rest_o = string_rest(mvd_x_str);
      default: pair_rest_o = string_rest(mvd_first_str);
    endcase
  end

  // Part mode bins: intra 8x8 takes one, inter up to four
  logic     part_horizontal;
  logic     part_symmetric;
  bin_cmd_t part_cmd;

  assign part_horizontal = (cu_i.part == Part2NxN) || (cu_i.part == Part2NxnU) ||
                           (cu_i.part == Part2NxnD);
  assign part_symmetric = (cu_i.part == Part2NxN) || (cu_i.part == PartNx2N);

  always_comb begin
    part_cmd = regular_bin(CtxPartMode, 1'b0);
    part_last_bin_o = 1'b1;
    if (is_intra) begin
      part_cmd = regular_bin(CtxPartMode, cu_i.part == Part2Nx2N);
    end else begin
      case (bin_index_i)
        3'd0: begin
          part_cmd = regular_bin(CtxPartMode, cu_i.part == Part2Nx2N);
          part_last_bin_o = (cu_i.part == Part2Nx2N);
        end
        3'd1: begin
          part_cmd = regular_bin(CtxPartMode + 1, part_horizontal);
          part_last_bin_o = (log2_size == 3'd3) || !amp_en_i;
        end
        // The AMP position bin travels with the bin before it
        default: begin
          part_cmd = regular_bin(CtxPartMode + 3, part_symmetric);
          if (!part_symmetric) begin
            part_cmd.count = 3'd1;
            part_cmd.bypass_value = {3'd0, (cu_i.part == Part2NxnD) || (cu_i.part == PartnRx2N)};
          end
        end
      endcase
    end
  end

  // Command of the current state
  always_comb begin
    emit_valid_o = 1'b0;
    emit_cmd_o   = '0;
    case (state_i)
      BStart: begin
        emit_valid_o = 1'b1;
        emit_cmd_o.kind = CmdStart;
        emit_cmd_o.init_ctx = (ctu_y_i == '0);
      end
      BSaoMergeLeft: begin
        emit_valid_o = (ctu_x_i != '0);
        emit_cmd_o   = regular_bin(CtxSaoMerge, sao_merge_left_i);
      end
      BSaoMergeUp: begin
        emit_valid_o = (ctu_y_i != '0) && !(sao_merge_left_i && (ctu_x_i != '0));
        emit_cmd_o   = regular_bin(CtxSaoMerge, sao_merge_up_i);
      end
      BSaoType: begin
        emit_valid_o = (sao_comp_i != 2'd2);
        emit_cmd_o   = regular_bin(CtxSaoType, sao_type_i != SaoOff);
        if (sao_type_i != SaoOff) begin
          emit_cmd_o.count = 3'd1;
          emit_cmd_o.bypass_value = {3'd0, (sao_type_i == SaoEdge)};
        end
      end
      BSplit32: begin
        emit_valid_o = (x8 == '0) && (y8 == '0) && node32_inside_i;
        emit_cmd_o   = regular_bin(CtxSplit + 32'(split_ctx32_i), log2_size < 3'd5);
      end
      BSplit16: begin
        emit_valid_o = (log2_size <= 3'd4) && !x8[0] && !y8[0] && node16_inside_i;
        emit_cmd_o   = regular_bin(CtxSplit + 32'(split_ctx16_i), log2_size < 3'd4);
      end
      BSkip: begin
        emit_valid_o = p_slice_i;
        emit_cmd_o   = regular_bin(CtxSkip + 32'(skip_ctx_i), is_skip);
      end
      BPredMode: begin
        emit_valid_o = p_slice_i;
        emit_cmd_o   = regular_bin(CtxPredMode, is_intra);
      end
      BPart: begin
        emit_valid_o = !is_intra || (log2_size == 3'd3);
        emit_cmd_o   = part_cmd;
      end
      BPrevIntra: begin
        emit_valid_o = 1'b1;
        emit_cmd_o   = regular_bin(CtxPrevIntra, cu_i.prev_intra_flag[pu_i]);
        if (intra_last_pu_o) emit_cmd_o = regular_pair(emit_cmd_o, intra_first_str);
      end
      BChroma: begin
        emit_valid_o = 1'b1;
        emit_cmd_o   = regular_bin(CtxChromaPred, cu_i.chroma_pred_mode != 3'd4);
        if (cu_i.chroma_pred_mode != 3'd4) emit_cmd_o = regular_pair(emit_cmd_o, chroma_str);
      end
      BMergeFlag: begin
        emit_valid_o = 1'b1;
        emit_cmd_o   = regular_bin(CtxMergeFlag, cu_i.merge_flag[pu_i[0]]);
      end
      BMergeIdx: begin
        emit_valid_o = 1'b1;
        emit_cmd_o   = regular_bin(CtxMergeIdx, cu_i.merge_idx[pu_i[0]] != '0);
        if (cu_i.merge_idx[pu_i[0]] != '0) emit_cmd_o = regular_pair(emit_cmd_o, merge_str);
      end
      BMvdGt0X: begin
        emit_valid_o = 1'b1;
        emit_cmd_o   = regular_bin(CtxMvdG0, mvd_x != '0);
      end
      BMvdGt0Y: begin
        emit_valid_o = 1'b1;
        emit_cmd_o   = regular_bin(CtxMvdG0, mvd_y != '0);
      end
      // The last greater-1 flag carries the first group of the first string
      BMvdGt1X: begin
        emit_valid_o = (mvd_x != '0);
        emit_cmd_o   = regular_bin(CtxMvdG1, mvd_abs_x > 16'd1);
        if (mvd_y == '0) emit_cmd_o = regular_pair(emit_cmd_o, mvd_x_str);
      end
      BMvdGt1Y: begin
        emit_valid_o = (mvd_y != '0);
        emit_cmd_o   = regular_pair(regular_bin(CtxMvdG1, mvd_abs_y > 16'd1), mvd_first_str);
      end
      BMvp: begin
        emit_valid_o = !is_skip && !cu_i.merge_flag[pu_i[0]];
        emit_cmd_o   = regular_bin(CtxMvpFlag, cu_i.mvp_flag[pu_i[0]]);
      end
      BRqt: begin
        emit_valid_o = !((cu_i.part == Part2Nx2N) && cu_i.merge_flag[0]);
        emit_cmd_o   = regular_bin(CtxRqtRootCbf, cu_i.rqt_root_cbf);
      end
      BEnd: begin
        emit_valid_o = 1'b1;
        emit_cmd_o.kind = CmdTerm;
        emit_cmd_o.bin = row_last_i;
        emit_cmd_o.ctu_end = 1'b1;
        emit_cmd_o.row_end = row_last_i;
      end
      BStr: begin
        emit_valid_o = (str_len_i != '0);
        emit_cmd_o.kind = CmdBypass;
        emit_cmd_o.count = str_count_i;
        emit_cmd_o.bypass_value = str_head_i >> (3'd4 - str_count_i);
      end
      default: ;
    endcase
  end

endmodule
