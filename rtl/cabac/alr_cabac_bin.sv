// Binarizer of one CTU: SAO syntax, then the CU records in z-order with
// their split flags and prediction syntax, then end_of_slice_segment_flag.
// Each state sends at most one command a cycle, and a regular bin followed by
// a bypass string carries the string's first group. The transform tree of a
// CU is handed to alr_cabac_tu, which drives the command port until it is
// done.
`include "alr_assert.svh"

module alr_cabac_bin
  import alr_pkg::*;
  import alr_cabac_pkg::*;
  import alr_cabac_bin_pkg::*;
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
  logic [   StrW-1:0] str_q;
  logic [StrLenW-1:0] str_len_q;

  // Current CU
  logic [        1:0] x8;
  logic [        1:0] y8;
  logic [        2:0] log2_size;
  logic [       10:0] cu_x0;
  logic [       10:0] cu_y0;
  logic               is_skip;
  logic               is_intra;
  logic [        2:0] num_pu;
  logic               node32_inside;
  logic               node16_inside;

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

  // Split depth and skip flag of the neighbours
  logic [1:0] split_ctx32;
  logic [1:0] split_ctx16;
  logic [1:0] skip_ctx;

  alr_cabac_bin_nbr u_nbr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .start_i      (start_i),
      .ctu_start_i  ((state_q == BIdle) && start_i),
      .start_ctu_x_i(token_i.ctu_x),
      .ctu_x_i      (token_q.ctu_x),
      .ctu_y_i      (token_q.ctu_y),
      .cu_done_i    (state_q == BCuDone),
      .ctu_done_i   ((state_q == BEnd) && cmd_ready_i),
      .x8_i         (x8),
      .y8_i         (y8),
      .log2_size_i  (log2_size),
      .skip_i       (is_skip),
      .split_ctx32_o(split_ctx32),
      .split_ctx16_o(split_ctx16),
      .skip_ctx_o   (skip_ctx)
  );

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
  logic           part_last_bin;
  bin_str_t       pair_rest;
  logic           intra_last_pu;
  logic           mvd_x_nz;
  logic           mvd_y_nz;
  bin_str_t       mvd_y_str;

  assign str_count = (str_len_q > StrLenW'(4)) ? 3'd4 : 3'(str_len_q);

  alr_cabac_bin_cmd u_cmd (
      .state_i         (state_q),
      .ctu_x_i         (token_q.ctu_x),
      .ctu_y_i         (token_q.ctu_y),
      .row_last_i      (token_q.row_last),
      .amp_en_i        (cfg_i.amp_en),
      .p_slice_i       (p_slice),
      .sao_merge_left_i(sao_i.merge_left),
      .sao_merge_up_i  (sao_i.merge_up),
      .sao_comp_i      (sao_comp_q),
      .sao_type_i      (sao_type),
      .cu_i            (cu_q),
      .pu_i            (pu_q),
      .bin_index_i     (bin_index_q),
      .num_pu_i        (num_pu),
      .node32_inside_i (node32_inside),
      .node16_inside_i (node16_inside),
      .split_ctx32_i   (split_ctx32),
      .split_ctx16_i   (split_ctx16),
      .skip_ctx_i      (skip_ctx),
      .str_head_i      (str_q[StrW-1-:4]),
      .str_len_i       (str_len_q),
      .str_count_i     (str_count),
      .emit_valid_o    (emit_valid),
      .emit_cmd_o      (emit_cmd),
      .part_last_bin_o (part_last_bin),
      .pair_rest_o     (pair_rest),
      .intra_last_pu_o (intra_last_pu),
      .mvd_x_nz_o      (mvd_x_nz),
      .mvd_y_nz_o      (mvd_y_nz),
      .mvd_y_str_o     (mvd_y_str)
  );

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
      sao_comp_q <= '0;
      sao_index_q <= '0;
      bin_index_q <= '0;
      pu_q <= '0;
    end else if (clear_i) begin
      state_q <= BIdle;
    end else begin
      case (state_q)
        BIdle: begin
          if (start_i) begin
            token_q <= token_i;
            num_cu_q <= num_cu_i;
            cu_idx_q <= '0;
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
            if (emit_valid && !mvd_y_nz) begin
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
              state_q <= mvd_x_nz ? BMvdY : BMvp;
              if (pair_rest.len != '0) begin
                {str_q, str_len_q} <= pair_rest;
                ret_q <= mvd_x_nz ? BMvdY : BMvp;
                state_q <= BStr;
              end
            end
          end
        end
        BMvdY: begin
          state_q <= BMvp;
          if (mvd_y_nz) begin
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
          // The next record is read here, so it arrives in BCuWait
          cu_idx_q <= cu_idx_q + 4'd1;
          state_q  <= (5'(cu_idx_q) + 5'd1 == num_cu_q) ? BEnd : BCuWait;
        end

        BEnd: begin
          if (cmd_ready_i) begin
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
  `ALR_ASSERT_HANDSHAKE(bin_cmd, cmd_valid_o, cmd_ready_i, cmd_o, clk_i, rst_ni, clear_i)
  `ALR_COVER(bin_amp, state_q == BPart && bin_index_q == 3'd3 && cmd_ready_i)

endmodule
