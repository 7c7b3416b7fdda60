// Integer motion search of the CTU in S1. A 33x32 reference array is filled
// from search ring A and then moved one row or one column per cycle in a snake
// over the 65x33 points, so every cycle after the fill is one search point.
// The sampled SAD tree costs all 145 PUs per point, each PU keeps its best
// cost and point, and the decision block turns them into the CU split and the
// PartModes. In I pictures there is no search and an all-zero record is sent.
`include "alr_assert.svh"

module alr_ime
  import alr_pkg::*;
  import alr_ime_pkg::*;
(
    // Each port record carries fields for other units and the search reads
    // only its own, so unused bits are waived for the port list
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  alr_pkg::frame_cfg_t cfg_i,
    input  logic                slot_start_i,
    input  alr_pkg::token_vec_t tokens_i,
    output logic                done_o,

    // Source broadcast
    input logic               src_s1_valid_i,
    input alr_pkg::src_row_t  src_s1_i,
    input alr_pkg::ctu_info_t info_s1_i,
    input logic               rc_valid_i,
    input alr_pkg::rc_res_t   rc_i,

    // Search ring A
    output logic                ringa_rd_valid_o,
    output alr_pkg::ringa_rd_t  ringa_rd_o,
    input  logic                ringa_data_valid_i,
    input  alr_pkg::ringa_seg_t ringa_data_i,
    output logic                ringa_release_o,

    // Result
    output logic              res_valid_o,
    output alr_pkg::ime_res_t res_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Reset release
  logic rst_n;

  alr_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned DrainCycles = 14;
  localparam logic [6:0] LastColumn = 7'(NumColumns - 1);

  typedef enum logic [2:0] {
    StIdle,
    StWait,
    StSearch,
    StDrain,
    StDecide,
    StIntra,
    StDone
  } state_e;

  state_e state_q, state_d;

  /* verilator lint_off UNUSEDSIGNAL */
  ctu_token_t token;
  /* verilator lint_on UNUSEDSIGNAL */
  assign token = tokens_i[1];

  // Rightmost dx whose 32x32 block, with the four columns interpolation reads
  // to its right, stays left of the refresh limit
  function automatic logic signed [6:0] dx_limit(input logic signed [12:0] limit_x,
                                                 input logic signed [12:0] win_x);
    logic signed [14:0] last;
    last = 15'(limit_x) - 15'(win_x) - 15'sd72;
    if (last > 15'sd63) begin
      return 7'sd63;
    end else if (last < -15'sd64) begin
      return -7'sd64;
    end
    return 7'(last);
  endfunction

  // CTU setup
  logic [2:0] cols8_q, rows8_q;
  logic signed [13:0] center_x_q, center_y_q;
  mv_t pmv_q;
  logic signed [6:0] dx_max_q;

  always_ff @(posedge clk_i) begin
    if (slot_start_i && token.valid) begin
      logic signed [PicDimW+1:0] left_x, left_y;
      left_x = $signed({2'b0, cfg_i.width}) - $signed((PicDimW + 2)'({token.ctu_x, 5'd0}));
      left_y = $signed({2'b0, cfg_i.height}) - $signed((PicDimW + 2)'({token.ctu_y, 5'd0}));
      cols8_q <= (left_x >= 32) ? 3'd4 : (left_x <= 0) ? 3'd0 : 3'(left_x >>> 3);
      rows8_q <= (left_y >= 32) ? 3'd4 : (left_y <= 0) ? 3'd0 : 3'(left_y >>> 3);
      center_x_q <= 14'(info_s1_i.win_x) + 14'(WinOffsetX) - $signed(14'({token.ctu_x, 5'd0}));
      center_y_q <= 14'(info_s1_i.win_y) + 14'(WinOffsetY) - $signed(14'({token.ctu_y, 5'd0}));
      pmv_q <= info_s1_i.pmv;
      dx_max_q <= info_s1_i.refresh_limited ? dx_limit(
          info_s1_i.refresh_limit_x, info_s1_i.win_x
      ) : 7'sd63;
    end
  end

  // 4x4 blocks inside the picture
  logic [Blocks-1:0][Blocks-1:0] mask;

  always_comb begin
    for (int by = 0; by < Blocks; by++) begin
      for (int bx = 0; bx < Blocks; bx++) begin
        mask[by][bx] = (3'(bx / 2) < cols8_q) && (3'(by / 2) < rows8_q);
      end
    end
  end

  // Sampled source samples, whose column inside a block is the bit-reversed row
  logic [Blocks-1:0][Blocks-1:0][3:0][PixW-1:0] src_q;
  logic src_seen_q;

  always_ff @(posedge clk_i) begin
    if (src_s1_valid_i && src_s1_i.kind == SrcRowY) begin
      for (int bx = 0; bx < Blocks; bx++) begin
        src_q[src_s1_i.row[4:2]][bx][src_s1_i.row[1:0]] <= src_s1_i.pix[{
          3'(bx), src_s1_i.row[0], src_s1_i.row[1]
        }];
      end
    end
  end

  // The search starts on luma row 0, which leaves the broadcast four cycles of
  // margin before the first SAD reads row 31. The count checks that it kept up.
  logic [5:0] src_rows_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      src_rows_q <= '0;
    end else if (clear_i || slot_start_i) begin
      src_rows_q <= '0;
    end else if (src_s1_valid_i && src_s1_i.kind == SrcRowY && src_rows_q != 6'd32) begin
      src_rows_q <= src_rows_q + 6'd1;
    end
  end

  // Lambda from rate control
  logic [15:0] lambda_q;
  logic rc_seen_q;

  always_ff @(posedge clk_i) begin
    if (rc_valid_i) begin
      lambda_q <= rc_i.ime_lambda;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      src_seen_q <= 1'b0;
      rc_seen_q  <= 1'b0;
    end else if (clear_i || slot_start_i) begin
      src_seen_q <= 1'b0;
      rc_seen_q  <= 1'b0;
    end else begin
      if (src_s1_valid_i && src_s1_i.kind == SrcRowY && src_s1_i.row == '0) begin
        src_seen_q <= 1'b1;
      end
      if (rc_valid_i) begin
        rc_seen_q <= 1'b1;
      end
    end
  end

  // Scan position: column k, step i inside the column
  logic [6:0] column_q;
  logic [6:0] step_q;
  logic       issue;
  logic       last_issue;

  assign issue = (state_q == StSearch);
  assign last_issue = issue && (column_q == LastColumn) && (step_q == 7'd32);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      column_q <= '0;
      step_q   <= '0;
    end else if (state_q != StSearch) begin
      column_q <= '0;
      step_q   <= '0;
    end else if ((column_q == '0 && step_q == 7'd63) || (column_q != '0 && step_q == 7'd32)) begin
      column_q <= column_q + 7'd1;
      step_q   <= '0;
    end else begin
      step_q <= step_q + 7'd1;
    end
  end

  // Array step, ring request and point of the current scan position
  step_e step_kind;
  logic eval;
  point_t point;
  logic [WinCoordW-1:0] read_y;

  always_comb begin
    point.dx = 7'(signed'({1'b0, column_q}) - 8'sd32);
    if (column_q == '0) begin
      step_kind = StepDown;
      eval = (step_q >= 7'd31);
      read_y = WinCoordW'(step_q + 7'd4);
      point.dy = 6'(signed'({1'b0, step_q}) - 8'sd47);
    end else if (step_q == '0) begin
      step_kind = StepTurn;
      eval = 1'b1;
      read_y = '0;
      point.dy = column_q[0] ? 6'sd16 : -6'sd16;
    end else if (column_q[0]) begin
      step_kind = StepUp;
      eval = 1'b1;
      read_y = WinCoordW'(7'd36 - step_q);
      point.dy = 6'(8'sd16 - signed'({1'b0, step_q}));
    end else begin
      step_kind = StepDown;
      eval = 1'b1;
      read_y = WinCoordW'(7'd35 + step_q);
      point.dy = 6'(signed'({1'b0, step_q}) - 8'sd16);
    end
  end

  assign ringa_rd_valid_o = issue && (step_kind != StepTurn);
  assign ringa_rd_o.x = WinCoordW'(column_q + 7'd4);
  assign ringa_rd_o.y = read_y;

  // Requests in flight, applied when ring data lands two cycles later
  step_e  [1:0] step_pipe_q;
  logic   [1:0] eval_pipe_q;
  logic   [1:0] last_pipe_q;
  point_t [1:0] point_pipe_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      step_pipe_q <= {StepNone, StepNone};
      eval_pipe_q <= '0;
      last_pipe_q <= '0;
    end else if (clear_i) begin
      step_pipe_q <= {StepNone, StepNone};
      eval_pipe_q <= '0;
      last_pipe_q <= '0;
    end else begin
      step_pipe_q <= {step_pipe_q[0], issue ? step_kind : StepNone};
      eval_pipe_q <= {eval_pipe_q[0], issue && eval};
      last_pipe_q <= {last_pipe_q[0], last_issue};
    end
  end

  always_ff @(posedge clk_i) begin
    point_pipe_q <= {point_pipe_q[0], point};
  end

  // Vector cost, computed while the request is in flight
  logic signed [16:0] mvd_x_q, mvd_y_q;
  logic [BitsW:0] bits_q;
  logic [MvCostW+3:0] product;

  always_ff @(posedge clk_i) begin
    mvd_x_q <= 17'((16'(center_x_q) + 16'(point.dx)) <<< 2) - 17'(pmv_q.x);
    mvd_y_q <= 17'((16'(center_y_q) + 16'(point.dy)) <<< 2) - 17'(pmv_q.y);
    bits_q  <= (BitsW + 1)'(mvd_bits(mvd_x_q)) + (BitsW + 1)'(mvd_bits(mvd_y_q));
  end

  assign product = (MvCostW + 4)'(lambda_q) * (MvCostW + 4)'(bits_q);

  // Reference array
  logic [ArrayRows-1:0][ArrayCols-1:0][PixW-1:0] ref_q;

  always_ff @(posedge clk_i) begin
    unique case (step_pipe_q[1])
      StepDown: ref_q <= {ringa_data_i, ref_q[ArrayRows-1:1]};
      StepUp:   ref_q <= {ref_q[ArrayRows-2:0], ringa_data_i};
      StepTurn: begin
        for (int r = 0; r < ArrayRows; r++) begin
          ref_q[r] <= {ref_q[r][ArrayCols-1], ref_q[r][ArrayCols-1:1]};
        end
      end
      default:  ;
    endcase
  end

  // Point pipeline alongside the SAD tree
  localparam int unsigned TreeDepth = 10;
  logic eval_p0_q;
  point_t [TreeDepth-1:0] tree_point_q;
  logic [TreeDepth-1:0][MvCostW-1:0] tree_cost_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      eval_p0_q <= 1'b0;
    end else if (clear_i) begin
      eval_p0_q <= 1'b0;
    end else begin
      eval_p0_q <= eval_pipe_q[1];
    end
  end

  always_ff @(posedge clk_i) begin
    tree_point_q <= {tree_point_q[TreeDepth-2:0], point_pipe_q[1]};
    tree_cost_q  <= {tree_cost_q[TreeDepth-2:0], MvCostW'(product >> 4)};
  end

  // Sampled SADs of all PUs
  logic valid8, valid16, valid32;
  logic [15:0][Pus8-1:0][SadW-1:0] sad8;
  logic [3:0][Pus16-1:0][SadW-1:0] sad16;
  logic [Pus16-1:0][SadW-1:0] sad32;

  alr_ime_sad u_sad (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .valid_i  (eval_p0_q),
      .ref_i    (ref_q),
      .src_i    (src_q),
      .mask_i   (mask),
      .valid8_o (valid8),
      .sad8_o   (sad8),
      .valid16_o(valid16),
      .sad16_o  (sad16),
      .valid32_o(valid32),
      .sad32_o  (sad32)
  );

  // Best point of every PU
  logic init_best;
  best_t [15:0][Pus8-1:0] best8;
  best_t [3:0][Pus16-1:0] best16;
  best_t [Pus16-1:0] best32;

  assign init_best = (state_q == StWait);

  alr_ime_best #(
      .NumPus(16 * Pus8)
  ) u_best8 (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .init_i   (init_best),
      .dx_max_i (dx_max_q),
      .valid_i  (valid8),
      .sad_i    (sad8),
      .mv_cost_i(tree_cost_q[4]),
      .point_i  (tree_point_q[4]),
      .best_o   (best8)
  );

  alr_ime_best #(
      .NumPus(4 * Pus16)
  ) u_best16 (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .init_i   (init_best),
      .dx_max_i (dx_max_q),
      .valid_i  (valid16),
      .sad_i    (sad16),
      .mv_cost_i(tree_cost_q[7]),
      .point_i  (tree_point_q[7]),
      .best_o   (best16)
  );

  alr_ime_best #(
      .NumPus(Pus16)
  ) u_best32 (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .init_i   (init_best),
      .dx_max_i (dx_max_q),
      .valid_i  (valid32),
      .sad_i    (sad32),
      .mv_cost_i(tree_cost_q[9]),
      .point_i  (tree_point_q[9]),
      .best_o   (best32)
  );

  // Split and PartMode
  logic [3:0] drain_q;
  logic decide_start;
  logic decide_valid;
  ime_res_t decide_res;

  assign decide_start = (state_q == StDrain) && (drain_q == '0);

  alr_ime_decide u_decide (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .clear_i   (clear_i),
      .start_i   (decide_start),
      .amp_en_i  (cfg_i.amp_en),
      .lambda_i  (lambda_q),
      .cols8_i   (cols8_q),
      .rows8_i   (rows8_q),
      .center_x_i(center_x_q),
      .center_y_i(center_y_q),
      .best8_i   (best8),
      .best16_i  (best16),
      .best32_i  (best32),
      .valid_o   (decide_valid),
      .res_o     (decide_res)
  );

  // Control

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (slot_start_i && token.valid) begin
          state_d = (cfg_i.slice_type == SliceI) ? StIntra : StWait;
        end
      end
      StWait: begin
        if (src_seen_q && rc_seen_q) begin
          state_d = StSearch;
        end
      end
      StSearch: begin
        if (last_issue) begin
          state_d = StDrain;
        end
      end
      StDrain: begin
        if (drain_q == '0) begin
          state_d = StDecide;
        end
      end
      StDecide: begin
        if (decide_valid) begin
          state_d = StDone;
        end
      end
      StIntra: state_d = StDone;
      StDone:  state_d = StIdle;
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
      drain_q <= '0;
    end else if (clear_i) begin
      state_q <= StIdle;
      drain_q <= '0;
    end else begin
      state_q <= state_d;
      if (last_issue) begin
        drain_q <= 4'(DrainCycles);
      end else if (drain_q != '0) begin
        drain_q <= drain_q - 4'd1;
      end
    end
  end

  // Result and handshakes
  ime_res_t res_q;
  logic release_q;
  logic done_q;

  always_ff @(posedge clk_i) begin
    if (state_q == StIntra) begin
      res_q <= '0;
    end else if (decide_valid) begin
      res_q <= decide_res;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b0;
      done_q <= 1'b0;
    end else if (clear_i) begin
      release_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      release_q <= last_pipe_q[1] || (state_q == StIntra);
      done_q <= (state_d == StDone) && (state_q != StDone);
    end
  end

  assign ringa_release_o = release_q;
  assign res_valid_o = done_q;
  assign done_o = done_q;
  assign res_o = res_q;

  `ALR_ASSERT(ime_ring_data_on_time,
              step_pipe_q[1] inside {StepDown, StepUp} |-> ringa_data_valid_i)
  `ALR_ASSERT(ime_no_slot_while_busy, slot_start_i && token.valid |-> state_q == StIdle)
  `ALR_ASSERT(ime_lambda_before_costs, eval_p0_q |-> rc_seen_q)
  `ALR_ASSERT(ime_source_complete, eval_p0_q |-> src_rows_q == 6'd32)
  `ALR_ASSERT(ime_refresh_leaves_points, state_q == StSearch |-> dx_max_q >= -7'sd32)
  `ALR_ASSERT_KNOWN(ime_state_known, state_q)
  `ALR_ASSERT_KNOWN(ime_done_known, done_o)
  `ALR_ASSERT_KNOWN(ime_read_known, ringa_rd_valid_o)
  `ALR_COVER(ime_turn_up, issue && step_kind == StepTurn && column_q[0])
  `ALR_COVER(ime_intra_picture, state_q == StIntra)
  `ALR_COVER(ime_refresh_cut, state_q == StSearch && dx_max_q < 7'sd32)

endmodule
