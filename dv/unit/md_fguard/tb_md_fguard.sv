// Unit testbench of alr_md's frame-bit guard against a reference written from the Rate
// control rules (Frame-bit guard, Checks in alr_md)
`timescale 1ns / 1ps

module tb_md_fguard;
  import alr_pkg::*;
  import alr_md_pkg::*;

  localparam int NumCtus = 3000;
  localparam int ReadyLimit = 12;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1.25 clk_i = ~clk_i;

  // DUT ports
  logic                     clear = 1'b0;
  logic                     ctu_start = 1'b0;
  logic                     frame_first = 1'b0;
  logic         [     31:0] allow = '0;
  guard_terms_t             terms = '0;
  logic         [      4:0] num_cu = '0;
  logic                     ready;
  logic                     rewalk;
  logic                     whole;
  logic                     ctu_end = 1'b0;
  logic                     cu_start = 1'b0;
  logic                     intra_only = 1'b0;
  logic                     nxn = 1'b0;
  logic         [      4:0] cus_after = '0;
  logic                     final_pass = 1'b0;
  logic         [RateW-1:0] rate = '0;
  logic                     intra_choice = 1'b0;
  logic                     force_cu;
  logic                     cu_forced;
  logic                     ctu_forced;
  logic                     tu_valid = 1'b0;
  logic         [      2:0] tu_log2 = 3'd2;
  tq_stat_t                 tu_stat = '0;
  logic                     bin_fit = 1'b0;
  logic                     fit;

  alr_md_fguard u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .ctu_start_i  (ctu_start),
      .frame_first_i(frame_first),
      .allow_i      (allow),
      .terms_i      (terms),
      .num_cu_i     (num_cu),
      .ready_o      (ready),
      .rewalk_o     (rewalk),
      .whole_o      (whole),
      .ctu_end_i    (ctu_end),
      .cu_start_i   (cu_start),
      .intra_only_i (intra_only),
      .nxn_i        (nxn),
      .cus_after_i  (cus_after),
      .final_i      (final_pass),
      .rate_i       (rate),
      .intra_i      (intra_choice),
      .force_o      (force_cu),
      .cu_forced_o  (cu_forced),
      .ctu_forced_o (ctu_forced),
      .tu_valid_i   (tu_valid),
      .tu_log2_i    (tu_log2),
      .tu_stat_i    (tu_stat),
      .bin_fit_i    (bin_fit),
      .fit_o        (fit)
  );

  // Reference state, named as in the rules
  longint ref_history[3];
  longint ref_flight;
  longint ref_base;
  longint ref_used;
  bit     ref_forced;
  bit     ref_whole;
  bit     ref_cu_forced;
  bit     ref_first;

  int     errors = 0;
  int     seen_forced_cus = 0;
  int     seen_kept_cus = 0;
  int     seen_kept_tus = 0;
  int     seen_dropped_tus = 0;
  int     seen_whole_ctus = 0;
  int     seen_forced_ctus = 0;
  int     seen_rewalks = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $display("ERROR at %0t: %s", $time, what);
  endtask

  function automatic longint later_bits(input int after);
    return longint'(after) * longint'(terms.forced_cu);
  endfunction

  // Transform block bound of the Checks in alr_md, without the first-TU extra
  function automatic longint tu_bound(input int l, input int n, input int a);
    longint nsb;
    longint g;
    longint p;
    longint lg;
    longint s;
    longint r;
    longint regular;
    longint bypass;
    nsb = 4 ** (l - 2);
    g = (nsb < n) ? nsb : n;
    p = (nsb < n + 1) ? nsb : n + 1;
    lg = 0;
    while ((64'd1 << lg) <= a) lg++;
    s = (a < n * lg) ? a : n * lg;
    r = ((a > n) ? a - n : 0) + ((n > 8) ? n - 8 : 0);
    if (r > n) r = n;
    regular = 2 * (2 * l - 1) + ((nsb > 2) ? nsb - 2 : 0) + 16 * p + ((n < 8 * g) ? n : 8 * g) + g;
    bypass = 2 * (l - 2) + n + 8 * r + 2 * s;
    return 6 * regular + bypass;
  endfunction

  // One CU check
  task automatic ref_check(input longint x, input int after);
    bit over;
    over = ref_forced || (ref_flight + ref_base + ref_used + x + later_bits(after) >
                          longint'(allow));
    ref_cu_forced = over;
    if (over) begin
      ref_forced = 1;
      ref_used += longint'(terms.forced_cu);
      seen_forced_cus++;
    end else begin
      ref_used += x;
      seen_kept_cus++;
    end
  endtask

  // One final TU; the check result is compared in its second cycle
  task automatic run_tu(input int after);
    bit expect_fit;
    longint t;
    tu_valid = 1'b1;
    tu_stat = '0;
    tu_stat.cbf = ($urandom_range(0, 3) != 0);
    tu_stat.num_nz = 11'($urandom_range(0, 3) == 0 ? $urandom_range(0, 1024) : $urandom_range(0, 20));
    tu_stat.abs_sum = 20'($urandom_range(0, 3) == 0 ? $urandom_range(0, 20'hFFFFF) :
                          $urandom_range(0, 60));
    tu_log2 = 3'($urandom_range(2, 5));
    t = tu_bound(int'(tu_log2), int'(tu_stat.num_nz), int'(tu_stat.abs_sum)) +
        (ref_first ? 124 : 0);
    @(posedge clk_i);
    #0.1;
    tu_valid = 1'b0;
    bin_fit = ($urandom_range(0, 7) != 0);
    expect_fit = !ref_cu_forced && !ref_forced &&
        (ref_flight + ref_base + ref_used + t + later_bits(after) <= longint'(allow));
    #0.1;
    if (fit !== expect_fit)
      fail($sformatf(
           "TU fit %0b, expected %0b (L %0d N %0d A %0d bound %0d, used %0d, dut used %0d need %0d)",
           fit, expect_fit, tu_log2, tu_stat.num_nz, tu_stat.abs_sum, t, ref_used, u_dut.used_q,
           u_dut.res_first_q ? u_dut.tu_need_first_q : u_dut.tu_need_q));
    if (tu_stat.cbf && !ref_cu_forced) begin
      if (!expect_fit) begin
        ref_forced = 1;
        seen_dropped_tus++;
      end else if (bin_fit) begin
        ref_used += t;
        ref_first = 0;
        seen_kept_tus++;
      end
    end
    @(posedge clk_i);
    #0.1;
    repeat ($urandom_range(1, 3)) @(posedge clk_i);
    #0.1;
  endtask

  task automatic run_cu(input bit intra_cu, input int after);
    longint x;
    cu_start = 1'b1;
    intra_only = intra_cu;
    nxn = $urandom_range(0, 1);
    cus_after = 5'(after);
    ref_first = 1;
    #0.1;
    if (intra_cu) begin
      ref_check(6 * (nxn ? 28 : 10) + 36, after);
    end
    @(posedge clk_i);
    #0.1;
    cu_start = 1'b0;
    nxn = $urandom_range(0, 1);
    repeat (4) @(posedge clk_i);
    #0.1;
    if (!intra_cu) begin
      // Evaluation, then the decision and the first cycles of the final pass
      repeat ($urandom_range(0, 3)) @(posedge clk_i);
      #0.1;
      rate = RateW'($urandom_range(0, 9) == 0 ? $urandom_range(2, 4000) : $urandom_range(2, 60));
      intra_choice = $urandom_range(0, 3) == 0;
      x = 6 * longint'(rate) + (intra_choice ? 36 : 0);
      @(posedge clk_i);
      #0.1;
      if (force_cu !== (ref_forced || (ref_flight + ref_base + ref_used + x + later_bits(after) >
                                       longint'(allow))))
        fail("inter-allowed CU check before the final pass");
      ref_check(x, after);
      final_pass = 1'b1;
      repeat (2) @(posedge clk_i);
      #0.1;
      repeat ($urandom_range(0, 3)) @(posedge clk_i);
      #0.1;
      final_pass = 1'b0;
      rate = RateW'($urandom_range(2, 120));
      intra_choice = $urandom_range(0, 1);
    end
    if (cu_forced !== ref_cu_forced) fail("CU verdict");
    repeat ($urandom_range(0, 5)) run_tu(after);
    if (cu_forced !== ref_cu_forced) fail("CU verdict at its end");
    if (ctu_forced !== ref_forced) fail("CTU verdict");
  endtask

  function automatic guard_terms_t draw_terms();
    guard_terms_t d;
    bit row_first;
    bit row_last;
    d.sao_max = GuardTermW'($urandom_range(0, 2) == 0 ? 0 : $urandom_range(0, 1) ? 137 : 425);
    d.sao_off = GuardTermW'((d.sao_max != 0) ? 24 : 0);
    d.forced_cu = GuardTermW'($urandom_range(0, 1) ? 41 : 53);
    row_first = ($urandom_range(0, 3) == 0);
    row_last = ($urandom_range(0, 3) == 0);
    d.fixed = GuardTermW'((row_last ? 16 : 1) + (!row_first ? 0 : $urandom_range(0, 4) == 0 ? 800 :
                                                 $urandom_range(0, 1) ? 96 : 64));
    d.forced_ctu = GuardTermW'(int'(d.fixed) + int'(d.sao_off) + 41 * $urandom_range(1, 6));
    return d;
  endfunction

  initial begin
    int num_cus;
    int waited;
    bit intra_ctu;
    repeat (3) @(posedge clk_i);
    #0.1;
    rst_ni = 1'b1;
    repeat (2) @(posedge clk_i);
    #0.1;
    for (int n = 0; n < NumCtus; n++) begin
      frame_first = (n == 0) || ($urandom_range(0, 40) == 0);
      terms = draw_terms();
      num_cus = $urandom_range(1, 16);
      num_cu = 5'(num_cus);
      allow = 32'($urandom_range(0, 12) == 0 ? 32'hFFFF_FFFF : $urandom_range(0, 6000));
      ctu_start = 1'b1;
      @(posedge clk_i);
      #0.1;
      ctu_start = 1'b0;
      if (frame_first) ref_history = '{0, 0, 0};
      ref_flight = ref_history[0] + ref_history[1] + ref_history[2];
      ref_base = longint'(terms.sao_max) + 30 + longint'(terms.fixed);
      ref_used = 0;
      ref_cu_forced = 0;
      ref_whole = (ref_flight + longint'(terms.sao_off) + 30 + longint'(terms.fixed) +
                   longint'(num_cus) * longint'(terms.forced_cu) > longint'(allow));
      ref_forced = ref_whole;

      // Start verdict, with the list walked again when the CTU is forced whole
      waited = 0;
      while (!ready && waited < ReadyLimit) begin
        if (rewalk) begin
          seen_rewalks++;
          if (!ref_whole) fail("walk again of a CTU not forced whole");
          num_cus = $urandom_range(1, 6);
          num_cu = 5'(num_cus);
        end
        @(posedge clk_i);
        #0.1;
        waited++;
      end
      if (!ready) fail("no start verdict");
      if (whole !== ref_whole) fail($sformatf("whole %0b, expected %0b", whole, ref_whole));
      if (ref_whole) seen_whole_ctus++;

      intra_ctu = ($urandom_range(0, 4) == 0);
      for (int c = 0; c < num_cus; c++) run_cu(intra_ctu, num_cus - 1 - c);
      if (ref_forced) seen_forced_ctus++;

      // The CTU leaves its bound for the next three
      ctu_end = 1'b1;
      @(posedge clk_i);
      #0.1;
      ctu_end = 1'b0;
      ref_history[2] = ref_history[1];
      ref_history[1] = ref_history[0];
      ref_history[0] = ref_whole ? longint'(terms.forced_ctu) :
          ref_used + 30 + longint'(terms.fixed) + (ref_forced ? terms.sao_off : terms.sao_max);
      repeat ($urandom_range(1, 3)) @(posedge clk_i);
      #0.1;
    end
    $display("CUs kept %0d, forced %0d; TUs kept %0d, dropped %0d; CTUs forced %0d, whole %0d of %0d",
             seen_kept_cus, seen_forced_cus, seen_kept_tus, seen_dropped_tus, seen_forced_ctus,
             seen_whole_ctus, NumCtus);
    if (seen_forced_cus == 0 || seen_dropped_tus == 0 || seen_kept_cus == 0 ||
        seen_kept_tus == 0 || seen_whole_ctus == 0 || seen_rewalks != seen_whole_ctus ||
        seen_forced_ctus == seen_whole_ctus)
      fail("a case was never reached");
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
