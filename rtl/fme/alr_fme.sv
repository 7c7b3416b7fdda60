// Interpolation and SATD engine of S2. Commands from alr_md are turned into
// ring B reads of four rows by 24 samples; the returned segments are queued,
// filtered horizontally and vertically sixteen columns at a time, and then
// either packed into prediction beats or paired with the source for the SATD
// cores. A refinement command is costed as nine SATD points. Every command
// ends with one fme_stat_t, in command order.
`include "alr_assert.svh"

module alr_fme
  import alr_pkg::*;
  import alr_fme_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                clear_i,
    input alr_pkg::frame_cfg_t cfg_i,
    input alr_pkg::ctu_info_t  info_s2_i,
    input alr_pkg::ctu_token_t token_i,

    // Commands from alr_md
    input  logic                 cmd_valid_i,
    output logic                 cmd_ready_o,
    input  alr_pkg::fme_cmd_t    cmd_i,
    output logic                 pred_valid_o,
    output alr_pkg::pred_beat_t  pred_o,
    output logic                 pred_last_o,
    output logic                 refine_valid_o,
    output alr_pkg::fme_refine_t refine_o,
    output logic                 stat_valid_o,
    output alr_pkg::fme_stat_t   stat_o,

    // Search ring B
    output logic                ringb_rd_valid_o,
    output alr_pkg::ringb_rd_t  ringb_rd_o,
    input  logic                ringb_data_valid_i,
    input  alr_pkg::ringb_seg_t ringb_data_i,

    // Source of the CTU in S2
    output logic              src_rd_valid_o,
    output alr_pkg::src_rd_t  src_rd_o,
    input  logic              src_data_valid_i,
    input  alr_pkg::pix_row_t src_data_i
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueW = $bits(ringb_seg_t) + $bits(seg_tag_t);

  // Bit depth comes with each command
  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  // Source copy
  logic src_ready;
  logic src_block_rd;
  logic [4:0] src_row;
  logic [5:0] src_col;
  logic [7:0][StripW-1:0][PixW-1:0] src_block;

  alr_fme_src u_src (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .token_i         (token_i),
      .ready_o         (src_ready),
      .src_rd_valid_o  (src_rd_valid_o),
      .src_rd_o        (src_rd_o),
      .src_data_valid_i(src_data_valid_i),
      .src_data_i      (src_data_i),
      .rd_i            (src_block_rd),
      .row_i           (src_row),
      .col_i           (src_col),
      .block_o         (src_block)
  );

  // Requests
  logic credit;
  logic slot_valid;
  seg_tag_t slot_tag;
  logic [1:0] inflight;
  logic [$clog2(QueueDepth+1)-1:0] queue_count;

  assign credit = (32'(queue_count) + 32'(inflight)) < QueueDepth;

  alr_fme_issue u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .info_i          (info_s2_i),
      .token_i         (token_i),
      .src_ready_i     (src_ready),
      .cmd_valid_i     (cmd_valid_i),
      .cmd_ready_o     (cmd_ready_o),
      .cmd_i           (cmd_i),
      .credit_i        (credit),
      .stat_sent_i     (stat_valid_o),
      .ringb_rd_valid_o(ringb_rd_valid_o),
      .ringb_rd_o      (ringb_rd_o),
      .slot_valid_o    (slot_valid),
      .slot_tag_o      (slot_tag),
      .inflight_o      (inflight)
  );

  // Returned segments wait here, because the ring has no backpressure
  logic queue_push_ready;
  logic queue_valid;
  logic queue_ready;
  logic [QueueW-1:0] queue_data;
  ringb_seg_t seg;
  seg_tag_t seg_tag;

  alr_fifo #(
      .Width(QueueW),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(slot_valid),
      .push_ready_o(queue_push_ready),
      .push_data_i ({ringb_data_i, slot_tag}),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_ready),
      .pop_data_o  (queue_data),
      .count_o     (queue_count)
  );

  assign {seg, seg_tag} = queue_data;

  // Filters
  logic rows_valid;
  logic rows_ready;
  logic rows_real;
  group_pix_t rows;
  seg_tag_t rows_tag;

  alr_fme_filter u_filter (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (queue_valid),
      .in_ready_o (queue_ready),
      .in_i       (seg),
      .in_tag_i   (seg_tag),
      .out_valid_o(rows_valid),
      .out_ready_i(rows_ready),
      .out_rows_o (rows_real),
      .out_o      (rows),
      .out_tag_o  (rows_tag)
  );

  // Beats, SATD and results
  alr_fme_out u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .in_valid_i    (rows_valid),
      .in_ready_o    (rows_ready),
      .in_rows_i     (rows_real),
      .in_i          (rows),
      .in_tag_i      (rows_tag),
      .src_rd_o      (src_block_rd),
      .src_row_o     (src_row),
      .src_col_o     (src_col),
      .src_block_i   (src_block),
      .pred_valid_o  (pred_valid_o),
      .pred_o        (pred_o),
      .pred_last_o   (pred_last_o),
      .refine_valid_o(refine_valid_o),
      .refine_o      (refine_o),
      .stat_valid_o  (stat_valid_o),
      .stat_o        (stat_o)
  );

  `ALR_ASSERT(fme_queue_room, slot_valid |-> queue_push_ready)
  // Data of requests made before a soft reset may still arrive and is dropped
  `ALR_ASSERT(fme_ring_data_expected,
              (slot_valid && slot_tag.kind != KindNull) |-> ringb_data_valid_i)
  `ALR_ASSERT_KNOWN(fme_pred_valid_known, pred_valid_o)
  `ALR_ASSERT_KNOWN(fme_stat_valid_known, stat_valid_o)
  `ALR_ASSERT_KNOWN(fme_refine_valid_known, refine_valid_o)
  `ALR_ASSERT_KNOWN(fme_pred_known, pred_valid_o ? pred_o : '0)
  `ALR_COVER(fme_cover_stall, rows_valid && !rows_ready)
  `ALR_COVER(fme_cover_queue_full, 32'(queue_count) == QueueDepth)

endmodule
