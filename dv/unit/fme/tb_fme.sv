// Unit testbench of alr_fme with behavioural ring B and source ports
`timescale 1ns / 1ps
`include "alr_assert.svh"

module tb_fme;
  import alr_pkg::*;

  localparam int CmdsPerPhase = 400;
  localparam int CmdsAfterClear = 100;
  localparam int TimeoutCycles = 200000;

  import "DPI-C" function void fme_model_init(
    input int seed,
    input int bit_depth
  );
  import "DPI-C" function void fme_model_ring(
    input  int comp,
    input  int x,
    input  int y,
    input  int win_x,
    input  int win_y,
    output int seg  [96]
  );
  import "DPI-C" function void fme_model_src_row(
    input  int row,
    output int pix[32]
  );
  import "DPI-C" function int fme_model_cmd(
    input int op,
    input int x,
    input int y,
    input int w,
    input int h,
    input int mvx,
    input int mvy,
    input int ctu_x,
    input int ctu_y,
    input int win_x,
    input int win_y,
    input int limited,
    input int limit,
    output int pred[2048],
    output int in_window,
    output int satd
  );

  import "DPI-C" function void fme_model_refine(
    input int x,
    input int y,
    input int w,
    input int h,
    input int mvx,
    input int mvy,
    input int quarter,
    input int ctu_x,
    input int ctu_y,
    input int win_x,
    input int win_y,
    input int limited,
    input int limit,
    output int in_window[9],
    output int satd[9]
  );

  import "DPI-C" function void fme_model_satd_core(
    input  int src  [64],
    input  int pred [64],
    input  int mode4,
    output int out  [ 5]
  );

  logic clk;
  logic rst_n;
  logic clear;
  frame_cfg_t cfg;
  ctu_info_t info;
  ctu_token_t token;
  logic cmd_valid, cmd_ready;
  fme_cmd_t cmd;
  logic pred_valid, pred_last, stat_valid, refine_valid;
  pred_beat_t  pred;
  fme_stat_t   stat;
  fme_refine_t refine;
  logic ringb_rd_valid, ringb_data_valid;
  ringb_rd_t  ringb_rd;
  ringb_seg_t ringb_data;
  logic src_rd_valid, src_data_valid;
  src_rd_t  src_rd;
  pix_row_t src_data;

  alr_fme dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .clear_i           (clear),
      .cfg_i             (cfg),
      .info_s2_i         (info),
      .token_i           (token),
      .cmd_valid_i       (cmd_valid),
      .cmd_ready_o       (cmd_ready),
      .cmd_i             (cmd),
      .pred_valid_o      (pred_valid),
      .pred_o            (pred),
      .pred_last_o       (pred_last),
      .refine_valid_o    (refine_valid),
      .refine_o          (refine),
      .stat_valid_o      (stat_valid),
      .stat_o            (stat),
      .ringb_rd_valid_o  (ringb_rd_valid),
      .ringb_rd_o        (ringb_rd),
      .ringb_data_valid_i(ringb_data_valid),
      .ringb_data_i      (ringb_data),
      .src_rd_valid_o    (src_rd_valid),
      .src_rd_o          (src_rd),
      .src_data_valid_i  (src_data_valid),
      .src_data_i        (src_data)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Ring B and source, data exactly two cycles after the request
  logic [1:0] ring_pipe_valid;
  ringb_rd_t [1:0] ring_pipe;
  logic [1:0] src_pipe_valid;
  src_rd_t [1:0] src_pipe;

  always @(posedge clk) begin
    ring_pipe_valid <= {ring_pipe_valid[0], rst_n && ringb_rd_valid};
    ring_pipe <= {ring_pipe[0], ringb_rd};
    src_pipe_valid <= {src_pipe_valid[0], rst_n && src_rd_valid};
    src_pipe <= {src_pipe[0], src_rd};
  end

  always_comb begin
    int seg[96];
    int row[32];
    ringb_data_valid = ring_pipe_valid[1];
    ringb_data = '0;
    if (ring_pipe_valid[1]) begin
      fme_model_ring(int'(ring_pipe[1].comp), int'(ring_pipe[1].x), int'(ring_pipe[1].y),
                     int'(info.win_x), int'(info.win_y), seg);
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 24; c++) ringb_data[r][c] = PixW'(seg[r*24+c]);
      end
    end
    src_data_valid = src_pipe_valid[1];
    src_data = '0;
    if (src_pipe_valid[1]) begin
      fme_model_src_row(int'(src_pipe[1].row), row);
      for (int c = 0; c < 32; c++) src_data[c] = PixW'(row[c]);
    end
  end

  // Expected beats and results
  typedef struct {
    pred_beat_t beat;
    logic       last;
  } beat_t;

  beat_t beats_q[$];
  fme_stat_t stats_q[$];
  bit stat_refine_q[$];
  fme_refine_t refines_q[$];
  bit refine_seen = 0;
  int refines_seen = 0;
  int refine_points_in = 0;
  int refine_points_out = 0;
  fme_cmd_t cmds_q[$];
  int errors = 0;
  int seed = 1;
  int beats_seen = 0;
  int stats_seen = 0;
  int stats_total = 0;
  int stall_percent = 20;
  int satd_cmds = 0;
  int out_cmds = 0;
  int limited = 0;
  int limit = 0;
  int pmv_x = 0;
  int pmv_y = 0;
  int depth = 8;

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // A partition of the CTU: position and size of one PU
  task automatic pick_block(output int x, output int y, output int w, output int h);
    int shapes[15][2] = '{
        '{32, 32},
        '{32, 16},
        '{16, 32},
        '{16, 16},
        '{16, 8},
        '{8, 16},
        '{8, 8},
        '{8, 4},
        '{4, 8},
        '{32, 8},
        '{32, 24},
        '{8, 32},
        '{24, 32},
        '{16, 4},
        '{16, 12}
    };
    int k;
    k = rnd(0, 16);
    if (k == 15) begin
      w = 4;
      h = 16;
    end else if (k == 16) begin
      w = 12;
      h = 16;
    end else begin
      w = shapes[k][0];
      h = shapes[k][1];
    end
    x = 4 * rnd(0, (32 - w) / 4);
    y = 4 * rnd(0, (32 - h) / 4);
  endtask

  task automatic add_expected(input fme_cmd_t c);
    int pred_samples[2048];
    int in_window;
    int satd;
    int count;
    fme_stat_t s;
    count = fme_model_cmd(
        int'(c.op),
        int'(c.x),
        int'(c.y),
        int'(c.w),
        int'(c.h),
        int'(c.mv.x),
        int'(c.mv.y),
        int'(token.ctu_x),
        int'(token.ctu_y),
        int'(info.win_x),
        int'(info.win_y),
        limited,
        limit,
        pred_samples,
        in_window,
        satd
    );
    if (count > 0) begin
      int blocks;
      int block_samples;
      blocks = (c.op == FmeOpPredChroma) ? 2 : 1;
      block_samples = count / blocks;
      for (int b = 0; b < blocks; b++) begin
        int nbeats;
        nbeats = (block_samples + 31) / 32;
        for (int i = 0; i < nbeats; i++) begin
          beat_t bt;
          bt.beat = '0;
          for (int l = 0; l < 32; l++) begin
            if (i * 32 + l < block_samples) begin
              bt.beat[l] = PixW'(pred_samples[b*block_samples+i*32+l]);
            end
          end
          bt.last = (b == blocks - 1) && (i == nbeats - 1);
          beats_q.push_back(bt);
        end
      end
    end
    s.in_window = 1'(in_window);
    s.satd = 24'(satd);
    s.mv = c.mv;
    s.cost = '0;
    stats_q.push_back(s);
    stat_refine_q.push_back(c.op == FmeOpRefine);
    if (c.op == FmeOpRefine) begin
      int point_in[9];
      int point_satd[9];
      fme_refine_t r;
      fme_model_refine(int'(c.x), int'(c.y), int'(c.w), int'(c.h), int'(c.mv.x), int'(c.mv.y),
                       int'(c.quarter_step), int'(token.ctu_x), int'(token.ctu_y), int'(info.win_x),
                       int'(info.win_y), limited, limit, point_in, point_satd);
      r.center = c.mv;
      for (int k = 0; k < 9; k++) begin
        r.in_window[k] = 1'(point_in[k]);
        r.satd[k] = 24'(point_satd[k]);
        if (point_in[k] != 0) refine_points_in++;
        else refine_points_out++;
      end
      refines_q.push_back(r);
    end
    if (c.op == FmeOpSatdLuma && in_window != 0) satd_cmds++;
    if (in_window == 0) out_cmds++;
  endtask

  task automatic setup_phase(input int bit_depth, input int ctu_x, input int ctu_y,
                             input int phase_limited);
    pmv_x = 2 * rnd(-10, 10);
    pmv_y = 2 * rnd(-6, 6);
    depth = bit_depth;
    fme_model_init(seed * 7 + ctu_x, bit_depth);
    token = '0;
    token.valid = 1'b1;
    token.ctu_x = CtuColW'(ctu_x);
    token.ctu_y = CtuRowW'(ctu_y);
    token.ctu_idx = CtuIdxW'(ctu_y * 4 + ctu_x);
    token.src_bank = 2'(ctu_x);
    info = '0;
    info.win_x = 13'(32 * ctu_x + pmv_x - 36);
    info.win_y = 13'(32 * ctu_y + pmv_y - 20);
    limited = phase_limited;
    limit = 32 * ctu_x + rnd(40, 70);
    info.refresh_limited = 1'(phase_limited);
    info.refresh_limit_x = 13'(limit);
    // The place settles a cycle before the first command, as the S2 token does in alr_md
    @(negedge clk);
  endtask

  task automatic make_cmds(input int count);
    cmds_q.delete();
    for (int i = 0; i < count; i++) begin
      fme_cmd_t c;
      int x, y, w, h;
      pick_block(x, y, w, h);
      c.op = fme_op_e'((rnd(0, 3) == 0) ? 3 : rnd(0, 2));
      c.quarter_step = 1'(rnd(0, 1));
      c.x = 5'(x);
      c.y = 5'(y);
      c.w = 6'(w);
      c.h = 6'(h);
      c.mv.x = 16'(4 * (pmv_x + ((rnd(0, 9) == 0) ? rnd(-40, 40) : rnd(-32, 32))) + rnd(-3, 3));
      c.mv.y = 16'(4 * (pmv_y + ((rnd(0, 9) == 0) ? rnd(-24, 24) : rnd(-16, 16))) + rnd(-3, 3));
      c.bit_depth = 4'(depth);
      cmds_q.push_back(c);
      add_expected(c);
    end
    stats_total += count;
  endtask

  task automatic drive_cmds();
    foreach (cmds_q[i]) begin
      bit handshake;
      while ($urandom % 100 < stall_percent) @(negedge clk);
      cmd_valid = 1'b1;
      cmd = cmds_q[i];
      do begin
        #1 handshake = cmd_ready;
        @(posedge clk);
        if (!handshake) @(negedge clk);
      end while (!handshake);
      @(negedge clk);
      cmd_valid = 1'b0;
    end
  endtask

  // Refinement command alone and back to back, for the cycle figures
  int refine_shapes[17][2] = '{
      '{8, 8},
      '{8, 4},
      '{4, 8},
      '{16, 16},
      '{16, 8},
      '{8, 16},
      '{16, 4},
      '{16, 12},
      '{4, 16},
      '{12, 16},
      '{32, 32},
      '{32, 16},
      '{16, 32},
      '{32, 8},
      '{32, 24},
      '{8, 32},
      '{24, 32}
  };
  int cycle = 0;
  int accept_cycles[$];
  int refine_cycles[$];
  int stat_cycles[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && cmd_valid && cmd_ready) accept_cycles.push_back(cycle);
    if (rst_n && refine_valid) refine_cycles.push_back(cycle);
    if (rst_n && stat_valid) stat_cycles.push_back(cycle);
  end

  // Cycle figures of the Interpolation and SATD page: a refinement step costs
  // nine points of ceil(w/8)·ceil(h/8) blocks plus one fill per area column,
  // and starts once four row groups of each column are in
  function automatic int area_cols(int w);
    return (w > 16) ? 2 : 1;
  endfunction

  function automatic int refine_interval(int w, int h);
    return 9 * ((w + 7) / 8) * ((h + 7) / 8) + area_cols(w);
  endfunction

  function automatic int refine_latency(int w, int h);
    int groups;
    groups = (h + 8) / 4;
    return 5 + area_cols(w) * ((groups < 4) ? groups : 4) + refine_interval(w, h) + 12;
  endfunction

  // A SATD command of an S×S block, from the page's schedule: segment k of
  // the area is counted in 6 + k cycles after the command, a band needs its
  // lower pair of row groups, and a result leaves 14 cycles after its last
  // block
  function automatic int satd_reads(int size);
    return (size + 8) / 4 * area_cols(size);
  endfunction

  function automatic int satd_latency(int size);
    int cols, groups, cycle, bands, blocks_per_band;
    cols = area_cols(size);
    groups = (size + 8) / 4;
    bands = size / 8;
    blocks_per_band = (size / 8 + cols - 1) / cols;
    cycle = 0;
    for (int col = 0; col < cols; col++) begin
      for (int band = 0; band < bands; band++) begin
        int need;
        int ready;
        if (band == 0) begin
          // Fill with the upper pair first
          need  = (((2 * band + 1) < groups - 1) ? 2 * band + 1 : groups - 1) + 1;
          ready = 6 + need * cols - 1;
          cycle = (cycle > ready) ? cycle : ready;
          cycle++;
        end
        need  = (((2 * band + 3) < groups - 1) ? 2 * band + 3 : groups - 1) + 1;
        ready = 6 + need * cols - 1;
        cycle = (cycle > ready) ? cycle : ready;
        cycle += blocks_per_band;
      end
    end
    return cycle - 1 + 14;
  endfunction

  task automatic measure_refine();
    setup_phase(8, 1, 1, 0);
    foreach (refine_shapes[i]) begin
      int alone_latency;
      int alone_stat;
      int interval;
      fme_cmd_t c;
      c = '0;
      c.op = FmeOpRefine;
      c.w = 6'(refine_shapes[i][0]);
      c.h = 6'(refine_shapes[i][1]);
      c.mv.x = 16'(4 * pmv_x + 1);
      c.mv.y = 16'(4 * pmv_y + 2);
      c.quarter_step = 1'b0;
      c.bit_depth = 4'(depth);

      // Four back to back
      cmds_q.delete();
      for (int n = 0; n < 4; n++) begin
        c.quarter_step = 1'(n % 2);
        cmds_q.push_back(c);
        add_expected(c);
      end
      stats_total += 4;
      accept_cycles.delete();
      refine_cycles.delete();
      stat_cycles.delete();
      drive_cmds();
      wait_done();
      interval = refine_cycles[3] - refine_cycles[2];

      // One command into an idle engine, its source already copied
      cmds_q.delete();
      cmds_q.push_back(c);
      add_expected(c);
      stats_total += 1;
      accept_cycles.delete();
      refine_cycles.delete();
      stat_cycles.delete();
      drive_cmds();
      wait_done();
      alone_latency = refine_cycles[0] - accept_cycles[0];
      alone_stat = stat_cycles[0] - accept_cycles[0];
      $display(
          "refine %0dx%0d: %0d cycles per command, result %0d and stat %0d cycles after the command",
          c.w, c.h, interval, alone_latency, alone_stat);
      if (interval != refine_interval(
              c.w, c.h
          ) || alone_latency != refine_latency(
              c.w, c.h
          ) || alone_stat != alone_latency + 1) begin
        $display("refine %0dx%0d: want %0d cycles per command and result %0d cycles after it", c.w,
                 c.h, refine_interval(c.w, c.h), refine_latency(c.w, c.h));
        errors++;
      end
    end
  endtask

  // The skip check: one SATD command of a CU alone, then five back to back
  task automatic measure_skip();
    int sizes[3] = '{8, 16, 32};
    setup_phase(8, 1, 1, 0);
    foreach (sizes[i]) begin
      int alone;
      int burst;
      fme_cmd_t c;
      c = '0;
      c.op = FmeOpSatdLuma;
      c.w = 6'(sizes[i]);
      c.h = 6'(sizes[i]);
      c.mv.x = 16'(4 * pmv_x + 1);
      c.mv.y = 16'(4 * pmv_y + 2);
      c.bit_depth = 4'(depth);

      cmds_q.delete();
      cmds_q.push_back(c);
      add_expected(c);
      stats_total += 1;
      accept_cycles.delete();
      stat_cycles.delete();
      drive_cmds();
      wait_done();
      alone = stat_cycles[0] - accept_cycles[0];

      cmds_q.delete();
      for (int n = 0; n < 5; n++) begin
        c.mv.x = 16'(4 * pmv_x + n);
        cmds_q.push_back(c);
        add_expected(c);
      end
      stats_total += 5;
      accept_cycles.delete();
      stat_cycles.delete();
      drive_cmds();
      wait_done();
      burst = stat_cycles[4] - accept_cycles[0];
      $display("skip check %0dx%0d: one candidate %0d cycles, five back to back %0d cycles", c.w,
               c.h, alone, burst);
      if (alone != satd_latency(
              sizes[i]
          ) || burst != satd_latency(
              sizes[i]
          ) + 4 * satd_reads(
              sizes[i]
          )) begin
        $display("skip check %0dx%0d: want %0d and %0d", c.w, c.h, satd_latency(sizes[i]),
                 satd_latency(sizes[i]) + 4 * satd_reads(sizes[i]));
        errors++;
      end
    end
  endtask

  task automatic wait_done();
    int cycles;
    cycles = 0;
    while (stats_seen < stats_total && cycles < TimeoutCycles) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles >= TimeoutCycles) begin
      $display("timeout: %0d of %0d results", stats_seen, stats_total);
      errors++;
    end
    repeat (5) @(negedge clk);
  endtask

  task automatic run_phase(input int bit_depth, input int ctu_x, input int ctu_y,
                           input int phase_limited);
    setup_phase(bit_depth, ctu_x, ctu_y, phase_limited);
    make_cmds(CmdsPerPhase);
    drive_cmds();
    wait_done();
  endtask

  // The SATD core alone, both modes, including its quadrant outputs
  localparam int SatdChecks = 3000;

  logic satd_in_valid;
  logic satd_in_4x4;
  logic [3:0] satd_in_tag;
  alr_fme_pkg::blk8_t satd_src;
  alr_fme_pkg::blk8_t satd_pred;
  logic satd_out_valid;
  logic [3:0] satd_out_tag;
  logic [23:0] satd_out;
  logic [3:0][19:0] satd4_out;
  typedef logic [4:0][31:0] satd_want_t;
  satd_want_t satd_want_q[$];
  int satd_checked = 0;

  alr_fme_satd #(
      .TagW(4)
  ) u_satd_check (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (satd_in_valid),
      .in_4x4_i   (satd_in_4x4),
      .in_tag_i   (satd_in_tag),
      .src_i      (satd_src),
      .pred_i     (satd_pred),
      .out_valid_o(satd_out_valid),
      .out_tag_o  (satd_out_tag),
      .satd_o     (satd_out),
      .satd4_o    (satd4_out)
  );

  task automatic drive_satd_core();
    for (int n = 0; n < SatdChecks; n++) begin
      int src  [64];
      int pred [64];
      int want [ 5];
      int kind;
      int maxv;
      kind = rnd(0, 3);
      maxv = ($urandom % 2) ? 1023 : 255;
      for (int i = 0; i < 64; i++) begin
        case (kind)
          0: begin
            src[i]  = rnd(0, maxv);
            pred[i] = rnd(0, maxv);
          end
          1: begin
            src[i]  = ((i % 2) == ((i / 8) % 2)) ? maxv : 0;
            pred[i] = maxv - src[i];
          end
          2: begin
            src[i]  = maxv;
            pred[i] = 0;
          end
          default: begin
            src[i]  = rnd(100, 110);
            pred[i] = rnd(100, 110);
          end
        endcase
        satd_src[i]  = PixW'(src[i]);
        satd_pred[i] = PixW'(pred[i]);
      end
      satd_in_4x4 = 1'($urandom % 2);
      satd_in_tag = 4'(n);
      fme_model_satd_core(src, pred, int'(satd_in_4x4), want);
      satd_want_q.push_back({32'(want[4]), 32'(want[3]), 32'(want[2]), 32'(want[1]), 32'(want[0])});
      satd_in_valid = 1'b1;
      @(negedge clk);
      satd_in_valid = 1'b0;
      if ($urandom % 4 == 0) @(negedge clk);
    end
  endtask

  // Runs beside the engine test, apart from its soft reset
  initial begin
    satd_in_valid = 1'b0;
    wait (rst_n);
    @(negedge clk);
    drive_satd_core();
  end

  always @(negedge clk) begin
    if (rst_n && satd_out_valid) begin
      satd_want_t want;
      if (satd_want_q.size() == 0) begin
        $display("SATD core: result with no input");
        errors++;
      end else begin
        want = satd_want_q.pop_front();
        if (32'(satd_out) != want[0] || 32'(satd4_out[0]) != want[1]
            || 32'(satd4_out[1]) != want[2] || 32'(satd4_out[2]) != want[3]
            || 32'(satd4_out[3]) != want[4] || satd_out_tag != 4'(satd_checked)) begin
          if (errors < 10) begin
            $display("SATD core check %0d: got %0d (%0d %0d %0d %0d) want %0d (%0d %0d %0d %0d)",
                     satd_checked, satd_out, satd4_out[0], satd4_out[1], satd4_out[2],
                     satd4_out[3], want[0], want[1], want[2], want[3], want[4]);
          end
          errors++;
        end
        satd_checked++;
      end
    end
  end

  // Checker, sampled mid-cycle
  always @(negedge clk) begin
    if (rst_n && refine_valid) begin
      if (refines_q.size() == 0 || stat_refine_q.size() == 0 || !stat_refine_q[0] || refine_seen)
      begin
        $display("unexpected refinement result");
        errors++;
      end else begin
        fme_refine_t want;
        want = refines_q.pop_front();
        if (refine != want) begin
          if (errors < 10) begin
            $display("refinement %0d differs", refines_seen);
            for (int k = 0; k < 9; k++) begin
              $display("  point %0d got %0d %0d want %0d %0d", k, refine.in_window[k],
                       refine.satd[k], want.in_window[k], want.satd[k]);
            end
          end
          errors++;
        end
        refine_seen = 1;
        refines_seen++;
      end
    end
    if (rst_n && pred_valid) begin
      if (beats_q.size() == 0) begin
        $display("unexpected prediction beat");
        errors++;
      end else begin
        beat_t want;
        want = beats_q.pop_front();
        if (pred != want.beat || pred_last != want.last) begin
          if (errors < 10) begin
            $display("beat %0d differs (last %0d, want %0d)", beats_seen, pred_last, want.last);
            for (int l = 0; l < 32; l++) begin
              if (pred[l] != want.beat[l]) begin
                $display("  lane %0d got %0d want %0d", l, pred[l], want.beat[l]);
              end
            end
          end
          errors++;
        end
        beats_seen++;
      end
    end
    if (rst_n && stat_valid) begin
      if (stats_q.size() == 0) begin
        $display("unexpected result");
        errors++;
      end else begin
        fme_stat_t want;
        bit want_refine;
        want = stats_q.pop_front();
        want_refine = stat_refine_q.pop_front();
        if (want_refine != refine_seen) begin
          $display("result %0d: refinement result %0s", stats_seen,
                   want_refine ? "missing" : "not expected");
          errors++;
        end
        refine_seen = 0;
        if (stat != want) begin
          if (errors < 10) begin
            $display("result %0d: got in_window %0d satd %0d mv %0d,%0d want %0d %0d %0d,%0d",
                     stats_seen, stat.in_window, stat.satd, stat.mv.x, stat.mv.y, want.in_window,
                     want.satd, want.mv.x, want.mv.y);
          end
          errors++;
        end
        stats_seen++;
      end
    end
  end

  // Watchdog, ten times the cycles of a whole run, so a hang fails the test
  initial begin
    #(10 * 400000);
    $display("ERROR: watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    clear = 1'b0;
    cfg = '0;
    info = '0;
    token = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    satd_in_4x4 = 1'b0;
    satd_in_tag = '0;
    satd_src = '0;
    satd_pred = '0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    run_phase(8, 1, 1, 0);
    run_phase(10, 2, 0, 0);
    run_phase(8, 0, 2, 1);
    stall_percent = 0;
    run_phase(10, 3, 1, 0);
    measure_refine();
    measure_skip();
    stall_percent = 20;

    // Soft reset in mid-traffic, then new commands from the first cycle after it
    setup_phase(10, 1, 0, 0);
    make_cmds(60);
    fork
      drive_cmds();
    join_none
    repeat (rnd(20, 120)) @(negedge clk);
    clear = 1'b1;
    disable fork;
    cmd_valid = 1'b0;
    #1;
    beats_q.delete();
    stats_q.delete();
    stat_refine_q.delete();
    refines_q.delete();
    refine_seen = 0;
    stats_seen  = 0;
    stats_total = 0;
    make_cmds(CmdsAfterClear);
    @(negedge clk);
    clear = 1'b0;
    fork
      drive_cmds();
    join_none
    wait_done();

    if (satd_checked != SatdChecks) begin
      $display("SATD core: %0d of %0d results checked", satd_checked, SatdChecks);
      errors++;
    end
    if (beats_q.size() != 0 || stats_q.size() != 0) begin
      $display("%0d prediction beats and %0d results never came", beats_q.size(), stats_q.size());
      errors++;
    end
    $display("SATD core checks %0d", satd_checked);
    $display("SATD commands %0d, commands outside the window %0d, beats %0d, errors %0d",
             satd_cmds, out_cmds, beats_seen, errors);
    $display("refinements %0d, points in the window %0d, outside %0d", refines_seen,
             refine_points_in, refine_points_out);
    if (refines_q.size() != 0) begin
      $display("%0d refinement results never came", refines_q.size());
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
