// Unit testbench of alr_md's frame-bit guard against a reference written from the Rate
// control rules (Frame-bit guard, Estimate in alr_md)
`timescale 1ns / 1ps

module tb_md_fguard;
  import alr_pkg::*;
  import alr_md_pkg::*;

  localparam int NumCtus = 3000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1.25 clk_i = ~clk_i;

  // DUT ports
  logic                 clear = 1'b0;
  logic                 ctu_start = 1'b0;
  logic                 row_first = 1'b0;
  logic     [     31:0] allow = '0;
  logic                 cu_start = 1'b0;
  logic                 intra_only = 1'b0;
  logic                 nxn = 1'b0;
  logic     [      4:0] cus_after = '0;
  logic                 final_pass = 1'b0;
  logic     [RateW-1:0] rate = '0;
  logic                 force_cu;
  logic                 cu_forced;
  logic                 ctu_forced;
  logic                 tu_valid = 1'b0;
  logic                 tu_chroma = 1'b0;
  logic     [      2:0] tu_log2 = 3'd2;
  tq_stat_t             tu_stat = '0;
  logic                 bin_fit = 1'b0;
  logic                 fit;

  alr_md_fguard u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .ctu_start_i (ctu_start),
      .row_first_i (row_first),
      .allow_i     (allow),
      .cu_start_i  (cu_start),
      .intra_only_i(intra_only),
      .nxn_i       (nxn),
      .cus_after_i (cus_after),
      .final_i     (final_pass),
      .rate_i      (rate),
      .force_o     (force_cu),
      .cu_forced_o (cu_forced),
      .ctu_forced_o(ctu_forced),
      .tu_valid_i  (tu_valid),
      .tu_chroma_i (tu_chroma),
      .tu_log2_i   (tu_log2),
      .tu_stat_i   (tu_stat),
      .bin_fit_i   (bin_fit),
      .fit_o       (fit)
  );

  // Reference state, named as in the rules
  longint ref_e;
  bit     ref_forced;
  bit     ref_cu_forced;

  int     errors = 0;
  int     seen_forced_cus = 0;
  int     seen_kept_cus = 0;
  int     seen_dropped_tus = 0;
  int     seen_charged_tus = 0;
  int     seen_forced_ctus = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $display("ERROR at %0t: %s", $time, what);
  endtask

  // One CU check: forced when forced or e + R + 2 * after > bit_allow
  task automatic ref_check(input longint r, input int after);
    bit over;
    over = ref_forced || (ref_e + r + 2 * after > longint'(allow));
    ref_cu_forced = over;
    if (over) begin
      ref_forced = 1;
      seen_forced_cus++;
    end else begin
      ref_e += r;
      seen_kept_cus++;
    end
  endtask

  // One final TU; the check result is compared in its second cycle
  task automatic run_tu(input bit intra_cu, input int after);
    bit charged;
    bit expect_fit;
    longint t;
    longint blocks;
    tu_valid = 1'b1;
    tu_chroma = $urandom_range(0, 1);
    tu_stat = '0;
    tu_stat.cbf = ($urandom_range(0, 3) != 0);
    tu_stat.num_nz = 11'($urandom_range(0, 20));
    tu_stat.abs_sum = 20'($urandom_range(0, 60));
    tu_log2 = 3'($urandom_range(2, 5));
    charged = tu_chroma || intra_cu;
    blocks = 4 ** (int'(tu_log2) - 2);
    if (tu_stat.num_nz < blocks) blocks = tu_stat.num_nz;
    blocks = 8 * blocks;
    t = 5 + 2 * longint'(tu_stat.num_nz) + longint'(tu_stat.abs_sum) + blocks;
    @(posedge clk_i);
    #0.1;
    tu_valid = 1'b0;
    bin_fit = ($urandom_range(0, 7) != 0);
    expect_fit = !ref_cu_forced &&
        !(charged && (ref_forced || ref_e + t + 2 * after > longint'(allow)));
    #0.1;
    if (fit !== expect_fit) fail($sformatf("TU fit %0b, expected %0b", fit, expect_fit));
    if (charged && tu_stat.cbf) begin
      seen_charged_tus++;
      if (!expect_fit) begin
        ref_forced = 1;
        seen_dropped_tus++;
      end else if (bin_fit) begin
        ref_e += t;
      end
    end else if (tu_stat.cbf && !ref_cu_forced && bin_fit) begin
      ref_e += blocks;
    end
    @(posedge clk_i);
    #0.1;
    repeat ($urandom_range(0, 2)) @(posedge clk_i);
    #0.1;
  endtask

  task automatic run_cu(input bit intra_cu, input int after);
    longint r;
    cu_start = 1'b1;
    intra_only = intra_cu;
    nxn = $urandom_range(0, 1);
    cus_after = 5'(after);
    #0.1;
    if (intra_cu) begin
      ref_check(nxn ? 28 : 10, after);
    end
    @(posedge clk_i);
    #0.1;
    cu_start = 1'b0;
    nxn = $urandom_range(0, 1);
    if (!intra_cu) begin
      // Evaluation, then the decision and the first cycles of the final pass
      repeat ($urandom_range(1, 4)) @(posedge clk_i);
      #0.1;
      rate = RateW'($urandom_range(2, 120));
      r = longint'(rate);
      @(posedge clk_i);
      #0.1;
      if (force_cu !== (ref_forced || ref_e + r + 2 * after > longint'(allow)))
        fail("inter-allowed CU check before the final pass");
      ref_check(r, after);
      final_pass = 1'b1;
      repeat (2) @(posedge clk_i);
      #0.1;
      repeat ($urandom_range(0, 3)) @(posedge clk_i);
      #0.1;
      final_pass = 1'b0;
      rate = RateW'($urandom_range(2, 120));
    end
    if (cu_forced !== ref_cu_forced) fail("CU verdict");
    repeat ($urandom_range(0, 5)) run_tu(intra_cu, after);
    if (cu_forced !== ref_cu_forced) fail("CU verdict at its end");
    if (ctu_forced !== ref_forced) fail("CTU verdict");
  endtask

  initial begin
    int num_cus;
    bit intra_ctu;
    repeat (3) @(posedge clk_i);
    #0.1;
    rst_ni = 1'b1;
    repeat (2) @(posedge clk_i);
    #0.1;
    for (int n = 0; n < NumCtus; n++) begin
      ctu_start = 1'b1;
      row_first = ($urandom_range(0, 3) == 0);
      allow = 32'($urandom_range(0, 8) == 0 ? 32'hFFFF_FFFF : $urandom_range(8, 400));
      @(posedge clk_i);
      #0.1;
      ctu_start = 1'b0;
      ref_e = row_first ? 80 : 0;
      ref_forced = 0;
      ref_cu_forced = 0;
      intra_ctu = ($urandom_range(0, 4) == 0);
      num_cus = $urandom_range(1, 16);
      for (int c = 0; c < num_cus; c++) run_cu(intra_ctu, num_cus - 1 - c);
      if (ref_forced) seen_forced_ctus++;
      repeat ($urandom_range(1, 3)) @(posedge clk_i);
      #0.1;
    end
    $display("CUs kept %0d, forced %0d; charged TUs %0d, dropped %0d; CTUs forced %0d of %0d",
             seen_kept_cus, seen_forced_cus, seen_charged_tus, seen_dropped_tus, seen_forced_ctus,
             NumCtus);
    if (seen_forced_cus == 0 || seen_dropped_tus == 0 || seen_kept_cus == 0)
      fail("a case was never reached");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #5ms;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
