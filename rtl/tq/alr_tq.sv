// Forward and inverse transform with flat quantization for S2. Blocks of 8x8
// and up take a long path of two one-dimensional stages joined by transpose
// buffers, a beat per cycle; 4x4 blocks take a short path that does the whole
// block in registers. A path is only entered while the other one is empty,
// so blocks and their statistics leave in command order.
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
    output logic                inv_out_valid_o,
    output alr_pkg::coef_beat_t inv_out_o,
    output logic                inv_out_last_o
);

  localparam int unsigned CmdW = $bits(tq_cmd_t);
  localparam int unsigned FlightW = 4;
  localparam int unsigned StatDepth = 4;

  // Outputs of shared blocks that this unit has no use for
  logic [1:0] unused_fwd_cmd_count;
  logic [1:0] unused_inv_cmd_count;
  logic [2:0] unused_stat_count;
  logic unused_short_quant_ready;
  logic unused_short_dequant_ready;
  logic unused_meta;

  function automatic tq_meta_t meta_of(input logic [2:0] log2_size, input logic [3:0] bit_depth,
                                       input logic [QpW-1:0] qp, input logic intra, input logic dst,
                                       input logic last);
    tq_meta_t meta;
    meta.log2_size = log2_size;
    meta.bit_depth = bit_depth;
    meta.qp        = qp;
    meta.intra     = intra;
    meta.dst       = dst;
    meta.last      = last;
    return meta;
  endfunction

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
      .rst_ni      (rst_ni),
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
  assign fwd_in_ready_o = fwd_head_valid && fwd_path_ok
      && (fwd_short || fwd_long_ready) && (fwd_flight_q != '1);
  assign fwd_fire = fwd_in_valid_i && fwd_in_ready_o;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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
      fwd_resid[l] = CoefW'($signed(fwd_in_i[l]));
    end
  end

  alr_tq_stage #(
      .Inverse(1'b0),
      .Second (1'b0),
      .InW    (ResidW)
  ) u_fwd_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (fwd_fire && !fwd_short),
      .in_ready_o (fwd_long_ready),
      .in_i       (fwd_in_i),
      .in_meta_i  (fwd_meta),
      .out_valid_o(f1_valid),
      .out_ready_i(f1_ready),
      .out_o      (f1_data),
      .out_meta_o (f1_meta)
  );

  alr_tq_tpose u_fwd_tpose_cols (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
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
      .rst_ni     (rst_ni),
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
      .rst_ni     (rst_ni),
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
      .rst_ni     (rst_ni),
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
      .rst_ni     (rst_ni),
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
      .rst_ni     (rst_ni),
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
      .rst_ni      (rst_ni),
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
      .rst_ni      (rst_ni),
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
      .rst_ni      (rst_ni),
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lasts_out_q <= '0;
    end else if (clear_i) begin
      lasts_out_q <= '0;
    end else begin
      lasts_out_q <= lasts_out_q + FlightW'(fwd_out_valid_o && fwd_out_last_o)
          - FlightW'(fwd_stat_pop);
    end
  end

  // Inverse path

  logic inv_head_valid;
  logic inv_head_pop;
  logic [CmdW-1:0] inv_head_bits;
  tq_cmd_t inv_head;

  alr_fifo #(
      .Width(CmdW),
      .Depth(2)
  ) u_inv_cmd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(inv_cmd_valid_i),
      .push_ready_o(inv_cmd_ready_o),
      .push_data_i (inv_cmd_i),
      .pop_valid_o (inv_head_valid),
      .pop_ready_i (inv_head_pop),
      .pop_data_o  (inv_head_bits),
      .count_o     (unused_inv_cmd_count)
  );

  assign inv_head = tq_cmd_t'(inv_head_bits);

  // Block admission
  logic inv_short;
  logic inv_path_short_q;
  logic inv_mid_block_q;
  logic [4:0] inv_beat_q;
  logic [FlightW-1:0] inv_flight_q;
  logic inv_path_ok;
  logic inv_long_ready;
  logic inv_fire;
  logic inv_block_last;
  tq_meta_t inv_meta;

  assign inv_short = (inv_head.log2_size == 3'd2);
  assign inv_path_ok = inv_mid_block_q || (inv_flight_q == '0) || (inv_path_short_q == inv_short);
  assign inv_in_ready_o = inv_head_valid && inv_path_ok
      && (inv_short || inv_long_ready) && (inv_flight_q != '1);
  assign inv_fire = inv_in_valid_i && inv_in_ready_o;
  assign inv_block_last = (32'(inv_beat_q) == beats_of(inv_head.log2_size) - 1);
  assign inv_head_pop = inv_fire && inv_block_last;
  assign inv_meta = meta_of(
      inv_head.log2_size,
      inv_head.bit_depth,
      inv_head.qp[QpW-1:0],
      inv_head.intra,
      inv_head.dst,
      inv_block_last
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_path_short_q <= 1'b0;
      inv_mid_block_q  <= 1'b0;
      inv_beat_q       <= '0;
      inv_flight_q     <= '0;
    end else if (clear_i) begin
      inv_path_short_q <= 1'b0;
      inv_mid_block_q  <= 1'b0;
      inv_beat_q       <= '0;
      inv_flight_q     <= '0;
    end else begin
      if (inv_fire) begin
        inv_path_short_q <= inv_short;
        inv_mid_block_q  <= !inv_block_last;
        inv_beat_q       <= inv_block_last ? '0 : inv_beat_q + 1'b1;
      end
      inv_flight_q <= inv_flight_q + FlightW'(inv_fire && !inv_mid_block_q)
          - FlightW'(inv_out_valid_o && inv_out_last_o);
    end
  end

  // Long path: scaling, transpose, columns, transpose, rows
  logic dq_valid, dq_ready;
  lane_vec_t dq_data;
  tq_meta_t  dq_meta;
  logic it1_valid, it1_ready;
  lane_vec_t it1_data;
  tq_meta_t  it1_meta;
  logic i1_valid, i1_ready;
  lane_vec_t i1_data;
  tq_meta_t  i1_meta;
  logic it2_valid, it2_ready;
  lane_vec_t it2_data;
  tq_meta_t it2_meta;
  logic i2_valid;
  lane_vec_t i2_data;
  tq_meta_t i2_meta;

  alr_tq_dequant u_inv_dequant_long (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (inv_fire && !inv_short),
      .in_ready_o (inv_long_ready),
      .in_i       (inv_in_i),
      .in_meta_i  (inv_meta),
      .out_valid_o(dq_valid),
      .out_ready_i(dq_ready),
      .out_o      (dq_data),
      .out_meta_o (dq_meta)
  );

  alr_tq_tpose u_inv_tpose_cols (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (dq_valid),
      .in_ready_o (dq_ready),
      .in_i       (dq_data),
      .in_meta_i  (dq_meta),
      .out_valid_o(it1_valid),
      .out_ready_i(it1_ready),
      .out_o      (it1_data),
      .out_meta_o (it1_meta)
  );

  alr_tq_stage #(
      .Inverse(1'b1),
      .Second (1'b0),
      .InW    (CoefW)
  ) u_inv_cols (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (it1_valid),
      .in_ready_o (it1_ready),
      .in_i       (it1_data),
      .in_meta_i  (it1_meta),
      .out_valid_o(i1_valid),
      .out_ready_i(i1_ready),
      .out_o      (i1_data),
      .out_meta_o (i1_meta)
  );

  alr_tq_tpose u_inv_tpose_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (i1_valid),
      .in_ready_o (i1_ready),
      .in_i       (i1_data),
      .in_meta_i  (i1_meta),
      .out_valid_o(it2_valid),
      .out_ready_i(it2_ready),
      .out_o      (it2_data),
      .out_meta_o (it2_meta)
  );

  alr_tq_stage #(
      .Inverse(1'b1),
      .Second (1'b1),
      .InW    (CoefW)
  ) u_inv_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (it2_valid),
      .in_ready_o (it2_ready),
      .in_i       (it2_data),
      .in_meta_i  (it2_meta),
      .out_valid_o(i2_valid),
      .out_ready_i(1'b1),
      .out_o      (i2_data),
      .out_meta_o (i2_meta)
  );

  // Short path: scaling and 4x4 transform
  logic sdq_valid;
  lane_vec_t sdq_data;
  tq_meta_t sdq_meta;
  logic si_valid;
  lane_vec_t si_data;
  tq_meta_t si_meta;

  alr_tq_dequant u_inv_dequant_short (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (inv_fire && inv_short),
      .in_ready_o (unused_short_dequant_ready),
      .in_i       (inv_in_i),
      .in_meta_i  (inv_meta),
      .out_valid_o(sdq_valid),
      .out_ready_i(1'b1),
      .out_o      (sdq_data),
      .out_meta_o (sdq_meta)
  );

  alr_tq_tr4 #(
      .Inverse(1'b1)
  ) u_inv_tr4 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (sdq_valid),
      .in_i       (sdq_data),
      .in_meta_i  (sdq_meta),
      .out_valid_o(si_valid),
      .out_o      (si_data),
      .out_meta_o (si_meta)
  );

  always_comb begin
    inv_out_valid_o = i2_valid || si_valid;
    inv_out_o = i2_valid ? i2_data : si_data;
    inv_out_last_o = i2_valid ? i2_meta.last : si_meta.last;
  end

  assign unused_meta = ^{t2_meta, i2_meta, si_meta, fwd_head.comp, inv_head.comp, fwd_head.qp[7], inv_head.qp[7]};

  // Assertions
  // A soft reset may withdraw a pending request
  logic active;
  assign active = rst_ni && !clear_i;

  `ALR_ASSERT_HANDSHAKE(fwd_cmd_hs, fwd_cmd_valid_i, fwd_cmd_ready_o, fwd_cmd_i, clk_i, active)
  `ALR_ASSERT_HANDSHAKE(fwd_in_hs, fwd_in_valid_i, fwd_in_ready_o, {fwd_in_i, fwd_in_last_i},
                        clk_i, active)
  `ALR_ASSERT_HANDSHAKE(inv_cmd_hs, inv_cmd_valid_i, inv_cmd_ready_o, inv_cmd_i, clk_i, active)
  `ALR_ASSERT_HANDSHAKE(inv_in_hs, inv_in_valid_i, inv_in_ready_o, {inv_in_i, inv_in_last_i},
                        clk_i, active)
  `ALR_ASSERT(fwd_last_matches_size, fwd_fire |-> fwd_in_last_i == fwd_block_last)
  `ALR_ASSERT(inv_last_matches_size, inv_fire |-> inv_in_last_i == inv_block_last)
  `ALR_ASSERT(
      fwd_cmd_legal,
      fwd_cmd_valid_i |-> fwd_cmd_i.log2_size inside {[3'd2 : 3'd5]} && (!fwd_cmd_i.dst || fwd_cmd_i.log2_size == 3'd2) && fwd_cmd_i.bit_depth inside {4'd8, 4'd10} && fwd_cmd_i.qp >= 0 && fwd_cmd_i.qp <= 8'sd63)
  `ALR_ASSERT(
      inv_cmd_legal,
      inv_cmd_valid_i |-> inv_cmd_i.log2_size inside {[3'd2 : 3'd5]} && (!inv_cmd_i.dst || inv_cmd_i.log2_size == 3'd2) && inv_cmd_i.bit_depth inside {4'd8, 4'd10} && inv_cmd_i.qp >= 0 && inv_cmd_i.qp <= 8'sd63)
  `ALR_ASSERT(fwd_paths_exclusive, !(t2_valid && sq_valid))
  `ALR_ASSERT(inv_paths_exclusive, !(i2_valid && si_valid))
  `ALR_ASSERT(stat_fifo_room, (long_stat_valid || short_stat_valid) |-> stat_push_ready)
  `ALR_ASSERT(stat_sources_exclusive, !(long_stat_valid && short_stat_valid))
  `ALR_ASSERT_KNOWN(fwd_out_valid_known, fwd_out_valid_o)
  `ALR_ASSERT_KNOWN(inv_out_valid_known, inv_out_valid_o)
  `ALR_ASSERT_KNOWN(fwd_out_known, fwd_out_valid_o ? fwd_out_o : '0)
  `ALR_ASSERT_KNOWN(inv_out_known, inv_out_valid_o ? inv_out_o : '0)
  `ALR_COVER(cover_fwd_back_to_back, fwd_fire && !fwd_mid_block_q && fwd_flight_q != '0)
  `ALR_COVER(cover_inv_back_to_back, inv_fire && !inv_mid_block_q && inv_flight_q != '0)

endmodule
