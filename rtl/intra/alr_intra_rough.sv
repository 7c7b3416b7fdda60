// Rough intra mode search of the S1 CTU on source samples. The CTU, the
// source line above it and the right column of the previous CTU are held in
// flops, and one engine searches the PUs of every size in turn once the last
// luma row has arrived. The CU split and N×N choice follow from the
// engine's best SADs when rate control has supplied its lambda.
`include "alr_assert.svh"

module alr_intra_rough
  import alr_pkg::*;
  import alr_intra_rough_pkg::*;
(
    // The search reads only a few fields of each record, so unused bits are
    // waived for the port list
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  alr_pkg::frame_cfg_t cfg_i,
    input  logic                slot_start_i,
    input  alr_pkg::token_vec_t tokens_i,
    output logic                done_o,
    input  logic                src_s1_valid_i,
    input  alr_pkg::src_row_t   src_s1_i,
    input  alr_pkg::ctu_info_t  info_s1_i,
    input  logic                rc_valid_i,
    input  alr_pkg::rc_res_t    rc_i,
    output logic                res_valid_o,
    output alr_pkg::intra_res_t res_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [2:0] {
    StIdle,
    StLoad,
    StSearch,
    StDecide,
    StDone
  } state_e;

  state_e state_q, state_d;

  /* verilator lint_off UNUSEDSIGNAL */
  ctu_token_t token;
  /* verilator lint_on UNUSEDSIGNAL */
  assign token = tokens_i[1];

  // Source CTU in a register file, read a row per cycle by the engine. Rows
  // 3, 7, .. 27 and columns 3, 7, .. 31 hold every neighbour inside the CTU
  // and are also kept in flops, because the neighbour gather reads a whole
  // row and parts of several columns at once.
  logic source_write;
  logic source_read;
  logic [StepW-1:0] source_row;
  logic [CtuSize-1:0][PixW-1:0] source_data;
  logic [NumNbrRows-1:0][CtuSize-1:0][PixW-1:0] rows_q;
  logic [NumNbrRowSlots-1:0][CtuSize-1:0][PixW-1:0] rows_padded;
  logic [NumNbrColumns-1:0][CtuSize-1:0][PixW-1:0] columns_q;
  logic [SrcAboveLen-1:0][PixW-1:0] above_q;
  logic [CtuSize-1:0][PixW-1:0] left_q;

  assign source_write = src_s1_valid_i && src_s1_i.kind == SrcRowY;

  // Row 31 is never a neighbour, and its slot stays zero so that every row
  // index lands inside the array
  assign rows_padded[NumNbrRows-1:0] = rows_q;
  assign rows_padded[NumNbrRowSlots-1] = '0;

  alr_ram_1r1w #(
      .Width(CtuSize * PixW),
      .Depth(CtuSize)
  ) u_source (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (source_write),
      .waddr_i(src_s1_i.row),
      .wdata_i(src_s1_i.pix[CtuSize-1:0]),
      .re_i   (source_read),
      .raddr_i(source_row),
      .rdata_o(source_data)
  );

  always_ff @(posedge clk_i) begin
    if (slot_start_i && token.valid) begin
      left_q <= columns_q[NumNbrColumns-1];
    end
    if (source_write) begin
      if (src_s1_i.row[1:0] == 2'd3 && src_s1_i.row != 5'(CtuSize - 1)) begin
        rows_q[src_s1_i.row[4:2]] <= src_s1_i.pix[CtuSize-1:0];
      end
      for (int c = 0; c < NumNbrColumns; c++) begin
        columns_q[c][src_s1_i.row] <= src_s1_i.pix[4*c+3];
      end
    end
    if (src_s1_valid_i && src_s1_i.kind == SrcRowAbove) begin
      above_q <= src_s1_i.pix;
    end
  end

  // CTU geometry
  logic left_avail_q, top_avail_q;
  logic [6:0] width_left_q;
  logic [5:0] height_left_q;
  logic main10_q;
  logic [PixW-1:0] default_value;
  logic [CtuColW-1:0] last_x_q;
  logic [CtuRowW-1:0] last_y_q;

  // Mid-grey, 1 << (bit depth - 1), for neighbours of the picture's first CTU
  assign default_value = main10_q ? PixW'(512) : PixW'(128);

  always_ff @(posedge clk_i) begin
    if (slot_start_i && token.valid) begin
      logic signed [PicDimW+1:0] left_x, left_y;
      left_x = $signed({2'b0, cfg_i.width}) - $signed((PicDimW + 2)'({token.ctu_x, 5'd0}));
      left_y = $signed({2'b0, cfg_i.height}) - $signed((PicDimW + 2)'({token.ctu_y, 5'd0}));
      width_left_q <= (left_x >= 64) ? 7'd64 : (left_x <= 0) ? 7'd0 : 7'(left_x);
      height_left_q <= (left_y >= 32) ? 6'd32 : (left_y <= 0) ? 6'd0 : 6'(left_y);
      left_avail_q <= (token.ctu_x != '0);
      top_avail_q <= (token.ctu_y != '0);
      main10_q <= (cfg_i.bit_depth == 4'd10);
      last_x_q <= token.ctu_x;
      last_y_q <= token.ctu_y;
    end
  end

  // Lambda
  logic [15:0] lambda_q;
  logic rc_seen_q;

  always_ff @(posedge clk_i) begin
    if (rc_valid_i) begin
      lambda_q <= rc_i.ime_lambda;
    end
  end

  // Engine
  logic start_engine;
  logic start_engine_q;
  logic engine_done;
  logic done_seen_q;
  cand_t [0:0][2:0] cand32;
  cand_t [3:0][2:0] cand16;
  cand_t [15:0][2:0] cand8;
  cand_t [63:0][2:0] cand4;

  assign start_engine = source_write && src_s1_i.row == 5'(CtuSize - 1) && state_q == StLoad;

  alr_intra_rough_engine u_engine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .start_i      (start_engine_q),
      .rows_i       (rows_padded),
      .columns_i    (columns_q),
      .src_read_o   (source_read),
      .src_row_o    (source_row),
      .src_data_i   (source_data),
      .above_i      (above_q),
      .left_i       (left_q),
      .left_avail_i (left_avail_q),
      .top_avail_i  (top_avail_q),
      .width_left_i (width_left_q),
      .height_left_i(height_left_q),
      .default_i    (default_value),
      .done_o       (engine_done),
      .cand32_o     (cand32),
      .cand16_o     (cand16),
      .cand8_o      (cand8),
      .cand4_o      (cand4)
  );

  // Split and NxN
  logic decide_start;
  logic decide_valid;
  logic split32;
  logic [3:0] split16;
  logic [15:0] nxn;
  logic [63:0][SadW-1:0] sad4;
  logic [15:0][SadW-1:0] sad8;
  logic [3:0][SadW-1:0] sad16;

  always_comb begin
    for (int p = 0; p < 64; p++) sad4[p] = cand4[p][0].cost;
    for (int p = 0; p < 16; p++) sad8[p] = cand8[p][0].cost;
    for (int p = 0; p < 4; p++) sad16[p] = cand16[p][0].cost;
  end

  assign decide_start = (state_q == StSearch) && done_seen_q && rc_seen_q;

  // Corner PUs of a band-edge CTU, raster indices
  cand_t [NumEdgePus-1:0][2:0] edge_cand;
  logic [NumEdgePus-1:0][2:0][ModeW-1:0] edge_mode;

  assign edge_cand[EdgePu32] = cand32[0];
  assign edge_cand[EdgePu16] = cand16[1];
  assign edge_cand[EdgePu8] = cand8[3];
  assign edge_cand[EdgePu4Left] = cand4[6];
  assign edge_cand[EdgePu4Right] = cand4[7];

  alr_intra_rough_decide u_decide (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .start_i    (decide_start),
      .lambda_i   (lambda_q),
      .cols8_i    (3'(width_left_q >= 7'd32 ? 7'd4 : width_left_q >> 3)),
      .rows8_i    (3'(height_left_q >> 3)),
      .sad4_i     (sad4),
      .sad8_i     (sad8),
      .sad16_i    (sad16),
      .sad32_i    (cand32[0][0].cost),
      .edge_i     (info_s1_i.refresh_edge),
      .edge_cand_i(edge_cand),
      .valid_o    (decide_valid),
      .split32_o  (split32),
      .split16_o  (split16),
      .nxn_o      (nxn),
      .edge_mode_o(edge_mode)
  );

  // Control

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle:   if (slot_start_i && token.valid) state_d = StLoad;
      StLoad:   if (start_engine) state_d = StSearch;
      StSearch: if (decide_start) state_d = StDecide;
      StDecide: if (decide_valid) state_d = StDone;
      StDone:   state_d = StIdle;
      default:  state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      start_engine_q <= 1'b0;
      done_seen_q <= 1'b0;
      rc_seen_q <= 1'b0;
    end else if (clear_i) begin
      state_q <= StIdle;
      start_engine_q <= 1'b0;
      done_seen_q <= 1'b0;
      rc_seen_q <= 1'b0;
    end else begin
      state_q <= state_d;
      start_engine_q <= start_engine;
      if (slot_start_i) begin
        done_seen_q <= 1'b0;
        rc_seen_q   <= 1'b0;
      end else begin
        done_seen_q <= done_seen_q | engine_done;
        rc_seen_q   <= rc_seen_q | rc_valid_i;
      end
    end
  end

  // Record, PUs in z-order
  intra_res_t res_q;
  logic valid_q;

  always_ff @(posedge clk_i) begin
    if (decide_valid) begin
      res_q.split32 <= split32;
      res_q.split16 <= split16;
      res_q.nxn <= nxn;
      for (int c = 0; c < 3; c++) begin
        res_q.cand32[c] <= cand32[0][c].mode;
        for (int z = 0; z < 4; z++) begin
          res_q.cand16[z][c] <= cand16[z][c].mode;
        end
        for (int z = 0; z < 16; z++) begin
          logic [3:0] zi;
          zi = 4'(z);
          res_q.cand8[z][c] <= cand8[{zi[3], zi[1], zi[2], zi[0]}][c].mode;
        end
        for (int z = 0; z < 64; z++) begin
          logic [5:0] zi;
          zi = 6'(z);
          res_q.cand4[z][c] <= cand4[{zi[5], zi[3], zi[1], zi[4], zi[2], zi[0]}][c].mode;
        end
      end
      if (info_s1_i.refresh_edge) begin
        res_q.cand32 <= edge_mode[EdgePu32];
        res_q.cand16[1] <= edge_mode[EdgePu16];
        res_q.cand8[5] <= edge_mode[EdgePu8];
        res_q.cand4[20] <= edge_mode[EdgePu4Left];
        res_q.cand4[21] <= edge_mode[EdgePu4Right];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= !clear_i && decide_valid;
    end
  end

  assign res_o = res_q;
  assign res_valid_o = valid_q;
  assign done_o = valid_q;

  `ALR_ASSERT(
      rough_left_is_previous,
      slot_start_i && token.valid && token.ctu_x != '0 |-> last_x_q == token.ctu_x - CtuColW'(1) && last_y_q == token.ctu_y)
  `ALR_ASSERT(rough_no_slot_while_busy, slot_start_i && token.valid |-> state_q == StIdle)
  `ALR_ASSERT(rough_source_still_in_search, state_q == StSearch |-> !source_write)
  `ALR_ASSERT_KNOWN(rough_state_known, state_q)
  `ALR_ASSERT_KNOWN(rough_done_known, done_o)
  `ALR_COVER(rough_left_edge, state_q == StSearch && !left_avail_q)
  `ALR_COVER(rough_top_edge, state_q == StSearch && !top_avail_q)

endmodule
