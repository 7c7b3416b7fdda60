// Intra candidate refinement of one PU. The three candidate modes go to the
// prediction engine back to back and their beats never touch the working
// store: they are collected into 8-row tile strips here (two strips, so one
// can drain while the next fills) and fed to the SATD core against the
// source. The best mode by SATD plus mode bits is held from the moment all
// tiles are summed until the next start, because in P pictures this runs
// beside the inter work and the sequencer picks the result up later.
`include "alr_assert.svh"

module alr_md_icand
  import alr_pkg::*;
  import alr_md_pkg::*;
  import alr_fme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic                   start_i,
    input  logic       [ 4:0]      x_i,
    input  logic       [ 4:0]      y_i,
    input  logic       [ 2:0]      log2_i,
    input  logic       [ 2:0][5:0] cands_i,
    input  logic       [ 2:0][5:0] mpm_i,
    input  logic       [15:0]      ime_lambda_i,
    output logic                   busy_o,
    output logic                   done_o,
    output logic       [ 5:0]      best_o,
    output pred_beat_t [ 1:0]      best_pred_o,

    // Prediction commands and beats of the candidates
    output logic             cmd_valid_o,
    input  logic             cmd_ready_i,
    output logic       [5:0] cmd_mode_o,
    input  logic             beat_valid_i,
    input  pred_beat_t       beat_i,

    // Source tiles from the working store and the SATD core
    output logic  [      4:0] sd_x_o,
    output logic  [      4:0] sd_y_o,
    output logic              sd_4x4_o,
    input  blk8_t             sd_src_i,
    output logic              satd_valid_o,
    output logic              satd_4x4_o,
    output logic  [      1:0] satd_tag_o,
    output blk8_t             satd_src_o,
    output blk8_t             satd_pred_o,
    input  logic              satd_valid_i,
    input  logic  [      1:0] satd_tag_i,
    input  logic  [SatdW-1:0] satd_i
);

  logic [ 4:0]       x_q;
  logic [ 4:0]       y_q;
  logic [ 2:0]       log2_q;
  logic [ 2:0][ 5:0] cands_q;
  logic [ 2:0][ 5:0] mpm_q;
  logic [15:0]       lambda_q;
  logic              busy_q;
  logic [ 1:0]       cmds_q;
  logic [ 4:0]       tiles_total;
  logic [ 6:0]       tiles_done_q;
  logic [ 2:0][31:0] sum_q;

  // Tiles per candidate: one for 4x4 and 8x8, four for 16x16, sixteen for 32x32
  assign tiles_total = (log2_q <= 3'd3) ? 5'd1 : (log2_q == 3'd4) ? 5'd4 : 5'd16;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      cmds_q <= '0;
      x_q <= '0;
      y_q <= '0;
      log2_q <= 3'd2;
      cands_q <= '0;
      mpm_q <= '0;
      lambda_q <= '0;
    end else if (clear_i) begin
      busy_q <= 1'b0;
      cmds_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      cmds_q <= '0;
      x_q <= x_i;
      y_q <= y_i;
      log2_q <= log2_i;
      cands_q <= cands_i;
      mpm_q <= mpm_i;
      lambda_q <= ime_lambda_i;
    end else begin
      if (cmd_valid_o && cmd_ready_i) begin
        cmds_q <= cmds_q + 2'd1;
      end
    end
  end

  assign busy_o = busy_q;
  assign cmd_valid_o = busy_q && (cmds_q != 2'd3);
  always_comb begin
    unique case (cmds_q)
      2'd0: cmd_mode_o = cands_q[0];
      2'd1: cmd_mode_o = cands_q[1];
      default: cmd_mode_o = cands_q[2];
    endcase
  end

  // Beat collection: rows of the current 8-row strip, two strips
  logic [1:0][7:0][CtuSize-1:0][PixW-1:0] strip_q;
  logic [5:0]                             row_q;
  logic [1:0]                             beat_cand_q;
  logic                                   fill_q;
  logic [1:0]                             ready_q;
  logic [1:0][1:0]                        ready_cand_q;
  logic [1:0][4:0]                        ready_row_q;
  logic [2:0]                             drain_q;
  logic                                   drain_strip_q;
  logic [5:0]                             rows_per_beat;
  logic [5:0]                             strip_rows;
  logic [2:0]                             tiles_per_strip;
  logic [5:0]                             size;

  assign size = 6'd1 << log2_q;
  assign rows_per_beat = (log2_q == 3'd2) ? 6'd4 : 6'(6'd32 >> log2_q);
  assign strip_rows = (log2_q == 3'd2) ? 6'd4 : 6'd8;
  assign tiles_per_strip = (log2_q <= 3'd3) ? 3'd1 : 3'(1 << (log2_q - 3'd3));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q <= '0;
      beat_cand_q <= '0;
      fill_q <= 1'b0;
      ready_q <= '0;
      ready_cand_q <= '0;
      ready_row_q <= '0;
      drain_q <= '0;
      drain_strip_q <= 1'b0;
    end else if (clear_i || start_i) begin
      row_q <= '0;
      beat_cand_q <= '0;
      fill_q <= 1'b0;
      ready_q <= '0;
      drain_q <= '0;
      drain_strip_q <= 1'b0;
    end else begin
      // Drain one tile a cycle from the oldest full strip
      if (ready_q[drain_strip_q]) begin
        if (drain_q + 3'd1 == tiles_per_strip) begin
          drain_q <= '0;
          ready_q[drain_strip_q] <= 1'b0;
          drain_strip_q <= !drain_strip_q;
        end else begin
          drain_q <= drain_q + 3'd1;
        end
      end
      if (beat_valid_i) begin
        if (6'(row_q[2:0]) + rows_per_beat >= strip_rows) begin
          ready_q[fill_q] <= 1'b1;
          ready_cand_q[fill_q] <= beat_cand_q;
          ready_row_q[fill_q] <= 5'(row_q & 6'h38);
          fill_q <= !fill_q;
        end
        if (row_q + rows_per_beat >= size) begin
          row_q <= '0;
          beat_cand_q <= beat_cand_q + 2'd1;
        end else begin
          row_q <= row_q + rows_per_beat;
        end
      end
    end
  end

  // Predictions of PUs up to 8x8 are kept, so the final pass can copy the
  // chosen one instead of predicting it again
  pred_beat_t [2:0][1:0] kept_q;
  logic       [2:0]      beat_in_cand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_in_cand_q <= '0;
    end else if (clear_i || start_i) begin
      beat_in_cand_q <= '0;
    end else if (beat_valid_i) begin
      beat_in_cand_q <= (row_q + rows_per_beat >= size) ? 3'd0 : beat_in_cand_q + 3'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i && log2_q <= 3'd3) begin
      for (int k = 0; k < 3; k++) begin
        if (beat_cand_q == 2'(k)) begin
          kept_q[k][beat_in_cand_q[0]] <= beat_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      for (int i = 0; i < CtuSize; i++) begin
        logic [2:0] r;
        logic [4:0] c;
        r = 3'(row_q) + 3'(i >> log2_q);
        c = 5'(i & ((1 << log2_q) - 1));
        if (!(log2_q == 3'd2 && i >= 16)) begin
          strip_q[fill_q][r][c] <= beat_i[i];
        end
      end
    end
  end

  // Tile of the draining strip
  assign sd_x_o   = x_q + {drain_q[1:0], 3'b000};
  assign sd_y_o   = y_q + ready_row_q[drain_strip_q];
  assign sd_4x4_o = (log2_q == 3'd2);

  always_comb begin
    satd_pred_o = '0;
    for (int r = 0; r < 8; r++) begin
      for (int c = 0; c < 8; c++) begin
        if (!sd_4x4_o || (r < 4 && c < 4)) begin
          satd_pred_o[r*8+c] = strip_q[drain_strip_q][r][{drain_q[1:0], 3'b000}+5'(c)];
        end
      end
    end
  end

  assign satd_valid_o = ready_q[drain_strip_q];
  assign satd_4x4_o   = sd_4x4_o;
  assign satd_tag_o   = ready_cand_q[drain_strip_q];
  assign satd_src_o   = sd_src_i;

  // Sums and the choice. The lambda is taken at the start with the modes,
  // because done is still held when the next CTU brings its own lambda.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
      tiles_done_q <= '0;
    end else if (clear_i || start_i) begin
      sum_q <= '0;
      tiles_done_q <= '0;
    end else if (satd_valid_i) begin
      for (int k = 0; k < 3; k++) begin
        if (satd_tag_i == 2'(k)) begin
          sum_q[k] <= sum_q[k] + 32'(satd_i);
        end
      end
      tiles_done_q <= tiles_done_q + 7'd1;
    end
  end

  function automatic logic [2:0] mode_bits(input logic [5:0] mode, input logic [2:0][5:0] mpm);
    if (mode == mpm[0]) begin
      return 3'd2;
    end else if (mode == mpm[1] || mode == mpm[2]) begin
      return 3'd3;
    end
    return 3'd6;
  endfunction

  logic [ 2:0][31:0] cost;
  logic [ 1:0]       best;
  logic [31:0]       best_cost;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      cost[k] = sum_q[k] + ((32'(lambda_q) * 32'(mode_bits(cands_q[k], mpm_q))) >> 4);
    end
    best = 2'd0;
    best_cost = cost[0];
    if (cost[1] < best_cost) begin
      best = 2'd1;
      best_cost = cost[1];
    end
    if (cost[2] < best_cost) begin
      best = 2'd2;
    end
    unique case (best)
      2'd0: best_o = cands_q[0];
      2'd1: best_o = cands_q[1];
      default: best_o = cands_q[2];
    endcase
  end

  // The kept prediction is copied no earlier than the cycle after done, so
  // it follows a registered choice, which keeps the cost compare off the
  // store's write path
  logic [1:0] best_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_q <= '0;
    end else begin
      best_q <= best;
    end
  end

  always_comb begin
    unique case (best_q)
      2'd0: best_pred_o = kept_q[0];
      2'd1: best_pred_o = kept_q[1];
      default: best_pred_o = kept_q[2];
    endcase
  end

  assign done_o = busy_q && (tiles_done_q == 7'(3 * tiles_total));

  `ALR_ASSERT(
      icand_no_strip_overrun,
      beat_valid_i |-> !ready_q[fill_q] || (ready_q[fill_q] && fill_q == drain_strip_q && drain_q + 3'd1 == tiles_per_strip))
  `ALR_ASSERT(icand_beats_expected, beat_valid_i |-> busy_q)
  `ALR_ASSERT(icand_choice_registered, done_o && $past(done_o) |-> best_q == best)
  // The store's tile gather relies on tiles aligned to their size
  `ALR_ASSERT(
      icand_tile_aligned,
      satd_valid_o |-> sd_x_o[1:0] == '0 && sd_y_o[1:0] == '0 && (sd_4x4_o || (!sd_x_o[2] && !sd_y_o[2])))
  `ALR_ASSERT(icand_candidate_range, beat_valid_i |-> beat_cand_q < 2'd3)
  `ALR_ASSERT(icand_tag_range, satd_valid_i |-> satd_tag_i < 2'd3)

endmodule
