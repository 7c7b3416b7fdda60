// Unit testbench of alr_tq against the C reference of the transform chapter
`timescale 1ns / 1ps
`include "alr_assert.svh"

module tb_tq;
  import alr_pkg::*;

  localparam int NumFwd = 600;
  localparam int NumInv = 600;
  localparam int NumAfterClear = 100;
  localparam int TimeoutCycles = 400000;

  import "DPI-C" function int tq_model_check_matrix();
  import "DPI-C" function void tq_model_fwd(
    input int log2,
    input int dst,
    input int bd,
    input int qp,
    input int intra,
    input int resid[1024],
    output int level[1024],
    output longint distortion_ref,
    output int num_nz,
    output int abs_sum,
    output int pzb
  );
  import "DPI-C" function void tq_model_inv(
    input  int log2,
    input  int dst,
    input  int bd,
    input  int qp,
    input  int level[1024],
    output int resid[1024]
  );

  logic clk;
  logic rst_n;
  logic clear;

  logic fwd_cmd_valid, fwd_cmd_ready;
  tq_cmd_t fwd_cmd;
  logic fwd_in_valid, fwd_in_ready, fwd_in_last;
  resid_beat_t fwd_in;
  logic fwd_out_valid, fwd_out_last;
  coef_beat_t fwd_out;
  logic fwd_stat_valid;
  tq_stat_t fwd_stat;
  logic inv_cmd_valid, inv_cmd_ready;
  tq_cmd_t inv_cmd;
  logic inv_in_valid, inv_in_ready, inv_in_last;
  coef_beat_t inv_in;
  logic inv_out_valid, inv_out_last;
  coef_beat_t inv_out;
  logic inv_release_valid, inv_release_ready;

  alr_tq dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .clear_i            (clear),
      .fwd_cmd_valid_i    (fwd_cmd_valid),
      .fwd_cmd_ready_o    (fwd_cmd_ready),
      .fwd_cmd_i          (fwd_cmd),
      .fwd_in_valid_i     (fwd_in_valid),
      .fwd_in_ready_o     (fwd_in_ready),
      .fwd_in_i           (fwd_in),
      .fwd_in_last_i      (fwd_in_last),
      .fwd_out_valid_o    (fwd_out_valid),
      .fwd_out_o          (fwd_out),
      .fwd_out_last_o     (fwd_out_last),
      .fwd_stat_valid_o   (fwd_stat_valid),
      .fwd_stat_o         (fwd_stat),
      .inv_cmd_valid_i    (inv_cmd_valid),
      .inv_cmd_ready_o    (inv_cmd_ready),
      .inv_cmd_i          (inv_cmd),
      .inv_in_valid_i     (inv_in_valid),
      .inv_in_ready_o     (inv_in_ready),
      .inv_in_i           (inv_in),
      .inv_in_last_i      (inv_in_last),
      .inv_release_valid_i(inv_release_valid),
      .inv_release_ready_o(inv_release_ready),
      .inv_out_valid_o    (inv_out_valid),
      .inv_out_o          (inv_out),
      .inv_out_last_o     (inv_out_last)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Blocks and what the reference expects of them
  typedef struct {
    tq_cmd_t cmd;
    int      data[1024];
    int      golden[1024];
    longint  distortion_ref;
    int      num_nz;
    int      abs_sum;
    int      pzb;
  } block_t;

  block_t fwd_blocks[$];
  block_t inv_blocks[$];
  int errors = 0;
  int seed = 1;
  int fwd_beats_seen = 0;
  int fwd_blocks_seen = 0;
  int fwd_stats_seen = 0;
  int inv_blocks_seen = 0;
  int stall_percent = 20;
  int release_delay_max = 40;
  int releases_given = 0;
  int release_waits = 0;
  longint fwd_in_done_time = 0;
  longint inv_in_done_time = 0;
  longint fwd_out_time = -1;
  longint inv_out_time = -1;

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic int beats_of(int log2);
    return (log2 == 2) ? 1 : (1 << (2 * log2)) / 32;
  endfunction

  function automatic tq_cmd_t random_cmd(bit inverse, int force_log2);
    tq_cmd_t cmd;
    cmd = '0;
    cmd.log2_size = 3'(force_log2 >= 0 ? force_log2 : rnd(2, 5));
    cmd.bit_depth = ($urandom % 2) ? 4'd10 : 4'd8;
    cmd.qp = 8'(rnd(0, cmd.bit_depth == 4'd10 ? 63 : 51));
    cmd.intra = 1'($urandom % 2);
    cmd.dst = (cmd.log2_size == 3'd2) && ($urandom % 2 == 1);
    cmd.comp = cmd.dst ? CompY : comp_e'($urandom % 3);
    if (inverse) cmd.intra = 1'b0;
    return cmd;
  endfunction

  // Residual patterns: random, flat extremes, checkerboard, basis-aligned signs
  function automatic void fill_resid(ref block_t b, input int pattern);
    int n = 1 << b.cmd.log2_size;
    int maxv = (1 << b.cmd.bit_depth) - 1;
    int sparse_keep = rnd(1, 8);
    for (int y = 0; y < n; y++) begin
      for (int x = 0; x < n; x++) begin
        int v;
        case (pattern)
          0: v = rnd(-maxv, maxv);
          1: v = maxv;
          2: v = -maxv;
          3: v = ((x + y) % 2) ? maxv : -maxv;
          4: v = (((x * 7 + 3) % (2 * n)) < n) ? maxv : -maxv;
          5: v = ($urandom % 16 < sparse_keep) ? rnd(-3, 3) : 0;
          6: v = rnd(-8, 8);
          default: v = 0;
        endcase
        b.data[y*n+x] = v;
      end
    end
  endfunction

  function automatic void fill_levels(ref block_t b, input int pattern);
    int n = 1 << b.cmd.log2_size;
    for (int i = 0; i < n * n; i++) begin
      case (pattern)
        0: b.data[i] = ($urandom % 8 == 0) ? rnd(-20, 20) : 0;
        1: b.data[i] = rnd(-32767, 32767);
        2: b.data[i] = (i % 2) ? 32767 : -32768;
        3: b.data[i] = (i == 0) ? rnd(-500, 500) : 0;
        4: b.data[i] = rnd(-2, 2);
        default: b.data[i] = 0;
      endcase
    end
  endfunction

  // Stimulus list
  task automatic make_blocks(input int num_fwd, input int num_inv);
    fwd_blocks.delete();
    inv_blocks.delete();
    for (int i = 0; i < num_fwd; i++) begin
      block_t b;
      int log2;
      log2  = (i < 40) ? 2 + (i % 4) : -1;
      b.cmd = random_cmd(1'b0, log2);
      fill_resid(b, (i < 40) ? (i / 4) % 8 : rnd(0, 7));
      tq_model_fwd(int'(b.cmd.log2_size), int'(b.cmd.dst), int'(b.cmd.bit_depth), int'(b.cmd.qp),
                   int'(b.cmd.intra), b.data, b.golden, b.distortion_ref, b.num_nz, b.abs_sum,
                   b.pzb);
      fwd_blocks.push_back(b);
    end
    for (int i = 0; i < num_inv; i++) begin
      block_t b;
      int log2;
      log2  = (i < 40) ? 2 + (i % 4) : -1;
      b.cmd = random_cmd(1'b1, log2);
      fill_levels(b, (i < 40) ? (i / 4) % 6 : rnd(0, 5));
      tq_model_inv(int'(b.cmd.log2_size), int'(b.cmd.dst), int'(b.cmd.bit_depth), int'(b.cmd.qp),
                   b.data, b.golden);
      inv_blocks.push_back(b);
    end
  endtask

  // Ready is sampled between the driving edge and the active edge
  task automatic wait_ready_fwd_cmd_ready();
    bit handshake;
    do begin
      #1 handshake = fwd_cmd_ready;
      @(posedge clk);
      if (!handshake) @(negedge clk);
    end while (!handshake);
  endtask

  task automatic wait_ready_fwd_in_ready();
    bit handshake;
    do begin
      #1 handshake = fwd_in_ready;
      @(posedge clk);
      if (!handshake) @(negedge clk);
    end while (!handshake);
  endtask

  task automatic wait_ready_inv_cmd_ready();
    bit handshake;
    do begin
      #1 handshake = inv_cmd_ready;
      @(posedge clk);
      if (!handshake) @(negedge clk);
    end while (!handshake);
  endtask

  task automatic wait_ready_inv_release_ready();
    bit handshake;
    do begin
      #1 handshake = inv_release_ready;
      @(posedge clk);
      if (!handshake) @(negedge clk);
    end while (!handshake);
  endtask

  task automatic wait_ready_inv_in_ready();
    bit handshake;
    do begin
      #1 handshake = inv_in_ready;
      @(posedge clk);
      if (!handshake) @(negedge clk);
    end while (!handshake);
  endtask

  // Drivers: commands and beats run independently, with random stalls. They
  // assign at the falling edge with blocking assignments, which Verilator's
  // timing mode keeps in order.
  task automatic drive_fwd_cmds();
    foreach (fwd_blocks[i]) begin
      while ($urandom % 100 < stall_percent) @(negedge clk);
      fwd_cmd_valid = 1'b1;
      fwd_cmd = fwd_blocks[i].cmd;
      wait_ready_fwd_cmd_ready();
      @(negedge clk);
      fwd_cmd_valid = 1'b0;
    end
  endtask

  task automatic drive_fwd_beats();
    foreach (fwd_blocks[i]) begin
      int n = 1 << fwd_blocks[i].cmd.log2_size;
      int beats = beats_of(int'(fwd_blocks[i].cmd.log2_size));
      for (int beat = 0; beat < beats; beat++) begin
        resid_beat_t data;
        data = '0;
        for (int l = 0; l < 32; l++) begin
          if (beat * 32 + l < n * n) data[l] = ResidW'(fwd_blocks[i].data[beat*32+l]);
        end
        while ($urandom % 100 < stall_percent) @(negedge clk);
        fwd_in_valid = 1'b1;
        fwd_in = data;
        fwd_in_last = (beat == beats - 1);
        wait_ready_fwd_in_ready();
        if (beat == beats - 1 && i == 0) fwd_in_done_time = $time;
        @(negedge clk);
        fwd_in_valid = 1'b0;
      end
    end
  endtask

  task automatic drive_inv_cmds();
    foreach (inv_blocks[i]) begin
      while ($urandom % 100 < stall_percent) @(negedge clk);
      inv_cmd_valid = 1'b1;
      inv_cmd = inv_blocks[i].cmd;
      wait_ready_inv_cmd_ready();
      @(negedge clk);
      inv_cmd_valid = 1'b0;
    end
  endtask

  task automatic drive_inv_beats();
    foreach (inv_blocks[i]) begin
      int n = 1 << inv_blocks[i].cmd.log2_size;
      int beats = beats_of(int'(inv_blocks[i].cmd.log2_size));
      for (int beat = 0; beat < beats; beat++) begin
        coef_beat_t data;
        data = '0;
        for (int l = 0; l < 32; l++) begin
          if (beat * 32 + l < n * n) data[l] = CoefW'(inv_blocks[i].data[beat*32+l]);
        end
        while ($urandom % 100 < stall_percent) @(negedge clk);
        inv_in_valid = 1'b1;
        inv_in = data;
        inv_in_last = (beat == beats - 1);
        wait_ready_inv_in_ready();
        if (beat == beats - 1 && i == 0) inv_in_done_time = $time;
        @(negedge clk);
        inv_in_valid = 1'b0;
      end
    end
  endtask

  // Releases stand for alr_md's keep decisions, which may come long before
  // or well after the levels of their block
  task automatic drive_inv_releases();
    foreach (inv_blocks[i]) begin
      repeat (rnd(0, release_delay_max)) @(negedge clk);
      inv_release_valid = 1'b1;
      wait_ready_inv_release_ready();
      releases_given++;
      @(negedge clk);
      inv_release_valid = 1'b0;
    end
  endtask

  // Checkers, sampled mid-cycle so that every output beat is seen once
  int fwd_beat_idx = 0;
  int fwd_stat_owed = 0;
  int inv_beat_idx = 0;

  always @(negedge clk) begin
    if (rst_n && dut.u_inv.i2_valid && !dut.u_inv.long_go) release_waits++;
    if (rst_n && fwd_out_valid && fwd_out_time < 0) fwd_out_time = $time;
    if (rst_n && inv_out_valid && inv_out_time < 0) inv_out_time = $time;
    if (rst_n && fwd_out_valid) begin
      block_t b;
      int n;
      int beats;
      b = fwd_blocks[fwd_blocks_seen];
      n = 1 << b.cmd.log2_size;
      beats = beats_of(int'(b.cmd.log2_size));
      for (int l = 0; l < 32; l++) begin
        int golden;
        golden = (fwd_beat_idx * 32 + l < n * n) ? b.golden[fwd_beat_idx*32+l] : 0;
        if (int'($signed(fwd_out[l])) != golden) begin
          if (errors < 20) begin
            $display(
                "FWD block %0d size %0d dst %0d bd %0d qp %0d beat %0d lane %0d: got %0d want %0d",
                fwd_blocks_seen, n, b.cmd.dst, b.cmd.bit_depth, b.cmd.qp, fwd_beat_idx, l,
                $signed(fwd_out[l]), golden);
          end
          errors++;
        end
      end
      if (fwd_out_last != (fwd_beat_idx == beats - 1)) begin
        $display("FWD block %0d: last flag wrong at beat %0d", fwd_blocks_seen, fwd_beat_idx);
        errors++;
      end
      fwd_beats_seen++;
      if (fwd_beat_idx == beats - 1) begin
        fwd_beat_idx = 0;
        fwd_blocks_seen++;
        fwd_stat_owed++;
      end else begin
        fwd_beat_idx++;
      end
    end
    if (rst_n && fwd_stat_valid) begin
      block_t b;
      if (fwd_stat_owed == 0) begin
        $display("FWD stat before the last beat of block %0d", fwd_stats_seen);
        errors++;
      end
      b = fwd_blocks[fwd_stats_seen];
      if (fwd_stat.distortion != 40'(b.distortion_ref) || int'(fwd_stat.num_nz) != b.num_nz
          || int'(fwd_stat.abs_sum) != b.abs_sum || fwd_stat.pzb != 1'(b.pzb)
          || fwd_stat.cbf != (b.num_nz != 0)) begin
        if (errors < 20) begin
          $display(
              "FWD stat %0d: got distortion_ref %0d nz %0d abs %0d pzb %0d cbf %0d want %0d %0d %0d %0d",
              fwd_stats_seen, fwd_stat.distortion, fwd_stat.num_nz, fwd_stat.abs_sum, fwd_stat.pzb,
              fwd_stat.cbf, b.distortion_ref, b.num_nz, b.abs_sum, b.pzb);
        end
        errors++;
      end
      fwd_stats_seen++;
      fwd_stat_owed--;
    end
    if (rst_n && inv_out_valid) begin
      block_t b;
      int n;
      int beats;
      if (inv_beat_idx == 0 && inv_blocks_seen >= releases_given) begin
        $display("INV block %0d: residual before its release", inv_blocks_seen);
        errors++;
      end
      b = inv_blocks[inv_blocks_seen];
      n = 1 << b.cmd.log2_size;
      beats = beats_of(int'(b.cmd.log2_size));
      for (int l = 0; l < 32; l++) begin
        int golden;
        golden = (inv_beat_idx * 32 + l < n * n) ? b.golden[inv_beat_idx*32+l] : 0;
        if (int'($signed(inv_out[l])) != golden) begin
          if (errors < 20) begin
            $display(
                "INV block %0d size %0d dst %0d bd %0d qp %0d beat %0d lane %0d: got %0d want %0d",
                inv_blocks_seen, n, b.cmd.dst, b.cmd.bit_depth, b.cmd.qp, inv_beat_idx, l,
                $signed(inv_out[l]), golden);
          end
          errors++;
        end
      end
      if (inv_out_last != (inv_beat_idx == beats - 1)) begin
        $display("INV block %0d: last flag wrong at beat %0d", inv_blocks_seen, inv_beat_idx);
        errors++;
      end
      if (inv_beat_idx == beats - 1) begin
        inv_beat_idx = 0;
        inv_blocks_seen++;
      end else begin
        inv_beat_idx++;
      end
    end
  end

  task automatic restart_checks();
    fwd_beat_idx = 0;
    fwd_blocks_seen = 0;
    fwd_stats_seen = 0;
    fwd_stat_owed = 0;
    inv_beat_idx = 0;
    inv_blocks_seen = 0;
    releases_given = 0;
  endtask

  task automatic wait_done(input int num_fwd, input int num_inv);
    int cycles;
    cycles = 0;
    while ((fwd_stats_seen < num_fwd || inv_blocks_seen < num_inv) && cycles < TimeoutCycles) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= TimeoutCycles) begin
      $display("timeout: %0d of %0d forward stats, %0d of %0d inverse blocks", fwd_stats_seen,
               num_fwd, inv_blocks_seen, num_inv);
      errors++;
    end
    repeat (20) @(posedge clk);
    @(negedge clk);
    if (fwd_stats_seen != num_fwd || fwd_blocks_seen != num_fwd || inv_blocks_seen != num_inv) begin
      $display("count mismatch: %0d forward blocks, %0d stats, %0d inverse blocks",
               fwd_blocks_seen, fwd_stats_seen, inv_blocks_seen);
      errors++;
    end
    $display("forward blocks %0d, inverse blocks %0d, %0d cycles, errors %0d", fwd_blocks_seen,
             inv_blocks_seen, cycles, errors);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    clear = 1'b0;
    fwd_cmd_valid = 1'b0;
    fwd_in_valid = 1'b0;
    fwd_in_last = 1'b0;
    fwd_cmd = '0;
    fwd_in = '0;
    inv_cmd_valid = 1'b0;
    inv_in_valid = 1'b0;
    inv_in_last = 1'b0;
    inv_cmd = '0;
    inv_in = '0;
    inv_release_valid = 1'b0;
    rst_n = 1'b0;
    if (tq_model_check_matrix() != 0) begin
      $display("reference matrix does not match the typed HEVC rows");
      errors++;
    end
    make_blocks(NumFwd, NumInv);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    fork
      drive_fwd_cmds();
      drive_fwd_beats();
      drive_inv_cmds();
      drive_inv_beats();
      drive_inv_releases();
    join_none
    wait_done(NumFwd, NumInv);

    // Soft reset in mid-traffic, then new blocks from the first cycle after it
    make_blocks(80, 80);
    restart_checks();
    fork
      drive_fwd_cmds();
      drive_fwd_beats();
      drive_inv_cmds();
      drive_inv_beats();
      drive_inv_releases();
    join_none
    repeat (rnd(20, 150)) @(negedge clk);
    clear = 1'b1;
    disable fork;
    fwd_cmd_valid = 1'b0;
    fwd_in_valid = 1'b0;
    inv_cmd_valid = 1'b0;
    inv_in_valid = 1'b0;
    inv_release_valid = 1'b0;
    #1;
    make_blocks(NumAfterClear, NumAfterClear);
    restart_checks();
    @(negedge clk);
    clear = 1'b0;
    fork
      drive_fwd_cmds();
      drive_fwd_beats();
      drive_inv_cmds();
      drive_inv_beats();
      drive_inv_releases();
    join_none
    wait_done(NumAfterClear, NumAfterClear);

    // Latency of a lone block of each size, with no stalls and its release
    // given before its levels
    stall_percent = 0;
    release_delay_max = 0;
    for (int log2 = 2; log2 <= 5; log2++) begin
      fwd_blocks.delete();
      inv_blocks.delete();
      begin
        block_t b;
        b.cmd = random_cmd(1'b0, log2);
        fill_resid(b, 0);
        tq_model_fwd(int'(b.cmd.log2_size), int'(b.cmd.dst), int'(b.cmd.bit_depth), int'(b.cmd.qp),
                     int'(b.cmd.intra), b.data, b.golden, b.distortion_ref, b.num_nz, b.abs_sum,
                     b.pzb);
        fwd_blocks.push_back(b);
        b.cmd = random_cmd(1'b1, log2);
        fill_levels(b, 1);
        tq_model_inv(int'(b.cmd.log2_size), int'(b.cmd.dst), int'(b.cmd.bit_depth), int'(b.cmd.qp),
                     b.data, b.golden);
        inv_blocks.push_back(b);
      end
      restart_checks();
      fwd_out_time = -1;
      inv_out_time = -1;
      fork
        drive_fwd_cmds();
        drive_fwd_beats();
        drive_inv_cmds();
        drive_inv_beats();
        drive_inv_releases();
      join_none
      wait_done(1, 1);
      $display("latency %0dx%0d: forward %0d cycles, inverse %0d cycles after the last input beat",
               1 << log2, 1 << log2, (fwd_out_time - fwd_in_done_time - 5) / 10,
               (inv_out_time - inv_in_done_time - 5) / 10);
    end

    $display("cycles a residual beat waited for its release: %0d", release_waits);
    if (release_waits == 0) begin
      $display("no block waited for its release");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
