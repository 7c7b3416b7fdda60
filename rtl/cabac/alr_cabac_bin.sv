// Binarizer of one CTU: SAO syntax, then the CU records in z-order with
// their split flags and prediction syntax, then end_of_slice_segment_flag.
// Each state sends at most one command a cycle, and a regular bin followed by
// a bypass string carries the string's first group. The transform tree of a
// CU is handed to alr_cabac_tu, which drives the command port until it is
// done. The split depth and skip flag of the left column and the row above
// are kept here for context selection.
`include "alr_assert.svh"

module alr_cabac_bin
  import alr_pkg::*;
  import alr_cabac_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       clear_i,
    // Only some fields of this shared record are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic             start_i,
    input  ctu_token_t       token_i,
    input  logic       [4:0] num_cu_i,
    input  sao_param_t       sao_i,
    output logic             busy_o,

    output logic          syn_rd_valid_o,
    output logic    [3:0] syn_rd_idx_o,
    input  cu_syn_t       syn_rd_cu_i,

    output logic     coef_rd_valid_o,
    output coef_rd_t coef_rd_o,
    input  coef_sb_t coef_rd_data_i,

    output logic     cmd_valid_o,
    input  logic     cmd_ready_i,
    output bin_cmd_t cmd_o
);

  typedef enum logic [5:0] {
    BIdle,
    BStart,
    BSaoMergeLeft,
    BSaoMergeUp,
    BSaoType,
    BSaoOffset,
    BSaoTail,
    BCuRead,
    BCuWait,
    BSplit32,
    BSplit16,
    BSkip,
    BPredMode,
    BPart,
    BPrevIntra,
    BIntraMode,
    BChroma,
    BMergeFlag,
    BMergeIdx,
    BMvdGt0X,
    BMvdGt0Y,
    BMvdGt1X,
    BMvdGt1Y,
    BMvdY,
    BMvp,
    BRqt,
    BTreeStart,
    BTree,
    BCuDone,
    BEnd,
    BStr
  } bin_state_e;

  bin_state_e state_q;
  bin_state_e ret_q;
  // Only some fields of this shared record are used here
  /* verilator lint_off UNUSEDSIGNAL */
  ctu_token_t token_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [4:0] num_cu_q;
  logic [3:0] cu_idx_q;
  // The final vectors and QpY of the record are not coded
  /* verilator lint_off UNUSEDSIGNAL */
  cu_syn_t    cu_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Picture facts
  logic p_slice;

  assign p_slice = (cfg_i.slice_type == SliceP);

  // Bypass string
  logic [   StrW-1:0]           str_q;
  logic [StrLenW-1:0]           str_len_q;

  // Neighbour contexts: depth in bits 2:1 and skip in bit 0 of each 8x8
  logic [        3:0][3:0][2:0] cur_q;
  logic [        3:0][2:0]      left_q;
  logic [        3:0][2:0]      above_q;
  logic [        3:0][2:0]      above_rd;
  logic                         above_load_q;

  // Row above, 64 entries for the 60 CTU columns so that every address is in range
  alr_ram_1r1w #(
      .Width(12),
      .Depth(64)
  ) u_above (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (state_q == BEnd && cmd_ready_i),
      .waddr_i(token_q.ctu_x),
      .wdata_i(cur_q[3]),
      .re_i   (start_i),
      .raddr_i(token_i.ctu_x),
      .rdata_o(above_rd)
  );

  // Current CU
  logic [ 1:0] x8;
  logic [ 1:0] y8;
  logic [ 2:0] log2_size;
  logic [10:0] cu_x0;
  logic [10:0] cu_y0;
  logic        is_skip;
  logic        is_intra;
  logic [ 2:0] num_pu;
  logic        node32_inside;
  logic        node16_inside;
  logic [ 1:0] cu_depth;

  assign x8 = cu_q.x8;
  assign y8 = cu_q.y8;
  assign log2_size = cu_q.log2_size;
  assign cu_x0 = {token_q.ctu_x, x8, 3'd0};
  assign cu_y0 = {token_q.ctu_y, y8, 3'd0};
  assign is_skip = (cu_q.pred == PredSkip);
  assign is_intra = (cu_q.pred == PredIntra);
  assign num_pu = (cu_q.part == Part2Nx2N) ? 3'd1 : (is_intra ? 3'd4 : 3'd2);
  assign node32_inside = ({token_q.ctu_x, 5'd0} + 12'd32 <= {1'b0, cfg_i.width}) &&
                         ({token_q.ctu_y, 5'd0} + 12'd32 <= {1'b0, cfg_i.height});
  assign node16_inside = ({1'b0, cu_x0[10:4], 4'd0} + 12'd16 <= {1'b0, cfg_i.width}) &&
                         ({1'b0, cu_y0[10:4], 4'd0} + 12'd16 <= {1'b0, cfg_i.height});
  assign cu_depth = 2'(3'd5 - log2_size);

  // Next state of the CU prologue that sends a bin, so that states with
  // nothing to send cost no cycle. In BCuWait the record is still arriving.
  logic       [1:0] flow_x8;
  logic       [1:0] flow_y8;
  logic       [2:0] flow_log2;
  pred_e            flow_pred;
  bin_state_e       flow_next;

  always_comb begin
    int from;
    flow_x8   = (state_q == BCuWait) ? syn_rd_cu_i.x8 : x8;
    flow_y8   = (state_q == BCuWait) ? syn_rd_cu_i.y8 : y8;
    flow_log2 = (state_q == BCuWait) ? syn_rd_cu_i.log2_size : log2_size;
    flow_pred = (state_q == BCuWait) ? syn_rd_cu_i.pred : cu_q.pred;
    case (state_q)
      BSplit32: from = 1;
      BSplit16: from = 2;
      BSkip: from = 3;
      BPredMode: from = 5;
      default: from = 0;
    endcase
    if (flow_pred == PredIntra) flow_next = BPrevIntra;
    else flow_next = BMergeFlag;
    if (flow_pred != PredIntra || flow_log2 == 3'd3) flow_next = BPart;
    if (from <= 4 && p_slice) flow_next = BPredMode;
    if (from <= 3 && flow_pred == PredSkip) flow_next = BMergeIdx;
    if (from <= 2 && p_slice) flow_next = BSkip;
    if (from <= 1 && (flow_log2 <= 3'd4) && !flow_x8[0] && !flow_y8[0] &&
        ({1'b0, token_q.ctu_x, flow_x8[1], 4'd0} + 12'd16 <= {1'b0, cfg_i.width}) &&
        ({1'b0, token_q.ctu_y, flow_y8[1], 4'd0} + 12'd16 <= {1'b0, cfg_i.height})) begin
      flow_next = BSplit16;
    end
    if (from == 0 && (flow_x8 == '0) && (flow_y8 == '0) && node32_inside) begin
      flow_next = BSplit32;
    end
  end

  // Left and above neighbours of the CU
  logic       left_avail;
  logic       above_avail;
  logic [2:0] left_cell;
  logic [2:0] above_cell;
  logic [1:0] split_ctx32;
  logic [1:0] split_ctx16;
  logic [1:0] skip_ctx;

  assign left_avail = (x8 != '0) || (token_q.ctu_x != '0);
  assign above_avail = (y8 != '0) || (token_q.ctu_y != '0);
  assign left_cell = (x8 != '0) ? cur_q[y8][x8-2'd1] : left_q[y8];
  assign above_cell = (y8 != '0) ? cur_q[y8-2'd1][x8] : above_q[x8];
  assign split_ctx32 = {1'b0, left_avail && (left_cell[2:1] > 2'd0)} +
                       {1'b0, above_avail && (above_cell[2:1] > 2'd0)};
  assign split_ctx16 = {1'b0, left_avail && (left_cell[2:1] > 2'd1)} +
                       {1'b0, above_avail && (above_cell[2:1] > 2'd1)};
  assign skip_ctx = {1'b0, left_avail && left_cell[0]} + {1'b0, above_avail && above_cell[0]};

  // Sequencing counters
  logic      [1:0] sao_comp_q;
  logic      [1:0] sao_index_q;
  logic      [2:0] bin_index_q;
  logic      [1:0] pu_q;

  // SAO component values
  sao_type_e       sao_type;
  // Type and EO class of Cr come from Cb
  /* verilator lint_off UNUSEDSIGNAL */
  sao_comp_t       sao_comp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [4:0] sao_max;
  logic      [5:0] sao_abs;
  logic            sao_merged;

  assign sao_type = (sao_comp_q == 2'd0) ? sao_i.comp[0].type_idx : sao_i.comp[1].type_idx;
  assign sao_comp = (sao_comp_q == 2'd0) ? sao_i.comp[0] :
                    (sao_comp_q == 2'd1) ? sao_i.comp[1] : sao_i.comp[2];
  assign sao_max = (cfg_i.fmt == FmtP010) ? 5'd31 : 5'd7;
  assign sao_abs = sao_comp.offset[sao_index_q][5] ? 6'(-sao_comp.offset[sao_index_q]) :
                   6'(sao_comp.offset[sao_index_q]);
  assign sao_merged = (sao_i.merge_left && (token_q.ctu_x != '0)) ||
                      (sao_i.merge_up && (token_q.ctu_y != '0));

  // Motion vector difference of the current PU
  logic signed [15:0] mvd_x;
  logic signed [15:0] mvd_y;
  logic        [15:0] mvd_abs_x;
  logic        [15:0] mvd_abs_y;

  assign mvd_x = cu_q.mvd[pu_q[0]].x;
  assign mvd_y = cu_q.mvd[pu_q[0]].y;
  assign mvd_abs_x = mvd_x[15] ? 16'(-mvd_x) : 16'(mvd_x);
  assign mvd_abs_y = mvd_y[15] ? 16'(-mvd_y) : 16'(mvd_y);

  // Bypass strings that follow a regular bin
  bin_str_t merge_str;
  bin_str_t chroma_str;
  bin_str_t mvd_x_str;
  bin_str_t mvd_y_str;
  bin_str_t mvd_first_str;
  bin_str_t pair_rest;
  logic     intra_last_pu;

  assign merge_str = unary_string(6'(cu_q.merge_idx[pu_q[0]]) - 6'd1, 6'd3);
  assign chroma_str = fixed_string(8'(cu_q.chroma_pred_mode), 4'd2);
  assign mvd_x_str = (mvd_abs_x > 16'd1) ? eg_string(
      17'(mvd_abs_x - 16'd2), 2'd1, 1'b1, mvd_x[15]
  ) : {mvd_x[15], {(StrW - 1) {1'b0}}, StrLenW'(1)};
  assign mvd_y_str = (mvd_abs_y > 16'd1) ? eg_string(
      17'(mvd_abs_y - 16'd2), 2'd1, 1'b1, mvd_y[15]
  ) : {mvd_y[15], {(StrW - 1) {1'b0}}, StrLenW'(1)};
  assign mvd_first_str = (mvd_x != '0) ? mvd_x_str : mvd_y_str;
  assign intra_last_pu = (3'(pu_q) + 3'd1 == num_pu);

  // The prefix of the first intra mode comes with the last prev_intra_luma_pred_flag
  bin_str_t intra_first_str;

  assign intra_first_str = cu_q.prev_intra_flag[0] ? unary_string(
      6'(cu_q.mpm_idx[0]), 6'd2
  ) : fixed_string(
      8'(cu_q.rem_mode[0]), 4'd5
  );

  // What is left of the string after the pair, sent from BStr
  always_comb begin
    case (state_q)
      BPrevIntra: pair_rest = string_rest(intra_first_str);
      BMvdGt1X: pair_rest = string_rest(mvd_x_str);
      default: pair_rest = string_rest(mvd_first_str);
    endcase
  end

  // Part mode bins: intra 8x8 takes one, inter up to four
  logic     part_horizontal;
  logic     part_symmetric;
  logic     part_last_bin;
  bin_cmd_t part_cmd;

  assign part_horizontal = (cu_q.part == Part2NxN) || (cu_q.part == Part2NxnU) ||
                           (cu_q.part == Part2NxnD);
  assign part_symmetric = (cu_q.part == Part2NxN) || (cu_q.part == PartNx2N);

  always_comb begin
    part_cmd = regular_bin(CtxPartMode, 1'b0);
    part_last_bin = 1'b1;
    if (is_intra) begin
      part_cmd = regular_bin(CtxPartMode, cu_q.part == Part2Nx2N);
    end else begin
      case (bin_index_q)
        3'd0: begin
          part_cmd = regular_bin(CtxPartMode, cu_q.part == Part2Nx2N);
          part_last_bin = (cu_q.part == Part2Nx2N);
        end
        3'd1: begin
          part_cmd = regular_bin(CtxPartMode + 1, part_horizontal);
          part_last_bin = (log2_size == 3'd3) || !cfg_i.amp_en;
        end
        // The AMP position bin travels with the bin before it
        default: begin
          part_cmd = regular_bin(CtxPartMode + 3, part_symmetric);
          if (!part_symmetric) begin
            part_cmd.count = 3'd1;
            part_cmd.bypass_value = {3'd0, (cu_q.part == Part2NxnD) || (cu_q.part == PartnRx2N)};
          end
        end
      endcase
    end
  end

  // Transform tree
  logic     tu_done;
  logic     tu_cmd_valid;
  logic     tu_cmd_ready;
  bin_cmd_t tu_cmd;

  alr_cabac_tu u_tu (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .bank_i         (token_q.syn_bank),
      .start_i        (state_q == BTreeStart),
      .cu_i           (cu_q),
      .done_o         (tu_done),
      .coef_rd_valid_o(coef_rd_valid_o),
      .coef_rd_o      (coef_rd_o),
      .coef_rd_data_i (coef_rd_data_i),
      .cmd_valid_o    (tu_cmd_valid),
      .cmd_ready_i    (tu_cmd_ready),
      .cmd_o          (tu_cmd)
  );

  // Command of the current state
  logic           emit_valid;
  bin_cmd_t       emit_cmd;
  logic     [2:0] str_count;

  assign str_count = (str_len_q > StrLenW'(4)) ? 3'd4 : 3'(str_len_q);

  always_comb begin
    emit_valid = 1'b0;
    emit_cmd   = '0;
    case (state_q)
      BStart: begin
        emit_valid = 1'b1;
        emit_cmd.kind = CmdStart;
        emit_cmd.init_ctx = (token_q.ctu_y == '0);
      end
      BSaoMergeLeft: begin
        emit_valid = (token_q.ctu_x != '0);
        emit_cmd   = regular_bin(CtxSaoMerge, sao_i.merge_left);
      end
      BSaoMergeUp: begin
        emit_valid = (token_q.ctu_y != '0) && !(sao_i.merge_left && (token_q.ctu_x != '0));
        emit_cmd   = regular_bin(CtxSaoMerge, sao_i.merge_up);
      end
      BSaoType: begin
        emit_valid = (sao_comp_q != 2'd2);
        emit_cmd   = regular_bin(CtxSaoType, sao_type != SaoOff);
        if (sao_type != SaoOff) begin
          emit_cmd.count = 3'd1;
          emit_cmd.bypass_value = {3'd0, (sao_type == SaoEdge)};
        end
      end
      BSplit32: begin
        emit_valid = (x8 == '0) && (y8 == '0) && node32_inside;
        emit_cmd   = regular_bin(CtxSplit + 32'(split_ctx32), log2_size < 3'd5);
      end
      BSplit16: begin
        emit_valid = (log2_size <= 3'd4) && !x8[0] && !y8[0] && node16_inside;
        emit_cmd   = regular_bin(CtxSplit + 32'(split_ctx16), log2_size < 3'd4);
      end
      BSkip: begin
        emit_valid = p_slice;
        emit_cmd   = regular_bin(CtxSkip + 32'(skip_ctx), is_skip);
      end
      BPredMode: begin
        emit_valid = p_slice;
        emit_cmd   = regular_bin(CtxPredMode, is_intra);
      end
      BPart: begin
        emit_valid = !is_intra || (log2_size == 3'd3);
        emit_cmd   = part_cmd;
      end
      BPrevIntra: begin
        emit_valid = 1'b1;
        emit_cmd   = regular_bin(CtxPrevIntra, cu_q.prev_intra_flag[pu_q]);
        if (intra_last_pu) emit_cmd = regular_pair(emit_cmd, intra_first_str);
      end
      BChroma: begin
        emit_valid = 1'b1;
        emit_cmd   = regular_bin(CtxChromaPred, cu_q.chroma_pred_mode != 3'd4);
        if (cu_q.chroma_pred_mode != 3'd4) emit_cmd = regular_pair(emit_cmd, chroma_str);
      end
      BMergeFlag: begin
        emit_valid = 1'b1;
        emit_cmd   = regular_bin(CtxMergeFlag, cu_q.merge_flag[pu_q[0]]);
      end
      BMergeIdx: begin
        emit_valid = 1'b1;
        emit_cmd   = regular_bin(CtxMergeIdx, cu_q.merge_idx[pu_q[0]] != '0);
        if (cu_q.merge_idx[pu_q[0]] != '0) emit_cmd = regular_pair(emit_cmd, merge_str);
      end
      BMvdGt0X: begin
        emit_valid = 1'b1;
        emit_cmd   = regular_bin(CtxMvdG0, mvd_x != '0);
      end
      BMvdGt0Y: begin
        emit_valid = 1'b1;
        emit_cmd   = regular_bin(CtxMvdG0, mvd_y != '0);
      end
      // The last greater-1 flag carries the first group of the first string
      BMvdGt1X: begin
        emit_valid = (mvd_x != '0);
        emit_cmd   = regular_bin(CtxMvdG1, mvd_abs_x > 16'd1);
        if (mvd_y == '0) emit_cmd = regular_pair(emit_cmd, mvd_x_str);
      end
      BMvdGt1Y: begin
        emit_valid = (mvd_y != '0);
        emit_cmd   = regular_pair(regular_bin(CtxMvdG1, mvd_abs_y > 16'd1), mvd_first_str);
      end
      BMvp: begin
        emit_valid = !is_skip && !cu_q.merge_flag[pu_q[0]];
        emit_cmd   = regular_bin(CtxMvpFlag, cu_q.mvp_flag[pu_q[0]]);
      end
      BRqt: begin
        emit_valid = !((cu_q.part == Part2Nx2N) && cu_q.merge_flag[0]);
        emit_cmd   = regular_bin(CtxRqtRootCbf, cu_q.rqt_root_cbf);
      end
      BEnd: begin
        emit_valid = 1'b1;
        emit_cmd.kind = CmdTerm;
        emit_cmd.bin = token_q.row_last;
        emit_cmd.ctu_end = 1'b1;
        emit_cmd.row_end = token_q.row_last;
      end
      BStr: begin
        emit_valid = (str_len_q != '0);
        emit_cmd.kind = CmdBypass;
        emit_cmd.count = str_count;
        emit_cmd.bypass_value = 4'(str_q[StrW-1-:4] >> (3'd4 - str_count));
      end
      default: ;
    endcase
  end

  assign cmd_valid_o = (state_q == BTree) ? tu_cmd_valid : emit_valid;
  assign cmd_o = (state_q == BTree) ? tu_cmd : emit_cmd;
  assign tu_cmd_ready = (state_q == BTree) && cmd_ready_i;

  logic step;

  assign step = !emit_valid || cmd_ready_i;

  // Sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BIdle;
      ret_q <= BIdle;
      token_q <= '0;
      num_cu_q <= '0;
      cu_idx_q <= '0;
      cu_q <= '0;
      str_q <= '0;
      str_len_q <= '0;
      cur_q <= '0;
      left_q <= '0;
      above_q <= '0;
      above_load_q <= 1'b0;
      sao_comp_q <= '0;
      sao_index_q <= '0;
      bin_index_q <= '0;
      pu_q <= '0;
    end else if (clear_i) begin
      state_q <= BIdle;
      above_load_q <= 1'b0;
    end else begin
      above_load_q <= start_i;
      if (above_load_q) begin
        above_q <= above_rd;
      end

      case (state_q)
        BIdle: begin
          if (start_i) begin
            token_q <= token_i;
            num_cu_q <= num_cu_i;
            cu_idx_q <= '0;
            cur_q <= '0;
            sao_comp_q <= '0;
            state_q <= (token_i.ctu_x == '0) ? BStart : cfg_i.sao_en ? BSaoMergeLeft : BCuRead;
          end
        end

        BStart: if (cmd_ready_i) state_q <= cfg_i.sao_en ? BSaoMergeLeft : BCuRead;

        // SAO
        BSaoMergeLeft: if (step) state_q <= BSaoMergeUp;
        BSaoMergeUp: begin
          if (step) begin
            state_q <= sao_merged ? BCuRead : BSaoType;
          end
        end
        BSaoType: begin
          if (step) begin
            sao_index_q <= '0;
            if (sao_type == SaoOff) begin
              sao_comp_q <= sao_comp_q + 2'd1;
              state_q <= (sao_comp_q == 2'd2) ? BCuRead : BSaoType;
            end else begin
              state_q <= BSaoOffset;
            end
          end
        end
        BSaoOffset: begin
          {str_q, str_len_q} <= unary_string(sao_abs, 6'(sao_max));
          state_q <= BStr;
          sao_index_q <= sao_index_q + 2'd1;
          ret_q <= (sao_index_q == 2'd3) ? BSaoTail : BSaoOffset;
        end
        BSaoTail: begin
          if (sao_type == SaoBand) begin
            str_q <= '0;
            begin
              logic [StrW-1:0] tail;
              logic [StrLenW-1:0] tail_len;
              tail = '0;
              tail_len = '0;
              for (int i = 0; i < 4; i++) begin
                if (sao_comp.offset[i] != '0) begin
                  tail[StrW-1-32'(tail_len)] = sao_comp.offset[i][5];
                  tail_len = tail_len + StrLenW'(1);
                end
              end
              tail = tail | (StrW'(sao_comp.band_pos) << (7'(StrW) - 7'd5 - 7'(tail_len)));
              str_q <= tail;
              str_len_q <= tail_len + StrLenW'(5);
            end
          end else begin
            {str_q, str_len_q} <= fixed_string(8'(sao_comp.eo_class), 4'd2);
            if (sao_comp_q == 2'd2) begin
              str_len_q <= '0;
            end
          end
          state_q <= BStr;
          sao_comp_q <= sao_comp_q + 2'd1;
          ret_q <= (sao_comp_q == 2'd2) ? BCuRead : BSaoType;
        end

        // CU records
        BCuRead: state_q <= BCuWait;
        BCuWait: begin
          cu_q <= syn_rd_cu_i;
          pu_q <= '0;
          bin_index_q <= '0;
          state_q <= flow_next;
        end
        BSplit32, BSplit16, BSkip, BPredMode: if (step) state_q <= flow_next;
        BPart: begin
          if (step) begin
            bin_index_q <= bin_index_q + 3'd1;
            if (!emit_valid || part_last_bin) begin
              pu_q <= '0;
              state_q <= is_intra ? BPrevIntra : BMergeFlag;
            end
          end
        end

        // Intra prediction syntax
        BPrevIntra: begin
          if (cmd_ready_i) begin
            pu_q <= pu_q + 2'd1;
            if (intra_last_pu) begin
              pu_q <= 2'd1;
              state_q <= (num_pu == 3'd1) ? BChroma : BIntraMode;
              if (pair_rest.len != '0) begin
                {str_q, str_len_q} <= pair_rest;
                ret_q <= (num_pu == 3'd1) ? BChroma : BIntraMode;
                state_q <= BStr;
              end
            end
          end
        end
        BIntraMode: begin
          if (cu_q.prev_intra_flag[pu_q]) begin
            {str_q, str_len_q} <= unary_string(6'(cu_q.mpm_idx[pu_q]), 6'd2);
          end else begin
            {str_q, str_len_q} <= fixed_string(8'(cu_q.rem_mode[pu_q]), 4'd5);
          end
          pu_q <= pu_q + 2'd1;
          state_q <= BStr;
          ret_q <= (3'(pu_q) + 3'd1 == num_pu) ? BChroma : BIntraMode;
        end
        BChroma: if (cmd_ready_i) state_q <= BTreeStart;

        // Inter prediction syntax
        BMergeFlag: begin
          if (cmd_ready_i) begin
            state_q <= cu_q.merge_flag[pu_q[0]] ? BMergeIdx : BMvdGt0X;
          end
        end
        BMergeIdx: if (cmd_ready_i) state_q <= BMvp;
        BMvdGt0X:  if (cmd_ready_i) state_q <= BMvdGt0Y;
        BMvdGt0Y:  if (cmd_ready_i) state_q <= BMvdGt1X;
        // With both components zero no string follows
        BMvdGt1X: begin
          if (step) begin
            state_q <= BMvdGt1Y;
            if (emit_valid && (mvd_y == '0)) begin
              state_q <= BMvp;
              if (pair_rest.len != '0) begin
                {str_q, str_len_q} <= pair_rest;
                ret_q <= BMvp;
                state_q <= BStr;
              end
            end
          end
        end
        BMvdGt1Y: begin
          if (step) begin
            state_q <= BMvp;
            if (emit_valid) begin
              state_q <= (mvd_x != '0) ? BMvdY : BMvp;
              if (pair_rest.len != '0) begin
                {str_q, str_len_q} <= pair_rest;
                ret_q <= (mvd_x != '0) ? BMvdY : BMvp;
                state_q <= BStr;
              end
            end
          end
        end
        BMvdY: begin
          state_q <= BMvp;
          if (mvd_y != '0) begin
            {str_q, str_len_q} <= mvd_y_str;
            state_q <= BStr;
            ret_q <= BMvp;
          end
        end

        // The skip CU's merge index comes here too and ends the CU
        BMvp: begin
          if (is_skip) begin
            state_q <= BCuDone;
          end else if (step) begin
            pu_q <= pu_q + 2'd1;
            state_q <= (3'(pu_q) + 3'd1 == num_pu) ? BRqt : BMergeFlag;
          end
        end
        BRqt: begin
          if (step) begin
            if (emit_valid && !cu_q.rqt_root_cbf) begin
              state_q <= BCuDone;
            end else begin
              state_q <= BTreeStart;
            end
          end
        end

        // Transform tree
        BTreeStart: state_q <= BTree;
        BTree: if (tu_done) state_q <= BCuDone;

        BCuDone: begin
          for (int y = 0; y < 4; y++) begin
            for (int x = 0; x < 4; x++) begin
              if ((2'(x) >> (log2_size - 3'd3)) == (x8 >> (log2_size - 3'd3)) &&
                  (2'(y) >> (log2_size - 3'd3)) == (y8 >> (log2_size - 3'd3))) begin
                cur_q[y][x] <= {cu_depth, is_skip};
              end
            end
          end
          // The next record is read here, so it arrives in BCuWait
          cu_idx_q <= cu_idx_q + 4'd1;
          state_q  <= (5'(cu_idx_q) + 5'd1 == num_cu_q) ? BEnd : BCuWait;
        end

        BEnd: begin
          if (cmd_ready_i) begin
            left_q  <= {cur_q[3][3], cur_q[2][3], cur_q[1][3], cur_q[0][3]};
            state_q <= BIdle;
          end
        end

        BStr: begin
          if (cmd_ready_i || (str_len_q == '0)) begin
            str_q <= str_q << 4;
            str_len_q <= str_len_q - StrLenW'(str_count);
            if (str_len_q <= StrLenW'(4)) begin
              str_len_q <= '0;
              state_q   <= ret_q;
            end
          end
        end

        default: state_q <= BIdle;
      endcase
    end
  end

  assign syn_rd_valid_o = (state_q == BCuRead) ||
                          ((state_q == BCuDone) && (5'(cu_idx_q) + 5'd1 != num_cu_q));
  assign syn_rd_idx_o = (state_q == BCuDone) ? cu_idx_q + 4'd1 : cu_idx_q;
  assign busy_o = (state_q != BIdle);

  `ALR_ASSERT(bin_cu_count, start_i |-> num_cu_i != '0 && num_cu_i <= 5'(MaxCusPerCtu))
  `ALR_ASSERT(bin_start_idle, start_i |-> state_q == BIdle)
  `ALR_ASSERT(bin_sao_range, state_q == BSaoOffset |-> sao_abs <= 6'(sao_max))
`ifndef SYNTHESIS
  // Edge offsets carry the signs HEVC infers: categories 1 and 2 up, 3 and 4 down
  logic sao_sign;
  logic sao_sign_ok;
  logic sao_merge_ok;

  assign sao_sign = sao_comp.offset[sao_index_q][5];
  assign sao_sign_ok = (sao_index_q < 2'd2) ? !sao_sign : (sao_sign || (sao_abs == '0));
  assign sao_merge_ok = (!sao_i.merge_left || (token_q.ctu_x != '0)) &&
                        (!sao_i.merge_up || (token_q.ctu_y != '0));

  `ALR_ASSERT(bin_sao_edge_sign, state_q == BSaoOffset && sao_type == SaoEdge |-> sao_sign_ok)
  `ALR_ASSERT(bin_sao_merge_avail, state_q == BSaoMergeLeft |-> sao_merge_ok)
`endif
  `ALR_ASSERT(bin_merge_range, state_q == BMergeIdx |-> cu_q.merge_idx[pu_q[0]] <= 3'd4)
  `ALR_ASSERT(bin_intra_part,
              state_q == BPart && is_intra |-> log2_size == 3'd3 || cu_q.part == Part2Nx2N)
  `ALR_ASSERT(bin_cu_inside, state_q == BSplit32 |-> cu_x0 < cfg_i.width && cu_y0 < cfg_i.height)
  // A soft reset clears both sides of these internal handshakes, so it may withdraw an offer
  `ALR_ASSERT_HANDSHAKE(bin_cmd, cmd_valid_o && !clear_i, cmd_ready_i, cmd_o)
  `ALR_COVER(bin_amp, state_q == BPart && bin_index_q == 3'd3 && cmd_ready_i)

endmodule
