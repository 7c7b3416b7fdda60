// Routes the results of alr_fme and the intra prediction engine. Each command
// leaves a record here when it is accepted; prediction beats are placed into
// the working store by the record at the head, and alr_fme's per-command
// result retires the record and goes to the skip check or the sequencer.
`include "alr_assert.svh"

module alr_md_pred
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Records of accepted commands
    input  logic       fme_push_i,
    input  fme_op_e    fme_op_i,
    input  blk_place_t fme_place_i,
    output logic       fme_room_o,
    input  logic       ip_push_i,
    input  logic       ip_satd_only_i,
    input  blk_place_t ip_place_i,
    output logic       idle_o,

    // Engine results
    input logic       fme_pred_valid_i,
    input pred_beat_t fme_pred_i,
    input logic       fme_pred_last_i,
    input logic       fme_stat_valid_i,
    input fme_stat_t  fme_stat_i,
    input logic       ipred_beat_valid_i,
    input pred_beat_t ipred_beat_i,
    input logic       ipred_beat_last_i,

    // SATD results and prediction results of alr_fme
    output logic      satd_valid_o,
    output logic      pred_stat_valid_o,
    output fme_stat_t stat_o,

    // Candidate beats, which only go to the SATD
    output logic cand_beat_valid_o,

    // Store writes
    output logic             wr_valid_o,
    output blk_place_t       wr_place_o,
    output logic       [4:0] wr_beat_o,
    output coef_beat_t       wr_data_o
);

  localparam int unsigned RecDepth = 8;

  typedef struct packed {
    fme_op_e    op;
    blk_place_t place;
  } fme_rec_t;

  // FME records
  fme_rec_t       fme_head;
  logic           fme_head_valid;
  logic     [3:0] fme_count;

  alr_fifo #(
      .Width($bits(fme_rec_t)),
      .Depth(RecDepth)
  ) u_fme_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(fme_push_i),
      .push_ready_o(fme_room_o),
      .push_data_i ({fme_op_i, fme_place_i}),
      .pop_valid_o (fme_head_valid),
      .pop_ready_i (fme_stat_valid_i),
      .pop_data_o  (fme_head),
      .count_o     (fme_count)
  );

  // Intra records
  blk_place_t       ip_head;
  logic             ip_head_satd;
  logic             ip_head_valid;
  logic       [3:0] ip_count;
  logic       [2:0] ip_wait_count;
  logic             ip_room;

  alr_fifo #(
      .Width($bits(blk_place_t) + 1),
      .Depth(RecDepth)
  ) u_ip_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(ip_push_i),
      .push_ready_o(ip_room),
      .push_data_i ({ip_satd_only_i, ip_place_i}),
      .pop_valid_o (ip_head_valid),
      .pop_ready_i (ipred_beat_valid_i && ipred_beat_last_i),
      .pop_data_o  ({ip_head_satd, ip_head}),
      .count_o     (ip_count)
  );

  // Beat position inside the current block; chroma prediction is Cb then Cr
  logic       [4:0] fme_beat_q;
  logic             fme_cr_q;
  logic       [4:0] ip_beat_q;
  blk_place_t       fme_place;
  logic       [4:0] fme_comp_beats;

  always_comb begin
    fme_place = fme_head.place;
    if (fme_head.op == FmeOpPredChroma) begin
      fme_place.comp = fme_cr_q ? CompCr : CompCb;
      fme_place.x = fme_head.place.x >> 1;
      fme_place.y = fme_head.place.y >> 1;
      fme_place.log2_w = fme_head.place.log2_w - 3'd1;
      fme_place.h = fme_head.place.h >> 1;
    end
  end

  // A chroma block of an AMP PU (8x6, for example) ends in a part-filled beat
  assign fme_comp_beats = 5'((((12'(1) << fme_place.log2_w) * 12'(fme_place.h)) + 12'd31) >> 5);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fme_beat_q <= '0;
      fme_cr_q   <= 1'b0;
      ip_beat_q  <= '0;
    end else if (clear_i) begin
      fme_beat_q <= '0;
      fme_cr_q   <= 1'b0;
      ip_beat_q  <= '0;
    end else begin
      if (fme_pred_valid_i) begin
        if (fme_pred_last_i) begin
          fme_beat_q <= '0;
          fme_cr_q   <= 1'b0;
        end else if (fme_head.op == FmeOpPredChroma && !fme_cr_q &&
                     fme_beat_q + 5'd1 == fme_comp_beats) begin
          fme_beat_q <= '0;
          fme_cr_q   <= 1'b1;
        end else begin
          fme_beat_q <= fme_beat_q + 5'd1;
        end
      end
      if (ipred_beat_valid_i) begin
        ip_beat_q <= ipred_beat_last_i ? '0 : ip_beat_q + 5'd1;
      end
    end
  end

  // Store write port: FME beats go first, and an intra beat that meets one
  // waits in a small buffer, because neither engine can be stalled
  typedef struct packed {
    blk_place_t place;
    logic [4:0] beat;
    pred_beat_t data;
  } ip_write_t;

  localparam int unsigned IpWriteDepth = 4;

  logic      ip_wr;
  ip_write_t ip_wr_data;
  logic      ip_wait_valid;
  ip_write_t ip_wait;
  logic      ip_wait_room;
  logic      ip_bypass;
  logic      ip_drain;

  assign ip_wr = ipred_beat_valid_i && !ip_head_satd;
  assign ip_wr_data = '{place: ip_head, beat: ip_beat_q, data: ipred_beat_i};
  assign ip_bypass = ip_wr && !ip_wait_valid && !fme_pred_valid_i;
  assign ip_drain = ip_wait_valid && !fme_pred_valid_i;

  alr_fifo #(
      .Width($bits(ip_write_t)),
      .Depth(IpWriteDepth)
  ) u_ip_wait (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(ip_wr && !ip_bypass),
      .push_ready_o(ip_wait_room),
      .push_data_i (ip_wr_data),
      .pop_valid_o (ip_wait_valid),
      .pop_ready_i (ip_drain),
      .pop_data_o  (ip_wait),
      .count_o     (ip_wait_count)
  );

  always_comb begin
    wr_valid_o = fme_pred_valid_i || ip_bypass || ip_drain;
    wr_place_o = fme_pred_valid_i ? fme_place : ip_drain ? ip_wait.place : ip_head;
    wr_beat_o  = fme_pred_valid_i ? fme_beat_q : ip_drain ? ip_wait.beat : ip_beat_q;
    for (int i = 0; i < CtuSize; i++) begin
      if (fme_pred_valid_i) begin
        wr_data_o[i] = CoefW'(fme_pred_i[i]);
      end else if (ip_drain) begin
        wr_data_o[i] = CoefW'(ip_wait.data[i]);
      end else begin
        wr_data_o[i] = CoefW'(ipred_beat_i[i]);
      end
    end
  end

  assign cand_beat_valid_o = ipred_beat_valid_i && ip_head_satd;
  assign satd_valid_o = fme_stat_valid_i && (fme_head.op == FmeOpSatdLuma);
  assign pred_stat_valid_o = fme_stat_valid_i && (fme_head.op != FmeOpSatdLuma);
  assign stat_o = fme_stat_i;
  assign idle_o = !fme_head_valid && !ip_head_valid && !ip_wait_valid;

  logic unused_counts;
  assign unused_counts = ^{fme_count, ip_count, ip_room, ip_wait_count};

  `ALR_ASSERT(pred_ip_wait_room, ip_wr && !ip_bypass |-> ip_wait_room)
  `ALR_ASSERT(pred_fme_expected, (fme_pred_valid_i || fme_stat_valid_i) |-> fme_head_valid)
  `ALR_ASSERT(pred_ip_expected, ipred_beat_valid_i |-> ip_head_valid)
  `ALR_ASSERT(pred_ip_room, ip_push_i |-> ip_room)

endmodule
