// Transform pass of alr_md. A job names one TU whose prediction already sits
// in the working store: the residual is streamed to the forward path, the
// SSE of the residual is kept, and the statistics go back to the sequencer.
// Final jobs also store their levels, pass the bin guard, run the inverse
// path and add the residual back into the store. Final jobs reserve room in
// the level FIFO before they start, because alr_tq's outputs cannot be
// stalled.
`include "alr_assert.svh"

module alr_md_tu
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       clear_i,
    input logic [3:0] bit_depth_i,

    input  logic    job_valid_i,
    output logic    job_ready_o,
    input  tu_job_t job_i,
    output logic    idle_o,
    output logic    gen_idle_o,

    // Working store gather, with the beat of the next cycle
    output blk_place_t    tu_next_place_o,
    output logic [4:0]    tu_next_beat_o,
    output blk_place_t    tu_place_o,
    output logic [4:0]    tu_beat_o,
    input  pred_beat_t    tu_src_i,
    input  pred_beat_t    tu_pred_i,

    // Transform engine
    output logic        tqf_cmd_valid_o,
    input  logic        tqf_cmd_ready_i,
    output tq_cmd_t     tqf_cmd_o,
    output logic        tqf_in_valid_o,
    input  logic        tqf_in_ready_i,
    output resid_beat_t tqf_in_o,
    output logic        tqf_in_last_o,
    input  logic        tqf_out_valid_i,
    input  coef_beat_t  tqf_out_i,
    input  logic        tqf_out_last_i,
    input  logic        tqf_stat_valid_i,
    input  tq_stat_t    tqf_stat_i,
    output logic        tqi_cmd_valid_o,
    input  logic        tqi_cmd_ready_i,
    output tq_cmd_t     tqi_cmd_o,
    output logic        tqi_in_valid_o,
    input  logic        tqi_in_ready_i,
    output coef_beat_t  tqi_in_o,
    output logic        tqi_in_last_o,
    input  logic        tqi_out_valid_i,
    input  coef_beat_t  tqi_out_i,
    input  logic        tqi_out_last_i,

    // Level store
    output logic       coef_start_o,
    output blk_place_t coef_place_o,
    output logic       coef_valid_o,
    output coef_beat_t coef_beat_o,
    output logic       coef_last_o,
    output scan_e      coef_scan_o,

    // Bin guard
    output logic           guard_valid_o,
    output logic     [2:0] guard_log2_o,
    output tq_stat_t       guard_stat_o,
    input  logic           keep_valid_i,
    input  logic           keep_i,

    // Results to the sequencer
    output logic            stat_valid_o,
    output tu_job_t         stat_job_o,
    output tq_stat_t        stat_o,
    output logic     [31:0] stat_sse_o,
    output logic            done_valid_o,
    output logic     [ 3:0] done_tag_o,
    output logic            done_keep_o,

    // Reconstruction writes
    output logic             rw_valid_o,
    output blk_place_t       rw_place_o,
    output logic       [4:0] rw_beat_o,
    output coef_beat_t       rw_data_o
);

  localparam int unsigned JobDepth = 8;
  localparam int unsigned LevelDepth = 16;

  function automatic logic [5:0] num_beats(input logic [2:0] log2_w);
    return (log2_w <= 3'd3) ? ((log2_w == 3'd3) ? 6'd2 : 6'd1) : 6'(1 << (2 * log2_w - 3'd5));
  endfunction

  // The command takes only the transform fields of a job
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tq_cmd_t make_cmd(input tu_job_t job, input logic [3:0] bit_depth);
    tq_cmd_t cmd;
    cmd.log2_size = job.place.log2_w;
    cmd.dst = job.dst;
    cmd.comp = job.place.comp;
    cmd.qp = job.qp;
    cmd.bit_depth = bit_depth;
    cmd.intra = job.intra;
    return cmd;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // FIFO status not used by the control
  logic              sse_fifo_push_ready;
  logic              sse_fifo_pop_valid;
  logic        [3:0] sse_fifo_count;
  logic        [3:0] fwd_fifo_count;
  logic        [4:0] level_fifo_count;
  logic              inv_cmd_fifo_push_ready;
  logic        [3:0] inv_cmd_fifo_count;
  logic              inv_fifo_push_ready;
  logic        [3:0] inv_fifo_count;
  logic              keep_fifo_push_ready;
  logic        [3:0] keep_fifo_count;

  // Beat generator
  logic              gen_active_q;
  logic              cmd_sent_q;
  tu_job_t           gen_job_q;
  logic        [5:0] gen_beat_q;
  logic              fwd_room;
  logic        [5:0] level_reserved_q;
  logic        [3:0] final_inflight_q;
  logic        [5:0] job_beats;
  logic              level_fits;
  logic              in_fire;
  logic              in_last;
  logic        [4:0] prod_beat_q;
  logic              prod_done_q;
  logic              prod_last;
  logic              produce;
  logic              resid_room;
  logic              resid_valid;
  logic              resid_last;
  resid_beat_t       resid_head;
  logic        [1:0] resid_count;

  // Final jobs reserve their level beats in the level FIFO before they start.
  // A block larger than the FIFO starts only when nothing else is reserved,
  // which relies on the inverse path draining at the forward rate.
  assign job_beats = num_beats(job_i.place.log2_w);
  assign level_fits = (level_reserved_q == '0) || (level_reserved_q + job_beats <= 6'(LevelDepth));
  assign job_ready_o = !gen_active_q && fwd_room &&
      !(job_i.final_pass && (!level_fits || final_inflight_q == 4'(JobDepth)));
  assign in_fire = tqf_in_valid_o && tqf_in_ready_i;
  assign in_last = (gen_beat_q == num_beats(gen_job_q.place.log2_w) - 6'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_active_q <= 1'b0;
      cmd_sent_q <= 1'b0;
      gen_job_q <= '0;
      gen_beat_q <= '0;
    end else if (clear_i) begin
      gen_active_q <= 1'b0;
      cmd_sent_q   <= 1'b0;
      gen_beat_q   <= '0;
    end else begin
      if (job_valid_i && job_ready_o) begin
        gen_active_q <= 1'b1;
        cmd_sent_q <= 1'b0;
        gen_job_q <= job_i;
        gen_beat_q <= '0;
      end else begin
        if (tqf_cmd_valid_o && tqf_cmd_ready_i) begin
          cmd_sent_q <= 1'b1;
        end
        if (in_fire) begin
          gen_beat_q <= gen_beat_q + 6'd1;
          if (in_last) begin
            gen_active_q <= 1'b0;
          end
        end
      end
    end
  end

  assign gen_idle_o = !gen_active_q;
  assign tqf_cmd_valid_o = gen_active_q && !cmd_sent_q;
  assign tqf_cmd_o = make_cmd(gen_job_q, bit_depth_i);
  assign tqf_in_valid_o = gen_active_q && cmd_sent_q && resid_valid;
  assign tqf_in_o = resid_head;
  assign tqf_in_last_o = in_last;

  // Residual beats are gathered into a two-entry queue ahead of alr_tq, so
  // that the store's row and lane selects end in a register. The gather
  // runs from the cycle after the job is taken, and the queue refills in
  // the cycle its head leaves, so beats leave in the same cycles as when
  // they were gathered at the port.
  assign prod_last = ({1'b0, prod_beat_q} == num_beats(gen_job_q.place.log2_w) - 6'd1);
  assign produce = gen_active_q && !prod_done_q && resid_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_beat_q <= '0;
      prod_done_q <= 1'b0;
    end else if (clear_i || (job_valid_i && job_ready_o)) begin
      prod_beat_q <= '0;
      prod_done_q <= 1'b0;
    end else if (produce) begin
      prod_beat_q <= prod_last ? prod_beat_q : prod_beat_q + 5'd1;
      prod_done_q <= prod_last;
    end
  end

  assign tu_place_o = gen_job_q.place;
  assign tu_beat_o  = prod_beat_q;

  // The store reads its source banks a cycle ahead, so it gets the beat to
  // be gathered next
  always_comb begin
    tu_next_place_o = gen_job_q.place;
    tu_next_beat_o  = prod_beat_q;
    if (clear_i) begin
      tu_next_beat_o = '0;
    end else if (job_valid_i && job_ready_o) begin
      tu_next_place_o = job_i.place;
      tu_next_beat_o  = '0;
    end else if (produce && !prod_last) begin
      tu_next_beat_o = prod_beat_q + 5'd1;
    end
  end

  resid_beat_t resid_gather;

  always_comb begin
    for (int i = 0; i < CtuSize; i++) begin
      resid_gather[i] = ResidW'($signed({1'b0, tu_src_i[i]}) - $signed({1'b0, tu_pred_i[i]}));
    end
  end

  alr_fifo #(
      .Width($bits(resid_beat_t) + 1),
      .Depth(2)
  ) u_resid_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(produce),
      .push_ready_o(resid_room),
      .push_data_i ({prod_last, resid_gather}),
      .pop_valid_o (resid_valid),
      .pop_ready_i (in_fire),
      .pop_data_o  ({resid_last, resid_head}),
      .count_o     (resid_count)
  );

  // Residual energy, two stages behind the beats
  resid_beat_t        sse_lanes_q;
  logic               sse_valid_q;
  logic               sse_last_q;
  logic        [31:0] sse_acc_q;
  logic        [31:0] sse_beat;
  logic               sse_push;
  logic        [31:0] sse_head;

  always_comb begin
    sse_beat = '0;
    for (int i = 0; i < CtuSize; i++) begin
      logic signed [ResidW-1:0] lane;
      lane = $signed(sse_lanes_q[i]);
      sse_beat = sse_beat + 32'(lane * lane);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sse_valid_q <= 1'b0;
      sse_last_q  <= 1'b0;
      sse_acc_q   <= '0;
    end else if (clear_i) begin
      sse_valid_q <= 1'b0;
      sse_last_q  <= 1'b0;
      sse_acc_q   <= '0;
    end else begin
      sse_valid_q <= in_fire;
      sse_last_q  <= in_fire && in_last;
      if (sse_valid_q) begin
        sse_acc_q <= sse_last_q ? '0 : sse_acc_q + sse_beat;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      sse_lanes_q <= tqf_in_o;
    end
  end

  assign sse_push = sse_valid_q && sse_last_q;

  alr_fifo #(
      .Width(32),
      .Depth(JobDepth)
  ) u_sse_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(sse_push),
      .push_ready_o(sse_fifo_push_ready),
      .push_data_i (sse_acc_q + sse_beat),
      .pop_valid_o (sse_fifo_pop_valid),
      .pop_ready_i (tqf_stat_valid_i),
      .pop_data_o  (sse_head),
      .count_o     (sse_fifo_count)
  );

  // Jobs in the forward path, retired by their statistics
  tu_job_t fwd_head;
  logic    fwd_head_valid;
  logic    cmd_fire;

  assign cmd_fire = tqf_cmd_valid_o && tqf_cmd_ready_i;

  alr_fifo #(
      .Width($bits(tu_job_t)),
      .Depth(JobDepth)
  ) u_fwd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(cmd_fire),
      .push_ready_o(fwd_room),
      .push_data_i (gen_job_q),
      .pop_valid_o (fwd_head_valid),
      .pop_ready_i (tqf_stat_valid_i),
      .pop_data_o  (fwd_head),
      .count_o     (fwd_fifo_count)
  );

  // Jobs in the forward path, retired by their last level beat. Levels of
  // the next block can leave before the statistics of the previous one, so
  // the level side keeps its own copy of the job order.
  blk_place_t       out_place;
  scan_e            out_scan;
  logic             out_final;
  logic             out_head_valid;
  logic             out_fifo_push_ready;
  logic       [3:0] out_fifo_count;

  alr_fifo #(
      .Width($bits(blk_place_t) + $bits(scan_e) + 1),
      .Depth(JobDepth)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(cmd_fire),
      .push_ready_o(out_fifo_push_ready),
      .push_data_i ({gen_job_q.final_pass, gen_job_q.scan, gen_job_q.place}),
      .pop_valid_o (out_head_valid),
      .pop_ready_i (tqf_out_valid_i && tqf_out_last_i),
      .pop_data_o  ({out_final, out_scan, out_place}),
      .count_o     (out_fifo_count)
  );

  assign stat_valid_o = tqf_stat_valid_i;
  assign stat_job_o = fwd_head;
  assign stat_o = tqf_stat_i;
  assign stat_sse_o = sse_head;
  assign guard_valid_o = tqf_stat_valid_i && fwd_head.final_pass;
  assign guard_log2_o = fwd_head.place.log2_w;
  assign guard_stat_o = tqf_stat_i;

  // Levels of final jobs: to the level store and towards the inverse path
  logic [              5:0] out_beat_q;
  logic                     level_push;
  logic                     level_room;
  logic                     level_valid;
  logic [CtuSize*CoefW+1:0] level_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_beat_q <= '0;
    end else if (clear_i) begin
      out_beat_q <= '0;
    end else if (tqf_out_valid_i) begin
      out_beat_q <= tqf_out_last_i ? '0 : out_beat_q + 6'd1;
    end
  end

  assign coef_start_o = tqf_out_valid_i && out_final && (out_beat_q == '0);
  assign coef_place_o = out_place;
  assign coef_valid_o = tqf_out_valid_i && out_final;
  assign coef_beat_o  = tqf_out_i;
  assign coef_last_o  = tqf_out_last_i;
  assign coef_scan_o  = out_scan;
  // A level beat goes straight to the inverse path when nothing is queued
  // and the inverse takes it at once; otherwise it waits in the FIFO.
  // A 4x4 block is held until its keep decision is in, because the short
  // path returns the residual before the statistics have passed the guard.
  // Larger blocks go at once and rely on the long path taking longer than
  // the statistics and the guard together.
  logic              level_new;
  logic              level_new_short;
  logic        [3:0] inv_ahead_q;
  logic              level_bypass;
  logic signed [4:0] keep_lead_q;
  logic              keep_known;
  logic              head_short;
  logic              inv_gate;
  logic              inv_in_first_q;
  logic              inv_in_fire;

  assign level_new = tqf_out_valid_i && out_final;
  assign level_new_short = (out_place.log2_w == 3'd2);
  assign keep_known = (keep_lead_q > 5'sd0);
  assign head_short = level_valid ? level_head[CtuSize*CoefW+1] : level_new_short;
  assign inv_gate = !head_short || keep_known;
  assign level_bypass = level_new && !level_valid && (inv_ahead_q != '0) && tqi_in_ready_i &&
      inv_gate;
  assign level_push = level_new && !level_bypass;

  alr_fifo_ram #(
      .Width(CtuSize * CoefW + 2),
      .Depth(LevelDepth)
  ) u_level_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(level_push),
      .push_ready_o(level_room),
      .push_data_i ({level_new_short, tqf_out_last_i, tqf_out_i}),
      .pop_valid_o (level_valid),
      .pop_ready_i (level_valid && tqi_in_valid_o && tqi_in_ready_i),
      .pop_data_o  (level_head),
      .count_o     (level_fifo_count)
  );

  // Inverse commands follow the final jobs in order
  tu_job_t inv_cmd_head;
  logic    inv_cmd_valid;
  logic    inv_cmd_fire;

  alr_fifo #(
      .Width($bits(tu_job_t)),
      .Depth(JobDepth)
  ) u_inv_cmd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(cmd_fire && gen_job_q.final_pass),
      .push_ready_o(inv_cmd_fifo_push_ready),
      .push_data_i (gen_job_q),
      .pop_valid_o (inv_cmd_valid),
      .pop_ready_i (tqi_cmd_ready_i),
      .pop_data_o  (inv_cmd_head),
      .count_o     (inv_cmd_fifo_count)
  );

  // Inverse beat register
  // Every inverse beat is registered here before the store adds it, because
  // alr_tq's row valid and the store's add and clip were too long for the
  // clock as one path. alr_tq never stalls these beats, so no ready is needed.
  logic       inv_out_valid_q;
  coef_beat_t inv_out_q;
  logic       inv_out_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_out_valid_q <= 1'b0;
    end else begin
      inv_out_valid_q <= tqi_out_valid_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tqi_out_valid_i) begin
      inv_out_q <= tqi_out_i;
      inv_out_last_q <= tqi_out_last_i;
    end
  end

  assign tqi_cmd_valid_o = inv_cmd_valid;
  assign tqi_cmd_o = make_cmd(inv_cmd_head, bit_depth_i);
  assign inv_cmd_fire = tqi_cmd_valid_o && tqi_cmd_ready_i;
  assign tqi_in_valid_o = (level_valid || level_new) && (inv_ahead_q != '0) && inv_gate;
  assign inv_in_fire = tqi_in_valid_o && tqi_in_ready_i;
  assign tqi_in_o = level_valid ? level_head[CtuSize*CoefW-1:0] : tqf_out_i;
  assign tqi_in_last_o = level_valid ? level_head[CtuSize*CoefW] : tqf_out_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_ahead_q <= '0;
      level_reserved_q <= '0;
      final_inflight_q <= '0;
      keep_lead_q <= '0;
      inv_in_first_q <= 1'b1;
    end else if (clear_i) begin
      inv_ahead_q <= '0;
      level_reserved_q <= '0;
      final_inflight_q <= '0;
      keep_lead_q <= '0;
      inv_in_first_q <= 1'b1;
    end else begin
      // Keep decisions in hand, less the blocks that entered the inverse path
      keep_lead_q <= keep_lead_q + 5'(keep_valid_i) - 5'(inv_in_fire && inv_in_first_q);
      if (inv_in_fire) begin
        inv_in_first_q <= tqi_in_last_o;
      end
      final_inflight_q <= final_inflight_q +
          4'(job_valid_i && job_ready_o && job_i.final_pass) -
          4'(inv_out_valid_q && inv_out_last_q);
      inv_ahead_q <= inv_ahead_q + 4'(inv_cmd_fire) -
          4'(tqi_in_valid_o && tqi_in_ready_i && tqi_in_last_o);
      level_reserved_q <= level_reserved_q +
          ((job_valid_i && job_ready_o && job_i.final_pass) ? job_beats : 6'd0) -
          6'(tqi_in_valid_o && tqi_in_ready_i);
    end
  end

  // Inverse results: keep decision and placement per job
  tu_job_t inv_head;
  logic    inv_head_valid;
  logic    keep_head;
  logic    keep_head_valid;
  logic [5:0] inv_beat_q;

  alr_fifo #(
      .Width($bits(tu_job_t)),
      .Depth(JobDepth)
  ) u_inv_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(inv_cmd_fire),
      .push_ready_o(inv_fifo_push_ready),
      .push_data_i (inv_cmd_head),
      .pop_valid_o (inv_head_valid),
      .pop_ready_i (inv_out_valid_q && inv_out_last_q),
      .pop_data_o  (inv_head),
      .count_o     (inv_fifo_count)
  );

  alr_fifo #(
      .Width(1),
      .Depth(JobDepth)
  ) u_keep_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(keep_valid_i),
      .push_ready_o(keep_fifo_push_ready),
      .push_data_i (keep_i),
      .pop_valid_o (keep_head_valid),
      .pop_ready_i (inv_out_valid_q && inv_out_last_q),
      .pop_data_o  (keep_head),
      .count_o     (keep_fifo_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_beat_q <= '0;
    end else if (clear_i) begin
      inv_beat_q <= '0;
    end else if (inv_out_valid_q) begin
      inv_beat_q <= inv_out_last_q ? '0 : inv_beat_q + 6'd1;
    end
  end

  // A TU that the guard strips keeps its prediction in the store
  assign rw_valid_o = inv_out_valid_q && keep_head;
  assign rw_place_o = inv_head.place;
  assign rw_beat_o = inv_beat_q[4:0];
  assign rw_data_o = inv_out_q;
  assign done_valid_o = inv_out_valid_q && inv_out_last_q;
  assign done_tag_o = inv_head.tag;
  assign done_keep_o = keep_head;

  assign idle_o = !gen_active_q && !fwd_head_valid && !inv_head_valid && !inv_cmd_valid &&
      (level_reserved_q == '0);

  logic unused_status;
  assign unused_status = (^resid_count) ^ (^inv_head) ^ (^sse_fifo_pop_valid) ^ (^sse_fifo_count) ^ (^fwd_fifo_count) ^ (^level_fifo_count) ^ (^inv_cmd_fifo_count) ^ (^inv_fifo_count) ^ (^keep_fifo_count) ^ (^out_fifo_count);

  `ALR_ASSERT(tu_sse_room, sse_push |-> sse_fifo_push_ready)
  `ALR_ASSERT(tu_inv_cmd_room, cmd_fire && gen_job_q.final_pass |-> inv_cmd_fifo_push_ready)
  `ALR_ASSERT(tu_inv_room, inv_cmd_fire |-> inv_fifo_push_ready)
  `ALR_ASSERT(tu_out_room, cmd_fire |-> out_fifo_push_ready)
  `ALR_ASSERT(tu_keep_room, keep_valid_i |-> keep_fifo_push_ready)
  // Handshakes restart after a soft reset, which drops any offer in flight
  `ALR_ASSERT(tu_fwd_cmd_hold,
              tqf_cmd_valid_o && !tqf_cmd_ready_i && !clear_i |=> tqf_cmd_valid_o || clear_i)
  `ALR_ASSERT(tu_fwd_cmd_stable, tqf_cmd_valid_o && !tqf_cmd_ready_i && !clear_i |=> $stable
                                 (tqf_cmd_o) || clear_i)
  `ALR_ASSERT(tu_fwd_in_hold,
              tqf_in_valid_o && !tqf_in_ready_i && !clear_i |=> tqf_in_valid_o || clear_i)
  `ALR_ASSERT(tu_fwd_in_stable, tqf_in_valid_o && !tqf_in_ready_i && !clear_i |=> $stable(tqf_in_o)
                                || clear_i)
  `ALR_ASSERT(tu_inv_cmd_hold,
              tqi_cmd_valid_o && !tqi_cmd_ready_i && !clear_i |=> tqi_cmd_valid_o || clear_i)
  `ALR_ASSERT(tu_inv_cmd_stable, tqi_cmd_valid_o && !tqi_cmd_ready_i && !clear_i |=> $stable
                                 (tqi_cmd_o) || clear_i)
  `ALR_ASSERT(tu_inv_in_hold,
              tqi_in_valid_o && !tqi_in_ready_i && !clear_i |=> tqi_in_valid_o || clear_i)
  `ALR_ASSERT(tu_inv_in_stable, tqi_in_valid_o && !tqi_in_ready_i && !clear_i |=> $stable(tqi_in_o)
                                || clear_i)
  `ALR_ASSERT(tu_resid_last_matches, in_fire |-> resid_last == in_last)
  // A beat is always gathered by the time the previous one leaves
  `ALR_ASSERT(tu_resid_ahead, gen_active_q && cmd_sent_q |-> resid_valid)
  `ALR_ASSERT(tu_stat_expected, tqf_stat_valid_i |-> fwd_head_valid)
  `ALR_ASSERT(tu_levels_fit, level_push |-> level_room)
  `ALR_ASSERT(tu_short_after_keep, inv_in_fire && head_short |-> keep_known)
  `ALR_ASSERT(tu_keep_before_residual, inv_out_valid_q |-> inv_head_valid && keep_head_valid)
  `ALR_ASSERT(tu_out_expected, tqf_out_valid_i |-> out_head_valid)

endmodule
