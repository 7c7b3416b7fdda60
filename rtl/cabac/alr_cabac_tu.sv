// Transform tree of one CU: chroma and luma cbf flags, the QP delta in the
// first transform unit with a coded block, and the residual blocks in syntax
// order. The CU's own split (intra NxN, inter other than 2Nx2N) gives four
// transform units. A split 16x16 or 32x32 CU takes each child's chroma cbf
// from the record and codes the OR of the four at depth 0.
`include "alr_assert.svh"

module alr_cabac_tu
  import alr_pkg::*;
  import alr_cabac_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       clear_i,
    input logic [1:0] bank_i,

    input  logic    start_i,
    // The final vectors, prediction syntax and QpY of the record are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cu_syn_t cu_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    done_o,

    output logic     coef_rd_valid_o,
    output coef_rd_t coef_rd_o,
    input  coef_sb_t coef_rd_data_i,

    output logic     cmd_valid_o,
    input  logic     cmd_ready_i,
    output bin_cmd_t cmd_o
);

  typedef enum logic [3:0] {
    TIdle,
    TCbfCb0,
    TCbfCr0,
    TCbfCb1,
    TCbfCr1,
    TCbfLuma,
    TDqp,
    TResidY,
    TResidCb,
    TResidCr,
    TResidWait,
    TStr
  } tu_state_e;

  tu_state_e               state_q;
  tu_state_e               ret_q;
  tu_state_e               resid_ret_q;
  logic      [        1:0] tu_q;
  logic                    dqp_done_q;
  logic      [        2:0] bin_index_q;
  logic      [   StrW-1:0] str_q;
  logic      [StrLenW-1:0] str_len_q;

  // CU facts
  logic      [        1:0] x8;
  logic      [        1:0] y8;
  logic      [        2:0] log2_size;
  logic                    is_intra;
  logic                    split_tu;
  logic                    child_chroma;
  logic                    cbf_cb_root;
  logic                    cbf_cr_root;

  assign x8 = cu_i.x8;
  assign y8 = cu_i.y8;
  assign log2_size = cu_i.log2_size;
  assign is_intra = (cu_i.pred == PredIntra);
  assign split_tu = is_intra ? (cu_i.part == PartNxN) : (cu_i.part != Part2Nx2N);
  assign child_chroma = split_tu && (log2_size > 3'd3);
  assign cbf_cb_root = child_chroma ? (cu_i.cbf_cb != '0) : cu_i.cbf_cb[0];
  assign cbf_cr_root = child_chroma ? (cu_i.cbf_cr != '0) : cu_i.cbf_cr[0];

  // Transform unit geometry
  logic [2:0] tu_log2;
  logic [4:0] tu_x;
  logic [4:0] tu_y;
  logic       cbf_luma_tu;
  logic       cbf_chroma_tu;
  logic       chroma_here;
  logic [2:0] chroma_log2;
  logic [4:0] chroma_x;
  logic [4:0] chroma_y;
  logic       cb_here;
  logic       cr_here;
  logic [1:0] luma_scan;
  logic [1:0] chroma_scan;

  always_comb begin
    tu_log2 = split_tu ? log2_size - 3'd1 : log2_size;
    tu_x = {x8, 3'd0} + (split_tu && tu_q[0] ? 5'(5'd1 << (log2_size - 3'd1)) : 5'd0);
    tu_y = {y8, 3'd0} + (split_tu && tu_q[1] ? 5'(5'd1 << (log2_size - 3'd1)) : 5'd0);
    if (!split_tu) begin
      cbf_luma_tu = (is_intra || cu_i.cbf_cb[0] || cu_i.cbf_cr[0]) ? cu_i.cbf_luma[0] : 1'b1;
      cbf_chroma_tu = cu_i.cbf_cb[0] || cu_i.cbf_cr[0];
      chroma_here = 1'b1;
      cb_here = cu_i.cbf_cb[0];
      cr_here = cu_i.cbf_cr[0];
      chroma_log2 = log2_size - 3'd1;
      chroma_x = {1'b0, x8, 2'd0};
      chroma_y = {1'b0, y8, 2'd0};
    end else if (tu_log2 > 3'd2) begin
      cbf_luma_tu = cu_i.cbf_luma[tu_q];
      cbf_chroma_tu = cu_i.cbf_cb[tu_q] || cu_i.cbf_cr[tu_q];
      chroma_here = 1'b1;
      cb_here = cu_i.cbf_cb[tu_q];
      cr_here = cu_i.cbf_cr[tu_q];
      chroma_log2 = tu_log2 - 3'd1;
      chroma_x = tu_x >> 1;
      chroma_y = tu_y >> 1;
    end else begin
      cbf_luma_tu = cu_i.cbf_luma[tu_q];
      cbf_chroma_tu = cu_i.cbf_cb[0] || cu_i.cbf_cr[0];
      chroma_here = (tu_q == 2'd3);
      cb_here = cu_i.cbf_cb[0];
      cr_here = cu_i.cbf_cr[0];
      chroma_log2 = 3'd2;
      chroma_x = {1'b0, x8, 2'd0};
      chroma_y = {1'b0, y8, 2'd0};
    end
    luma_scan   = 2'd0;
    chroma_scan = 2'd0;
    if (is_intra && tu_log2 <= 3'd3) begin
      luma_scan = mode_scan((cu_i.part == PartNxN) ? cu_i.luma_mode[tu_q] : cu_i.luma_mode[0]);
    end
    if (is_intra && chroma_log2 == 3'd2) begin
      chroma_scan = mode_scan(cu_i.chroma_mode);
    end
  end

  // First residual state of the unit; TResidCr also closes the unit
  tu_state_e first_resid;

  always_comb begin
    if (cbf_luma_tu) first_resid = TResidY;
    else if (chroma_here && cb_here) first_resid = TResidCb;
    else first_resid = TResidCr;
  end

  // QP delta
  logic [6:0] dqp_abs;
  logic       dqp_needed;

  assign dqp_abs = cu_i.qp_delta[6] ? 7'(-cu_i.qp_delta) : 7'(cu_i.qp_delta);
  assign dqp_needed = cu_i.qp_delta_coded && !dqp_done_q && (cbf_luma_tu || cbf_chroma_tu);

  // The last prefix bin carries the first group of the suffix and sign string
  logic     dqp_final;
  bin_str_t dqp_str;
  bin_str_t dqp_rest;

  assign dqp_final = (7'(bin_index_q) == dqp_abs) || (bin_index_q == 3'd4);
  assign dqp_str = (dqp_abs >= 7'd5) ? eg_string(
      17'(dqp_abs - 7'd5), 2'd0, 1'b1, cu_i.qp_delta[6]
  ) : {cu_i.qp_delta[6], {(StrW - 1) {1'b0}}, StrLenW'(1)};
  assign dqp_rest = string_rest(dqp_str);

  // Residual engine
  logic       resid_req_valid;
  logic       resid_req_ready;
  resid_req_t resid_req;
  logic       resid_done;
  logic       resid_cmd_valid;
  logic       resid_cmd_ready;
  bin_cmd_t   resid_cmd;
  logic       resid_active;

  alr_cabac_resid u_resid (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .bank_i         (bank_i),
      .req_valid_i    (resid_req_valid),
      .req_ready_o    (resid_req_ready),
      .req_i          (resid_req),
      .done_o         (resid_done),
      .coef_rd_valid_o(coef_rd_valid_o),
      .coef_rd_o      (coef_rd_o),
      .coef_rd_data_i (coef_rd_data_i),
      .cmd_valid_o    (resid_cmd_valid),
      .cmd_ready_i    (resid_cmd_ready),
      .cmd_o          (resid_cmd)
  );

  always_comb begin
    resid_req_valid = 1'b0;
    resid_req = '0;
    resid_req.x = tu_x;
    resid_req.y = tu_y;
    resid_req.log2_size = tu_log2;
    resid_req.scan_idx = luma_scan;
    resid_req.comp = CompY;
    case (state_q)
      TResidY: resid_req_valid = resid_req_ready && cbf_luma_tu;
      TResidCb, TResidCr: begin
        if (state_q == TResidCb) resid_req_valid = resid_req_ready && chroma_here && cb_here;
        else resid_req_valid = resid_req_ready && chroma_here && cr_here;
        resid_req.comp = (state_q == TResidCb) ? CompCb : CompCr;
        resid_req.x = chroma_x;
        resid_req.y = chroma_y;
        resid_req.log2_size = chroma_log2;
        resid_req.scan_idx = chroma_scan;
      end
      default: ;
    endcase
  end

  assign resid_active = (state_q == TResidWait);

  // Command of the current state
  logic           emit_valid;
  bin_cmd_t       emit_cmd;
  logic     [2:0] str_count;
  logic           step;

  assign str_count = (str_len_q > StrLenW'(4)) ? 3'd4 : 3'(str_len_q);

  always_comb begin
    emit_valid = 1'b0;
    emit_cmd   = '0;
    case (state_q)
      TCbfCb0: begin
        emit_valid = 1'b1;
        emit_cmd   = regular_bin(CtxCbfChroma, cbf_cb_root);
      end
      TCbfCr0: begin
        emit_valid = 1'b1;
        emit_cmd   = regular_bin(CtxCbfChroma, cbf_cr_root);
      end
      TCbfCb1: begin
        emit_valid = cbf_cb_root;
        emit_cmd   = regular_bin(CtxCbfChroma + 1, cu_i.cbf_cb[tu_q]);
      end
      TCbfCr1: begin
        emit_valid = cbf_cr_root;
        emit_cmd   = regular_bin(CtxCbfChroma + 1, cu_i.cbf_cr[tu_q]);
      end
      TCbfLuma: begin
        emit_valid = split_tu || is_intra || cu_i.cbf_cb[0] || cu_i.cbf_cr[0];
        emit_cmd   = regular_bin(CtxCbfLuma + (split_tu ? 0 : 1), cbf_luma_tu);
      end
      TDqp: begin
        emit_valid = dqp_needed;
        emit_cmd   = regular_bin(CtxDqp + ((bin_index_q == '0) ? 0 : 1), 7'(bin_index_q) < dqp_abs);
        if (dqp_final && (dqp_abs != '0)) emit_cmd = regular_pair(emit_cmd, dqp_str);
      end
      TStr: begin
        emit_valid = (str_len_q != '0);
        emit_cmd.kind = CmdBypass;
        emit_cmd.count = str_count;
        emit_cmd.bypass_value = 4'(str_q[StrW-1-:4] >> (3'd4 - str_count));
      end
      default: ;
    endcase
  end

  assign cmd_valid_o = resid_active ? resid_cmd_valid : emit_valid;
  assign cmd_o = resid_active ? resid_cmd : emit_cmd;
  assign resid_cmd_ready = resid_active && cmd_ready_i;
  assign step = !emit_valid || cmd_ready_i;

  // Sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TIdle;
      ret_q <= TIdle;
      resid_ret_q <= TIdle;
      tu_q <= '0;
      dqp_done_q <= 1'b0;
      bin_index_q <= '0;
      str_q <= '0;
      str_len_q <= '0;
      done_o <= 1'b0;
    end else if (clear_i) begin
      state_q <= TIdle;
      str_len_q <= '0;
      done_o <= 1'b0;
    end else begin
      done_o <= 1'b0;
      case (state_q)
        TIdle: begin
          if (start_i) begin
            state_q <= TCbfCb0;
            tu_q <= '0;
            dqp_done_q <= 1'b0;
          end
        end

        TCbfCb0: if (cmd_ready_i) state_q <= TCbfCr0;
        TCbfCr0: begin
          if (cmd_ready_i) begin
            state_q <= child_chroma ? TCbfCb1 : TCbfLuma;
          end
        end

        // Child chroma cbf of 16x16 and 32x32 split trees
        TCbfCb1: if (step) state_q <= TCbfCr1;
        TCbfCr1: if (step) state_q <= TCbfLuma;
        TCbfLuma: begin
          if (step) begin
            bin_index_q <= '0;
            state_q <= dqp_needed ? TDqp : first_resid;
          end
        end

        // QP delta: truncated unary prefix, then the suffix and sign string
        TDqp: begin
          if (!dqp_needed) begin
            state_q <= first_resid;
          end else if (cmd_ready_i) begin
            bin_index_q <= bin_index_q + 3'd1;
            if (dqp_final) begin
              dqp_done_q <= 1'b1;
              state_q <= first_resid;
              if ((dqp_abs != '0) && (dqp_rest.len != '0)) begin
                {str_q, str_len_q} <= dqp_rest;
                state_q <= TStr;
                ret_q <= first_resid;
              end
            end
          end
        end

        // Residual blocks of the unit
        TResidY: begin
          if (!cbf_luma_tu) begin
            state_q <= TResidCb;
          end else if (resid_req_ready) begin
            state_q <= TResidWait;
            resid_ret_q <= (chroma_here && cb_here) ? TResidCb : TResidCr;
          end
        end
        TResidCb: begin
          if (!chroma_here || !cb_here) begin
            state_q <= TResidCr;
          end else if (resid_req_ready) begin
            state_q <= TResidWait;
            resid_ret_q <= TResidCr;
          end
        end
        TResidCr: begin
          if (!(chroma_here && cr_here) || resid_req_ready) begin
            tu_state_e next_state;
            next_state = TIdle;
            if (split_tu && (tu_q != 2'd3)) begin
              tu_q <= tu_q + 2'd1;
              next_state = child_chroma ? TCbfCb1 : TCbfLuma;
            end
            if (chroma_here && cr_here) begin
              state_q <= TResidWait;
              resid_ret_q <= next_state;
            end else begin
              state_q <= next_state;
              done_o  <= (next_state == TIdle);
            end
          end
        end
        TResidWait: begin
          if (resid_done) begin
            state_q <= resid_ret_q;
            done_o  <= (resid_ret_q == TIdle);
          end
        end

        TStr: begin
          if (cmd_ready_i || (str_len_q == '0)) begin
            str_q <= str_q << 4;
            str_len_q <= str_len_q - StrLenW'(str_count);
            if (str_len_q <= StrLenW'(4)) begin
              str_len_q <= '0;
              state_q   <= ret_q;
            end
          end
        end

        default: state_q <= TIdle;
      endcase
    end
  end

  `ALR_ASSERT(tu_start_idle, start_i |-> state_q == TIdle)
  `ALR_ASSERT(tu_done_idle, done_o |-> state_q == TIdle)
  `ALR_ASSERT_HANDSHAKE(tu_cmd, cmd_valid_o, cmd_ready_i, cmd_o, clk_i, rst_ni, clear_i)
  `ALR_COVER(tu_child_chroma, state_q == TCbfCb1 && emit_valid && cmd_ready_i)
  `ALR_COVER(tu_dqp_suffix, state_q == TDqp && dqp_needed && dqp_abs >= 7'd5)

endmodule
