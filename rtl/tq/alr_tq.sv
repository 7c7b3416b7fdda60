// Forward and inverse transform with flat quantization for S2. Blocks of 8x8
// and up take a long path of two one-dimensional stages joined by transpose
// buffers, a beat per cycle; 4x4 blocks take a short path that does the whole
// block in registers. A path is only entered while the other one is empty,
// so blocks and their statistics leave in command order. Forward commands and
// residual beats are registered where they enter from alr_md.
`include "alr_assert.svh"

module alr_tq
  import alr_pkg::*;
  import alr_tq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Forward transform and quantization
    input  logic                 fwd_cmd_valid_i,
    output logic                 fwd_cmd_ready_o,
    input  alr_pkg::tq_cmd_t     fwd_cmd_i,
    input  logic                 fwd_in_valid_i,
    output logic                 fwd_in_ready_o,
    input  alr_pkg::resid_beat_t fwd_in_i,
    input  logic                 fwd_in_last_i,
    output logic                 fwd_out_valid_o,
    output alr_pkg::coef_beat_t  fwd_out_o,
    output logic                 fwd_out_last_o,
    output logic                 fwd_stat_valid_o,
    output alr_pkg::tq_stat_t    fwd_stat_o,

    // Dequantization and inverse transform
    input  logic                inv_cmd_valid_i,
    output logic                inv_cmd_ready_o,
    input  alr_pkg::tq_cmd_t    inv_cmd_i,
    input  logic                inv_in_valid_i,
    output logic                inv_in_ready_o,
    input  alr_pkg::coef_beat_t inv_in_i,
    input  logic                inv_in_last_i,
    input  logic                inv_release_valid_i,
    output logic                inv_release_ready_o,
    output logic                inv_out_valid_o,
    output alr_pkg::coef_beat_t inv_out_o,
    output logic                inv_out_last_o
);

  // Reset release
  logic rst_n;

  alr_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned CmdW = $bits(tq_cmd_t);
  localparam int unsigned FlightW = 4;
  localparam int unsigned StatDepth = 4;

  // Outputs of shared blocks that this unit has no use for
  logic [1:0] unused_fwd_cmd_count;
  logic [2:0] unused_stat_count;
  logic unused_short_quant_ready;
  logic unused_meta;

  // Forward path

  // Command queue
  logic fwd_head_valid;
  logic fwd_head_pop;
  logic [CmdW-1:0] fwd_head_bits;
  tq_cmd_t fwd_head;

  alr_fifo #(
      .Width(CmdW),
      .Depth(2)
  ) u_fwd_cmd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .push_valid_i(fwd_cmd_valid_i),
      .push_ready_o(fwd_cmd_ready_o),
      .push_data_i (fwd_cmd_i),
      .pop_valid_o (fwd_head_valid),
      .pop_ready_i (fwd_head_pop),
      .pop_data_o  (fwd_head_bits),
      .count_o     (unused_fwd_cmd_count)
  );

  assign fwd_head = tq_cmd_t'(fwd_head_bits);

  // Residual beats enter through a register, and the ready that alr_md sees
  // comes from its fill level alone
  logic fwd_beat_valid;
  logic fwd_beat_take;
  resid_beat_t fwd_beat;
  logic fwd_beat_last;
  logic [1:0] unused_fwd_beat_count;

  alr_fifo #(
      .Width($bits(resid_beat_t) + 1),
      .Depth(2)
  ) u_fwd_beat_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .push_valid_i(fwd_in_valid_i),
      .push_ready_o(fwd_in_ready_o),
      .push_data_i ({fwd_in_last_i, fwd_in_i}),
      .pop_valid_o (fwd_beat_valid),
      .pop_ready_i (fwd_beat_take),
      .pop_data_o  ({fwd_beat_last, fwd_beat}),
      .count_o     (unused_fwd_beat_count)
  );

  // Block admission
  logic fwd_short;
  logic fwd_path_short_q;
  logic fwd_mid_block_q;
  logic [4:0] fwd_beat_q;
  logic [FlightW-1:0] fwd_flight_q;
  logic fwd_path_ok;
  logic fwd_long_ready;
  logic fwd_fire;
  logic fwd_block_last;
  logic fwd_stat_pop;
  tq_meta_t fwd_meta;

  assign fwd_short = (fwd_head.log2_size == 3'd2);
  assign fwd_path_ok = fwd_mid_block_q || (fwd_flight_q == '0) || (fwd_path_short_q == fwd_short);
  assign fwd_beat_take = fwd_head_valid && fwd_path_ok
      && (fwd_short || fwd_long_ready) && (fwd_flight_q != '1);
  assign fwd_fire = fwd_beat_valid && fwd_beat_take;
  assign fwd_block_last = (32'(fwd_beat_q) == beats_of(fwd_head.log2_size) - 1);
  assign fwd_head_pop = fwd_fire && fwd_block_last;
  assign fwd_meta = meta_of(
      fwd_head.log2_size,
      fwd_head.bit_depth,
      fwd_head.qp[QpW-1:0],
      fwd_head.intra,
      fwd_head.dst,
      fwd_block_last
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fwd_path_short_q <= 1'b0;
      fwd_mid_block_q  <= 1'b0;
      fwd_beat_q       <= '0;
      fwd_flight_q     <= '0;
    end else if (clear_i) begin
      fwd_path_short_q <= 1'b0;
      fwd_mid_block_q  <= 1'b0;
      fwd_beat_q       <= '0;
      fwd_flight_q     <= '0;
    end else begin
      if (fwd_fire) begin
        fwd_path_short_q <= fwd_short;
        fwd_mid_block_q  <= !fwd_block_last;
        fwd_beat_q       <= fwd_block_last ? '0 : fwd_beat_q + 1'b1;
      end
      fwd_flight_q <= fwd_flight_q + FlightW'(fwd_fire && !fwd_mid_block_q)
          - FlightW'(fwd_stat_pop);
    end
  end

  // Long path: rows, transpose, columns, quantizer, transpose
  lane_vec_t fwd_resid;
  logic f1_valid, f1_ready;
  lane_vec_t f1_data;
  tq_meta_t  f1_meta;
  logic t1_valid, t1_ready;
  lane_vec_t t1_data;
  tq_meta_t  t1_meta;
  logic f2_valid, f2_ready;
  lane_vec_t f2_data;
  tq_meta_t  f2_meta;
  logic lq_valid, lq_ready;
  lane_vec_t lq_level, lq_coef;
  tq_meta_t lq_meta;
  logic t2_valid;
  lane_vec_t t2_data;
  tq_meta_t t2_meta;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      fwd_resid[l] = CoefW'($signed(fwd_beat[l]));
    end
  end

  alr_tq_stage #(
      .Inverse(1'b0),
      .Second (1'b0),
      .InW    (ResidW)
  ) u_fwd_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .clear_i    (clear_i),
      .in_valid_i (fwd_fire && !fwd_short),
      .in_ready_o (fwd_long_ready),
      .in_i       (fwd_beat),
      .in_meta_i  (fwd_meta),
      .out_valid_o(f1_valid),
      .out_ready_i(f1_ready),
      .out_o      (f1_data),
      .out_meta_o (f1_meta)
  );

  alr_tq_tpose u_fwd_tpose_cols (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .clear_i    (clear_i),
      .in_valid_i (f1_valid),
      .in_ready_o (f1_ready),
      .in_i       (f1_data),
      .in_meta_i  (f1_meta),
      .out_valid_o(t1_valid),
      .out_ready_i(t1_ready),
      .out_o      (t1_data),
      .out_meta_o (t1_meta)
  );

  alr_tq_stage #(
      .Inverse(1'b0),
      .Second (1'b1),
      .InW    (CoefW)
  ) u_fwd_cols (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .clear_i    (clear_i),
      .in_valid_i (t1_valid),
      .in_ready_o (t1_ready),
      .in_i       (t1_data),
      .in_meta_i  (t1_meta),
      .out_valid_o(f2_valid),
      .out_ready_i(f2_ready),
      .out_o      (f2_data),
      .out_meta_o (f2_meta)
  );

  alr_tq_quant u_fwd_quant_long (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .clear_i    (clear_i),
      .in_valid_i (f2_valid),
      .in_ready_o (f2_ready),
      .in_i       (f2_data),
      .in_meta_i  (f2_meta),
      .out_valid_o(lq_valid),
      .out_ready_i(lq_ready),
      .level_o    (lq_level),
      .coef_o     (lq_coef),
      .out_meta_o (lq_meta)
  );

  alr_tq_tpose u_fwd_tpose_raster (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .clear_i    (clear_i),
      .in_valid_i (lq_valid),
      .in_ready_o (lq_ready),
      .in_i       (lq_level),
      .in_meta_i  (lq_meta),
      .out_valid_o(t2_valid),
      .out_ready_i(1'b1),
      .out_o      (t2_data),
      .out_meta_o (t2_meta)
  );

  // Short path: 4x4 transform and quantizer
  logic s4_valid;
  lane_vec_t s4_data;
  tq_meta_t s4_meta;
  logic sq_valid;
  lane_vec_t sq_level, sq_coef;
  tq_meta_t sq_meta;

  alr_tq_tr4 #(
      .Inverse(1'b0)
  ) u_fwd_tr4 (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .clear_i    (clear_i),
      .in_valid_i (fwd_fire && fwd_short),
      .in_i       (fwd_resid),
      .in_meta_i  (fwd_meta),
      .out_valid_o(s4_valid),
      .out_o      (s4_data),
      .out_meta_o (s4_meta)
  );

  alr_tq_quant u_fwd_quant_short (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .clear_i    (clear_i),
      .in_valid_i (s4_valid),
      .in_ready_o (unused_short_quant_ready),
      .in_i       (s4_data),
      .in_meta_i  (s4_meta),
      .out_valid_o(sq_valid),
      .out_ready_i(1'b1),
      .level_o    (sq_level),
      .coef_o     (sq_coef),
      .out_meta_o (sq_meta)
  );

  // Statistics of both paths
  logic long_stat_valid, short_stat_valid;
  tq_stat_t long_stat, short_stat;

  alr_tq_stats u_stats_long (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .in_valid_i  (lq_valid && lq_ready),
      .level_i     (lq_level),
      .coef_i      (lq_coef),
      .meta_i      (lq_meta),
      .stat_valid_o(long_stat_valid),
      .stat_o      (long_stat)
  );

  alr_tq_stats u_stats_short (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .in_valid_i  (sq_valid),
      .level_i     (sq_level),
      .coef_i      (sq_coef),
      .meta_i      (sq_meta),
      .stat_valid_o(short_stat_valid),
      .stat_o      (short_stat)
  );

  // Levels out, statistics after the last beat of their block
  logic stat_push_ready;
  logic stat_head_valid;
  logic [$bits(tq_stat_t)-1:0] stat_head;
  logic [FlightW-1:0] lasts_out_q;

  always_comb begin
    fwd_out_valid_o = t2_valid || sq_valid;
    fwd_out_o = t2_valid ? t2_data : sq_level;
    fwd_out_last_o = t2_valid ? t2_meta.last : sq_meta.last;
  end

  alr_fifo #(
      .Width($bits(tq_stat_t)),
      .Depth(StatDepth)
  ) u_stat_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .push_valid_i(long_stat_valid || short_stat_valid),
      .push_ready_o(stat_push_ready),
      .push_data_i (long_stat_valid ? long_stat : short_stat),
      .pop_valid_o (stat_head_valid),
      .pop_ready_i (fwd_stat_pop),
      .pop_data_o  (stat_head),
      .count_o     (unused_stat_count)
  );

  assign fwd_stat_pop = stat_head_valid && (lasts_out_q != '0);
  assign fwd_stat_valid_o = fwd_stat_pop;
  assign fwd_stat_o = tq_stat_t'(stat_head);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lasts_out_q <= '0;
    end else if (clear_i) begin
      lasts_out_q <= '0;
    end else begin
      lasts_out_q <= lasts_out_q + FlightW'(fwd_out_valid_o && fwd_out_last_o)
          - FlightW'(fwd_stat_pop);
    end
  end

  // Inverse path
  alr_tq_inv u_inv (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .clear_i        (clear_i),
      .cmd_valid_i    (inv_cmd_valid_i),
      .cmd_ready_o    (inv_cmd_ready_o),
      .cmd_i          (inv_cmd_i),
      .in_valid_i     (inv_in_valid_i),
      .in_ready_o     (inv_in_ready_o),
      .in_i           (inv_in_i),
      .in_last_i      (inv_in_last_i),
      .release_valid_i(inv_release_valid_i),
      .release_ready_o(inv_release_ready_o),
      .out_valid_o    (inv_out_valid_o),
      .out_o          (inv_out_o),
      .out_last_o     (inv_out_last_o)
  );

  assign unused_meta = ^{t2_meta, fwd_head.comp, fwd_head.qp[7]};

  // Assertions
  // A soft reset may withdraw a pending request
  logic active;
  assign active = rst_n && !clear_i;

  `ALR_ASSERT_HANDSHAKE(fwd_cmd_hs, fwd_cmd_valid_i, fwd_cmd_ready_o, fwd_cmd_i, clk_i, active)
  `ALR_ASSERT_HANDSHAKE(fwd_in_hs, fwd_in_valid_i, fwd_in_ready_o, {fwd_in_i, fwd_in_last_i},
                        clk_i, active)
  `ALR_ASSERT(fwd_last_matches_size, fwd_fire |-> fwd_beat_last == fwd_block_last)
  `ALR_ASSERT(
      fwd_cmd_legal,
      fwd_cmd_valid_i |-> fwd_cmd_i.log2_size inside {[3'd2 : 3'd5]} && (!fwd_cmd_i.dst || fwd_cmd_i.log2_size == 3'd2) && fwd_cmd_i.bit_depth inside {4'd8, 4'd10} && fwd_cmd_i.qp >= 0 && fwd_cmd_i.qp <= 8'sd63)
  `ALR_ASSERT(fwd_paths_exclusive, !(t2_valid && sq_valid))
  `ALR_ASSERT(stat_fifo_room, (long_stat_valid || short_stat_valid) |-> stat_push_ready)
  `ALR_ASSERT(stat_sources_exclusive, !(long_stat_valid && short_stat_valid))
  `ALR_ASSERT_KNOWN(fwd_out_valid_known, fwd_out_valid_o)
  `ALR_ASSERT_KNOWN(fwd_out_known, fwd_out_valid_o ? fwd_out_o : '0)
  `ALR_COVER(cover_fwd_back_to_back, fwd_fire && !fwd_mid_block_q && fwd_flight_q != '0)

endmodule
