// Unit testbench of alr_md's block charge and its pairing with the statistics,
// against a reference written from the Mode decision rules (Bin guard)
`timescale 1ns / 1ps

module tb_md_charge;
  import alr_pkg::*;
  import alr_md_pkg::*;

  localparam int NumBlocks = 6000;
  localparam int Latency = 7;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1.25 clk_i = ~clk_i;

  int unsigned seed = 1;
  int errors = 0;
  int cycle = 0;

  // DUT ports
  logic                 clear = 1'b0;
  logic                 beat_valid = 1'b0;
  coef_beat_t           beat = '0;
  logic                 beat_last = 1'b0;
  logic         [  2:0] log2 = 3'd2;
  scan_e                scan = ScanDiag;
  logic                 charge_valid;
  logic   [ChargeW-1:0] charge;
  logic   [       10:0] charge_nz;
  logic   [        2:0] charge_log2;
  logic                 stat_valid = 1'b0;
  tq_stat_t             stat = '0;
  logic         [  2:0] stat_log2 = 3'd2;
  logic                 pair_valid;
  tq_stat_t             pair_stat;
  logic         [  2:0] pair_log2;
  logic   [ChargeW-1:0] pair_charge;

  alr_md_charge u_charge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .beat_valid_i  (beat_valid),
      .beat_i        (beat),
      .beat_last_i   (beat_last),
      .log2_i        (log2),
      .scan_i        (scan),
      .charge_valid_o(charge_valid),
      .charge_o      (charge),
      .num_nz_o      (charge_nz),
      .log2_o        (charge_log2)
  );

  alr_md_pair u_pair (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .charge_valid_i(charge_valid),
      .charge_i      (charge),
      .charge_nz_i   (charge_nz),
      .charge_log2_i (charge_log2),
      .stat_valid_i  (stat_valid),
      .stat_i        (stat),
      .stat_log2_i   (stat_log2),
      .pair_valid_o  (pair_valid),
      .pair_stat_o   (pair_stat),
      .pair_log2_o   (pair_log2),
      .pair_charge_o (pair_charge)
  );

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, what);
  endtask

  always_ff @(posedge clk_i) cycle <= cycle + 1;

  // Scan positions as HEVC orders them (clause 6.5.3)
  function automatic void scan_position(input int kind, input int size, input int index,
                                        output int x, output int y);
    int i;
    int px;
    int py;
    if (kind == 1) begin
      x = index % size;
      y = index / size;
      return;
    end
    if (kind == 2) begin
      x = index / size;
      y = index % size;
      return;
    end
    i = 0;
    px = 0;
    py = 0;
    forever begin
      while (py >= 0) begin
        if (px < size && py < size) begin
          if (i == index) begin
            x = px;
            y = py;
            return;
          end
          i++;
        end
        py--;
        px++;
      end
      py = px;
      px = 0;
    end
  endfunction

  function automatic int prefix_of(input int v);
    int p;
    p = 0;
    while (p < 9 && v >= ((p < 4) ? p + 1 : (2 + ((p + 1) % 2)) << ((p + 1) / 2 - 1))) p++;
    return p;
  endfunction

  // Charge of a block in its scan, counted as the Bin guard section counts it
  function automatic int reference_charge(input int levels[32][32], input int size_log2,
                                          input int kind);
    int n;
    int sbs;
    int nsb;
    int lsb;
    int lp;
    int last_x;
    int last_y;
    int regular;
    int bypass;
    int sig;
    int coded;
    int first_empty;
    int first_only_dc;
    int only_dc[64];
    int px_l;
    int py_l;
    int pre_x;
    int pre_y;
    int suffix;
    n = 1 << size_log2;
    sbs = n / 4;
    nsb = sbs * sbs;
    lsb = -1;
    lp = 0;
    last_x = 0;
    last_y = 0;
    regular = 0;
    bypass = 0;
    coded = 0;
    first_empty = 1;
    first_only_dc = 0;
    for (int i = 0; i < nsb; i++) begin
      int xs;
      int ys;
      int count;
      int largest;
      int strings;
      int two_to_four;
      int last;
      scan_position(kind, sbs, i, xs, ys);
      count = 0;
      largest = 0;
      strings = 0;
      two_to_four = 0;
      last = 0;
      for (int p = 0; p < 16; p++) begin
        int xp;
        int yp;
        int a;
        scan_position(kind, 4, p, xp, yp);
        a = levels[4*ys+yp][4*xs+xp];
        a = (a < 0) ? -a : a;
        if (a == 0) continue;
        count++;
        last = p;
        if (a > largest) largest = a;
        if (a >= 2) begin
          strings += 1 + (a >= 5) + (a >= 11) + (a >= 35) + (a >= 131) + (a >= 515) +
              (a >= 2051) + (a >= 8195);
        end
        if (a >= 2 && a <= 4) two_to_four++;
      end
      only_dc[i] = (count == 1) && (last == 0);
      if (count == 0) continue;
      if (i == 0) begin
        first_empty = 0;
        first_only_dc = only_dc[0];
      end
      coded++;
      lsb = i;
      lp = last;
      scan_position(kind, 4, last, px_l, py_l);
      last_x = 4 * xs + px_l;
      last_y = 4 * ys + py_l;
      regular += ((count < 8) ? count : 8) + (largest > 1);
      bypass += (((count + 3) / 4 - 1 > 0) ? (count + 3) / 4 - 1 : 0) + strings +
          ((largest > 24) ? two_to_four + ((count > 8) ? count - 8 : 0) : 0) + ((count > 8) ? count - 8 : 0);
    end
    if (lsb < 0) return -1;
    sig = lp;
    for (int i = 0; i < lsb; i++) begin
      int xs;
      int ys;
      int any;
      scan_position(kind, sbs, i, xs, ys);
      any = 0;
      for (int r = 0; r < 4; r++)
      for (int c = 0; c < 4; c++) if (levels[4*ys+r][4*xs+c] != 0) any = 1;
      if (any) sig += 16 - only_dc[i];
    end
    if (lsb > 0) sig += first_empty ? 16 : first_only_dc;
    if (kind == 2) begin
      int t;
      t = last_x;
      last_x = last_y;
      last_y = t;
    end
    pre_x = prefix_of(last_x);
    pre_y = prefix_of(last_y);
    suffix = ((pre_x > 3) ? pre_x / 2 - 1 : 0) + ((pre_y > 3) ? pre_y / 2 - 1 : 0);
    regular += pre_x + (pre_x < 2 * size_log2 - 1) + pre_y + (pre_y < 2 * size_log2 - 1) +
        ((lsb > 1) ? lsb - 1 : 0) + sig;
    bypass += ((suffix + 3) / 4 - 1 > 0) ? (suffix + 3) / 4 - 1 : 0;
    return regular + bypass + ((nsb == 1) ? 6 : 9 + nsb) + 2 * (coded + first_empty);
  endfunction

  // One level: mostly two_to_four, with every threshold of the strings reached
  function automatic int draw_level(input int density, input int wide);
    int a;
    if ($urandom_range(0, 99) >= density) return 0;
    unique case ($urandom_range(0, 9))
      0, 1, 2, 3: a = 1;
      4, 5: a = $urandom_range(2, 4);
      6: a = $urandom_range(5, 30);
      7: a = wide ? $urandom_range(25, 40) : $urandom_range(2, 12);
      8: a = wide ? $urandom_range(100, 9000) : 1;
      default: a = wide ? $urandom_range(1, 32767) : $urandom_range(1, 3);
    endcase
    return $urandom_range(0, 1) ? a : -a;
  endfunction

  // Expected results in block order
  typedef struct {
    int charge;
    int nz;
    int log2;
    int sent;
  } expect_t;
  expect_t expected[$];
  expect_t pending_stats[$];
  int stat_due[$];
  int charges_seen = 0;
  int pairs_seen = 0;
  int late_stats = 0;
  int early_stats = 0;

  // The charge leaves a fixed number of cycles after the block's last beat
  int last_beat_cycles[$];

  always @(posedge clk_i) begin
    if (charge_valid && !clear) begin
      if (last_beat_cycles.size() == 0) begin
        fail("charge without a block");
      end else begin
        int sent;
        sent = last_beat_cycles.pop_front();
        if (cycle - sent != Latency) fail($sformatf("charge %0d cycles after the last beat",
                                                    cycle - sent));
      end
      charges_seen++;
    end
    if (pair_valid && !clear) begin
      expect_t e;
      if (expected.size() == 0) begin
        fail("pair without a block");
      end else begin
        e = expected.pop_front();
        if (e.charge >= 0 && int'(pair_charge) != e.charge)
          fail($sformatf("block %0d: charge %0d, expected %0d", pairs_seen, pair_charge, e.charge));
        if (int'(pair_stat.num_nz) != e.nz)
          fail($sformatf("block %0d: num_nz %0d, expected %0d", pairs_seen, pair_stat.num_nz, e.nz));
        if (int'(pair_log2) != e.log2)
          fail($sformatf("block %0d: log2 %0d, expected %0d", pairs_seen, pair_log2, e.log2));
      end
      pairs_seen++;
    end
  end

  // Statistics of each block, sooner or later than its charge
  initial begin
    forever begin
      @(posedge clk_i);
      #0.1;
      stat_valid = 1'b0;
      if (stat_due.size() != 0 && stat_due[0] <= cycle) begin
        expect_t e;
        void'(stat_due.pop_front());
        e = pending_stats.pop_front();
        stat_valid = 1'b1;
        stat = '0;
        stat.num_nz = 11'(e.nz);
        stat.cbf = (e.nz != 0);
        stat.abs_sum = 20'(e.nz);
        stat_log2 = 3'(e.log2);
      end
    end
  end

  task automatic send_block(input int size_log2, input int kind, input int density,
                            input int wide, input int empty_first);
    int levels[32][32];
    int n;
    int beats;
    int per_beat;
    int nz;
    expect_t e;
    n = 1 << size_log2;
    nz = 0;
    for (int y = 0; y < 32; y++) for (int x = 0; x < 32; x++) levels[y][x] = 0;
    for (int y = 0; y < n; y++)
    for (int x = 0; x < n; x++) begin
      levels[y][x] = draw_level(density, wide);
      if (empty_first && x < 4 && y < 4) levels[y][x] = 0;
      if (levels[y][x] != 0) nz++;
    end
    e.charge = reference_charge(levels, size_log2, kind);
    e.nz = nz;
    e.log2 = size_log2;
    expected.push_back(e);
    pending_stats.push_back(e);

    per_beat = (n * n < 32) ? n * n : 32;
    beats = (n * n + 31) / 32;
    for (int b = 0; b < beats; b++) begin
      while ($urandom_range(0, 5) == 0) begin
        beat_valid = 1'b0;
        @(posedge clk_i);
        #0.1;
      end
      beat_valid = 1'b1;
      beat = '0;
      for (int i = 0; i < per_beat; i++) begin
        int idx;
        idx = b * 32 + i;
        beat[i] = CoefW'(levels[idx/n][idx%n]);
      end
      beat_last = (b == beats - 1);
      log2 = 3'(size_log2);
      scan = scan_e'(kind);
      @(posedge clk_i);
      #0.1;
    end
    beat_valid = 1'b0;
    beat_last = 1'b0;
    last_beat_cycles.push_back(cycle - 1);

    // alr_tq's statistics come at least one cycle after the last level beat
    if ($urandom_range(0, 1)) begin
      stat_due.push_back(cycle + $urandom_range(0, 3));
      early_stats++;
    end else begin
      stat_due.push_back(cycle + Latency - 1 + $urandom_range(0, 4));
      late_stats++;
    end
    if (stat_due.size() > 1 && stat_due[stat_due.size()-1] < stat_due[stat_due.size()-2])
      stat_due[stat_due.size()-1] = stat_due[stat_due.size()-2];
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (4) @(posedge clk_i);
    #0.1;
    rst_ni = 1'b1;
    repeat (2) @(posedge clk_i);
    #0.1;

    for (int k = 0; k < NumBlocks; k++) begin
      int size_log2;
      int kind;
      int density;
      size_log2 = $urandom_range(2, 5);
      kind = 0;
      if (size_log2 <= 3) kind = $urandom_range(0, 2);
      unique case ($urandom_range(0, 5))
        0: density = 2;
        1: density = 10;
        2: density = 40;
        3: density = 90;
        4: density = 100;
        default: density = $urandom_range(0, 100);
      endcase
      send_block(size_log2, kind, density, $urandom_range(0, 3) == 0, $urandom_range(0, 5) == 0);
      // Blocks in flight stay within what alr_md allows in alr_tq's forward path
      while (expected.size() > 6) begin
        @(posedge clk_i);
        #0.1;
      end
    end
    repeat (40) @(posedge clk_i);
    #0.1;
    if (expected.size() != 0) fail($sformatf("%0d blocks never paired", expected.size()));

    // A soft reset drops the blocks in flight, charges and statistics alike
    for (int k = 0; k < 50; k++) begin
      send_block($urandom_range(2, 5), 0, 50, 0, 0);
      repeat ($urandom_range(0, 12)) @(posedge clk_i);
      #0.1;
      clear = 1'b1;
      expected.delete();
      pending_stats.delete();
      stat_due.delete();
      last_beat_cycles.delete();
      @(posedge clk_i);
      #0.1;
      clear = 1'b0;
      send_block($urandom_range(2, 5), $urandom_range(0, 2) * ($urandom_range(0, 1)), 30, 1, 0);
      repeat (30) @(posedge clk_i);
      #0.1;
      if (expected.size() != 0) fail("block after a soft reset never paired");
    end
    $display("blocks %0d, charges %0d, pairs %0d, statistics first %0d, charges first %0d",
             NumBlocks, charges_seen, pairs_seen, early_stats, late_stats);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #20ms;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
