// Bin guard: bounds the S4 cycles of every kept TU against the slot budget.
// Stage 1 turns a block's statistics into an upper bound on the coder
// commands and binarizer idle cycles that alr_cabac spends on it, and stage 2
// keeps the block only when that bound, the residual-free syntax of the CUs
// still to come and the CTU reserve fit in the budget.
`include "alr_assert.svh"

module alr_md_guard
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic       intra_picture_i,
    input logic       ctu_start_i,
    input logic       cu_start_i,
    input logic [4:0] cus_after_i,

    input  logic           tu_valid_i,
    input  logic     [2:0] tu_log2_i,
    input  tq_stat_t       tu_stat_i,
    input  logic           bits_fit_i,
    output logic           fits_o,
    output logic           keep_valid_o,
    output logic           keep_o,

    output logic [GuardW-1:0] bound_o
);

  localparam int unsigned WideW = 24;
  localparam int unsigned CuCyclesP = 93;
  localparam int unsigned CuCyclesI = 38;
  localparam int unsigned Reserve = 400;

  // Largest residual-free CU of the picture
  logic [WideW-1:0] cu_cycles;

  assign cu_cycles = intra_picture_i ? WideW'(CuCyclesI) : WideW'(CuCyclesP);

  // Stage 1: cycles of the block
  logic [     10:0] num_nz;
  logic [     19:0] abs_sum;
  logic [      6:0] nsb;
  logic [     11:0] coded_sb;
  logic [     11:0] processed_sb;
  logic [     11:0] greater1;
  logic [     11:0] remaining;
  logic [      4:0] abs_bits;
  logic [WideW-1:0] regular_d;
  logic [WideW-1:0] bypass_d;
  logic [WideW-1:0] idle_d;

  assign num_nz = tu_stat_i.num_nz;
  assign abs_sum = tu_stat_i.abs_sum;
  assign nsb = (tu_log2_i <= 3'd2) ? 7'd1 : 7'(1 << (2 * tu_log2_i - 3'd4));
  assign coded_sb = (12'(num_nz) < 12'(nsb)) ? 12'(num_nz) : 12'(nsb);
  assign processed_sb = (12'(num_nz) + 12'd1 < 12'(nsb)) ? 12'(num_nz) + 12'd1 : 12'(nsb);
  assign greater1 = (12'(num_nz) < (coded_sb << 3)) ? 12'(num_nz) : (coded_sb << 3);

  // Levels that can code coeff_abs_level_remaining: those above 1, and those
  // past the eighth of their sub-block
  always_comb begin
    logic [20:0] above_one;
    logic [20:0] past_eighth;
    logic [20:0] either;
    above_one = (abs_sum > 20'(num_nz)) ? 21'(abs_sum - 20'(num_nz)) : '0;
    past_eighth = (num_nz > 11'd8) ? 21'(num_nz - 11'd8) : '0;
    either = above_one + past_eighth;
    remaining = (either < 21'(num_nz)) ? 12'(either) : 12'(num_nz);
  end

  always_comb begin
    logic [WideW-1:0] spread;
    logic [WideW-1:0] level_bits;
    logic [WideW-1:0] csbf;
    logic [WideW-1:0] suffix;
    logic [WideW-1:0] signs;
    abs_bits = '0;
    for (int b = 0; b < 20; b++) begin
      if (abs_sum[b]) begin
        abs_bits = 5'(b + 1);
      end
    end
    spread = WideW'(num_nz) * WideW'(abs_bits);
    level_bits = (WideW'(abs_sum) < spread) ? WideW'(abs_sum) : spread;
    csbf = (nsb > 7'd2) ? WideW'(nsb - 7'd2) : '0;
    suffix = WideW'(tu_log2_i == 3'd5);
    signs = (num_nz != '0) ? (WideW'(num_nz) - WideW'(1)) >> 2 : '0;

    // Last position, coded sub-block flags, significance, greater-1 and greater-2
    regular_d = WideW'(4 * 32'(tu_log2_i) - 2) + csbf + (WideW'(processed_sb) << 4) +
        WideW'(greater1) + WideW'(coded_sb);

    // Bypass-only commands: last suffix, signs and remaining-level strings, less
    // the first group of each, which rides on a regular bin
    bypass_d = suffix + signs + WideW'(remaining) + ((level_bits + WideW'(remaining)) >> 1);

    // Binarizer idle cycles of a coded block
    idle_d = (nsb == 7'd1) ? WideW'(6) + (WideW'(processed_sb) << 1) :
        WideW'(9) + WideW'(nsb) + (WideW'(processed_sb) << 1);
  end

  logic             stage1_q;
  logic             cbf_q;
  logic [WideW-1:0] cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q <= 1'b0;
      cbf_q <= 1'b0;
      cycles_q <= '0;
    end else if (clear_i) begin
      stage1_q <= 1'b0;
    end else begin
      stage1_q <= tu_valid_i;
      if (tu_valid_i) begin
        cbf_q <= tu_stat_i.cbf;
        cycles_q <= regular_d + bypass_d + idle_d;
      end
    end
  end

  // Stage 2: fit against the budget and count what is kept
  logic [WideW-1:0] used_q;
  logic [WideW-1:0] after_q;
  logic             fits;

  assign fits = (used_q + cycles_q + after_q + WideW'(Reserve)) <= WideW'(GuardBudget);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      after_q <= '0;
      keep_valid_o <= 1'b0;
      keep_o <= 1'b0;
    end else if (clear_i || ctu_start_i) begin
      used_q <= '0;
      after_q <= '0;
      keep_valid_o <= 1'b0;
      keep_o <= 1'b0;
    end else begin
      keep_valid_o <= stage1_q;
      if (cu_start_i) begin
        used_q  <= used_q + cu_cycles;
        after_q <= WideW'(cus_after_i) * cu_cycles;
      end
      if (stage1_q) begin
        keep_o <= cbf_q && fits && bits_fit_i;
        if (cbf_q && fits && bits_fit_i) begin
          used_q <= used_q + cycles_q;
        end
      end
    end
  end

  assign fits_o  = fits;
  assign bound_o = GuardW'(used_q + WideW'(Reserve));

  logic unused_stat;
  assign unused_stat = ^{tu_stat_i.distortion, tu_stat_i.pzb};

  `ALR_ASSERT(guard_no_cu_during_tu, !(cu_start_i && stage1_q))
  `ALR_ASSERT(guard_used_in_budget, used_q + WideW'(Reserve) <= WideW'(GuardBudget))

endmodule
