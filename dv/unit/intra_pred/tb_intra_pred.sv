// Unit testbench of alr_intra_pred against a model of HEVC's intra prediction
`timescale 1ns / 1ps
`include "alr_assert.svh"

module tb_intra_pred;
  import alr_pkg::*;

  localparam int TimeoutCycles = 200000;

  import "DPI-C" function void ipred_model(
    input  int luma,
    input  int log2,
    input  int mode,
    input  int bd,
    input  int avail[ 129],
    input  int nbr  [ 129],
    output int pred [1024]
  );

  logic clk;
  logic rst_n;
  logic clear;
  logic cmd_valid, cmd_ready;
  ipred_cmd_t cmd;
  logic beat_valid, beat_last;
  pred_beat_t beat;

  alr_intra_pred dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_i     (clear),
      .cmd_valid_i (cmd_valid),
      .cmd_ready_o (cmd_ready),
      .cmd_i       (cmd),
      .beat_valid_o(beat_valid),
      .beat_o      (beat),
      .beat_last_o (beat_last)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  typedef struct {
    ipred_cmd_t cmd;
    int         golden[1024];
  } case_t;

  case_t cases[$];
  int errors = 0;
  int seed = 1;
  int seen = 0;
  int stall_percent = 30;
  longint first_accept = -1;
  longint first_beat = -1;

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // Availability in runs of four samples as in a real CTU, or scattered
  function automatic void fill_nbr(ref ipred_cmd_t c, input int avail_kind, input int pix_kind);
    int maxv = (1 << c.bit_depth) - 1;
    int base = rnd(0, maxv);
    int slope = rnd(-3, 3);
    c.avail = '0;
    c.nbr   = '0;
    for (int i = 0; i < IntraNbrLen; i++) begin
      int v;
      case (pix_kind)
        0: v = rnd(0, maxv);
        1: v = base + slope * (i - 64) / 4;
        2: v = (i % 2) ? maxv : 0;
        default: v = base + rnd(-1, 1);
      endcase
      if (v < 0) v = 0;
      if (v > maxv) v = maxv;
      c.nbr[i] = PixW'(v);
      case (avail_kind)
        0: c.avail[i] = 1'b1;
        1: c.avail[i] = 1'b0;
        2: c.avail[i] = 1'($urandom % 2);
        3: c.avail[i] = (i <= 64);
        4: c.avail[i] = (i >= 64);
        5: c.avail[i] = ((i / 4) % 3) != 0;
        default: c.avail[i] = (i >= 32 && i <= 96);
      endcase
    end
  endfunction

  task automatic add_case(input logic luma, input int log2, input int mode, input int bd,
                          input int avail_kind, input int pix_kind);
    case_t t;
    int avail[129];
    int nbr[129];
    t.cmd = '0;
    t.cmd.comp = luma ? CompY : (($urandom % 2) ? CompCb : CompCr);
    t.cmd.log2_size = 3'(log2);
    t.cmd.mode = 6'(mode);
    t.cmd.bit_depth = 4'(bd);
    t.cmd.no_right_edge = 1'($urandom % 2);
    fill_nbr(t.cmd, avail_kind, pix_kind);
    for (int i = 0; i < IntraNbrLen; i++) begin
      avail[i] = int'(t.cmd.avail[i]);
      nbr[i]   = int'(t.cmd.nbr[i]);
    end
    ipred_model(int'(luma), log2, mode, bd, avail, nbr, t.golden);
    cases.push_back(t);
  endtask

  task automatic make_cases();
    // Every mode at every size, luma and chroma, both depths
    for (int log2 = 2; log2 <= 5; log2++) begin
      for (int mode = 0; mode <= 34; mode++) begin
        add_case(1'b1, log2, mode, 8, rnd(0, 6), rnd(0, 3));
        add_case(1'b1, log2, mode, 10, rnd(0, 6), rnd(0, 3));
        if (log2 <= 4) add_case(1'b0, log2, mode, ($urandom % 2) ? 10 : 8, rnd(0, 6), rnd(0, 3));
      end
    end
    // Smooth neighbours that take strong smoothing, and random mixes
    for (int i = 0; i < 60; i++) begin
      add_case(1'b1, 5, rnd(0, 34), ($urandom % 2) ? 10 : 8, 0, 3);
    end
    for (int i = 0; i < 600; i++) begin
      logic luma;
      luma = 1'($urandom % 3 != 0);
      add_case(luma, luma ? rnd(2, 5) : rnd(2, 4), rnd(0, 34), ($urandom % 2) ? 10 : 8, rnd(0, 6),
               rnd(0, 3));
    end
  endtask

  task automatic make_random_cases(input int count);
    cases.delete();
    for (int i = 0; i < count; i++) begin
      logic luma;
      luma = 1'($urandom % 3 != 0);
      add_case(luma, luma ? rnd(2, 5) : rnd(2, 4), rnd(0, 34), ($urandom % 2) ? 10 : 8, rnd(0, 6),
               rnd(0, 3));
    end
  endtask

  task automatic wait_done();
    int cycles;
    cycles = 0;
    while (seen < cases.size() && cycles < TimeoutCycles) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= TimeoutCycles) begin
      $display("timeout: %0d of %0d blocks", seen, cases.size());
      errors++;
    end
    repeat (10) @(posedge clk);
    @(negedge clk);
    $display("blocks %0d, %0d cycles, errors %0d", seen, cycles, errors);
  endtask

  task automatic drive();
    foreach (cases[i]) begin
      bit handshake;
      while ($urandom % 100 < stall_percent) @(negedge clk);
      cmd_valid = 1'b1;
      cmd = cases[i].cmd;
      do begin
        #1 handshake = cmd_ready;
        @(posedge clk);
        if (!handshake) @(negedge clk);
      end while (!handshake);
      if (first_accept < 0) first_accept = $time;
      @(negedge clk);
      cmd_valid = 1'b0;
    end
  endtask

  // Checker, sampled mid-cycle
  int beat_idx = 0;

  always @(negedge clk) begin
    if (rst_n && beat_valid && first_beat < 0) first_beat = $time;
    if (rst_n && beat_valid) begin
      int n;
      int beats;
      case_t t;
      if (seen >= cases.size()) begin
        $display("beat with no command outstanding");
        errors++;
      end else begin
        t = cases[seen];
        n = 1 << t.cmd.log2_size;
        beats = (n == 4) ? 1 : n * n / 32;
        for (int l = 0; l < 32; l++) begin
          int want;
          want = (beat_idx * 32 + l < n * n) ? t.golden[beat_idx*32+l] : 0;
          if (int'(beat[l]) != want) begin
            if (errors < 20) begin
              $display(
                  "case %0d comp %0d size %0d mode %0d bd %0d beat %0d lane %0d: got %0d want %0d",
                  seen, t.cmd.comp, n, t.cmd.mode, t.cmd.bit_depth, beat_idx, l, beat[l], want);
            end
            errors++;
          end
        end
        if (beat_last != (beat_idx == beats - 1)) begin
          $display("case %0d: last flag wrong at beat %0d", seen, beat_idx);
          errors++;
        end
        if (beat_idx == beats - 1) begin
          beat_idx = 0;
          seen++;
        end else begin
          beat_idx++;
        end
      end
    end
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    clear = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    rst_n = 1'b0;
    make_cases();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    fork
      drive();
    join_none
    wait_done();
    $display("latency of the first block: %0d cycles from acceptance to its first beat",
             (first_beat - first_accept - 5) / 10);

    // Commands back to back
    stall_percent = 0;
    make_random_cases(300);
    seen = 0;
    beat_idx = 0;
    fork
      drive();
    join_none
    wait_done();
    stall_percent = 30;

    // Soft reset in mid-traffic, then new commands from the first cycle after it
    make_random_cases(60);
    seen = 0;
    beat_idx = 0;
    fork
      drive();
    join_none
    repeat (rnd(10, 60)) @(negedge clk);
    clear = 1'b1;
    disable fork;
    cmd_valid = 1'b0;
    #1;
    make_random_cases(100);
    seen = 0;
    beat_idx = 0;
    @(negedge clk);
    clear = 1'b0;
    fork
      drive();
    join_none
    wait_done();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
