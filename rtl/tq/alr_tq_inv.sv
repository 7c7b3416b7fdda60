// Dequantization and inverse transform of alr_tq. Blocks of 8x8 and up take
// the long path of scaling, two one-dimensional stages and two transpose
// buffers; 4x4 blocks take the short path. Every block needs a release from
// alr_md, given once its keep decision is made: a 4x4 block waits for it at
// the input, a larger one holds its first residual beat until it is in.
`include "alr_assert.svh"

module alr_tq_inv
  import alr_pkg::*;
  import alr_tq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic       cmd_valid_i,
    output logic       cmd_ready_o,
    input  tq_cmd_t    cmd_i,
    input  logic       in_valid_i,
    output logic       in_ready_o,
    input  coef_beat_t in_i,
    input  logic       in_last_i,
    input  logic       release_valid_i,
    output logic       release_ready_o,
    output logic       out_valid_o,
    output coef_beat_t out_o,
    output logic       out_last_o
);

  localparam int unsigned CmdW = $bits(tq_cmd_t);
  localparam int unsigned FlightW = 4;

  logic [1:0] unused_inv_cmd_count;
  logic unused_short_dequant_ready;
  logic unused_meta;
  logic [FlightW-1:0] release_count_q;
  logic long_mid_q;
  logic long_go;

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
      .push_valid_i(cmd_valid_i),
      .push_ready_o(cmd_ready_o),
      .push_data_i (cmd_i),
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
  assign in_ready_o = inv_head_valid && inv_path_ok && (inv_flight_q != '1)
      && (inv_short ? (release_count_q != '0) : inv_long_ready);
  assign inv_fire = in_valid_i && in_ready_o;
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
          - FlightW'(out_valid_o && out_last_o);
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
      .in_i       (in_i),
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
      .out_ready_i(long_go),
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
      .in_i       (in_i),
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
    out_valid_o = (i2_valid && long_go) || si_valid;
    out_o = i2_valid ? i2_data : si_data;
    out_last_o = i2_valid ? i2_meta.last : si_meta.last;
  end

  // Releases in hand. A 4x4 block takes its release when it enters, a larger
  // block when its first residual beat leaves.
  logic long_first;
  logic short_first;

  assign release_ready_o = (release_count_q != '1);
  assign long_first = i2_valid && long_go && !long_mid_q;
  assign short_first = inv_fire && inv_short;
  assign long_go = long_mid_q || (release_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_count_q <= '0;
      long_mid_q      <= 1'b0;
    end else if (clear_i) begin
      release_count_q <= '0;
      long_mid_q      <= 1'b0;
    end else begin
      release_count_q <= release_count_q + FlightW'(release_valid_i && release_ready_o)
          - FlightW'(long_first || short_first);
      if (i2_valid && long_go) begin
        long_mid_q <= !i2_meta.last;
      end
    end
  end


  assign unused_meta = ^{i2_meta, si_meta, inv_head.comp, inv_head.qp[7]};

  // A soft reset may withdraw a pending request
  logic active;
  assign active = rst_ni && !clear_i;

  `ALR_ASSERT_HANDSHAKE(inv_cmd_hs, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, active)
  `ALR_ASSERT_HANDSHAKE(inv_in_hs, in_valid_i, in_ready_o, {in_i, in_last_i}, clk_i, active)
  `ALR_ASSERT_HANDSHAKE(inv_release_hs, release_valid_i, release_ready_o, 1'b0, clk_i, active)
  `ALR_ASSERT(inv_last_matches_size, inv_fire |-> in_last_i == inv_block_last)
  `ALR_ASSERT(
      inv_cmd_legal,
      cmd_valid_i |-> cmd_i.log2_size inside {[3'd2 : 3'd5]} && (!cmd_i.dst || cmd_i.log2_size == 3'd2) && cmd_i.bit_depth inside {4'd8, 4'd10} && cmd_i.qp >= 0 && cmd_i.qp <= 8'sd63)
  `ALR_ASSERT(inv_paths_exclusive, !(i2_valid && si_valid))
  `ALR_ASSERT(inv_release_first, long_first || short_first |-> release_count_q != '0)
  `ALR_ASSERT(inv_release_one_use, !(long_first && short_first))
  `ALR_ASSERT_KNOWN(inv_out_valid_known, out_valid_o)
  `ALR_ASSERT_KNOWN(inv_out_known, out_valid_o ? out_o : '0)
  `ALR_COVER(cover_inv_back_to_back, inv_fire && !inv_mid_block_q && inv_flight_q != '0)
  `ALR_COVER(cover_inv_release_wait, i2_valid && !long_go)

endmodule
