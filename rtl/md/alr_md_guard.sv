// Bin guard: bounds the S4 cycles of every kept TU against the slot budget
`include "alr_assert.svh"

module alr_md_guard
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic       ctu_start_i,
    input logic       cu_start_i,
    input logic [4:0] cus_after_i,

    input  logic           tu_valid_i,
    input  logic     [2:0] tu_log2_i,
    input  tq_stat_t       tu_stat_i,
    output logic           keep_valid_o,
    output logic           keep_o,

    output logic [GuardW-1:0] bound_o
);

  localparam int unsigned WideW = 24;

  // Stage 1: bins of the TU
  logic [10:0] num_nz;
  logic [19:0] abs_sum;
  logic [6:0] nsb;
  logic [10:0] coded_sb;
  logic [4:0] abs_bits;
  logic [WideW-1:0] regular_d;
  logic [WideW-1:0] bypass_d;

  assign num_nz = tu_stat_i.num_nz;
  assign abs_sum = tu_stat_i.abs_sum;
  assign nsb = (tu_log2_i <= 3'd2) ? 7'd1 : 7'(1 << (2 * tu_log2_i - 3'd4));
  assign coded_sb = (num_nz < 11'(nsb)) ? num_nz : 11'(nsb);

  always_comb begin
    logic [WideW-1:0] spread;
    abs_bits = '0;
    for (int b = 0; b < 20; b++) begin
      if (abs_sum[b]) begin
        abs_bits = 5'(b + 1);
      end
    end
    spread = WideW'(num_nz) * WideW'(abs_bits);
    regular_d = WideW'(2 * (2 * 32'(tu_log2_i) - 1)) + WideW'(nsb) + (WideW'(coded_sb) << 4) +
        WideW'(num_nz) + WideW'(coded_sb) + WideW'(2);
    bypass_d = WideW'(2 * (32'(tu_log2_i) - 2)) + WideW'(15) * WideW'(num_nz) +
        ((WideW'(abs_sum) < spread) ? (WideW'(abs_sum) << 1) : (spread << 1));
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
        cycles_q <= regular_d + ((bypass_d + WideW'(3)) >> 2);
      end
    end
  end

  // Stage 2: fit against the budget and count what is kept
  logic [WideW-1:0] used_q;
  logic [WideW-1:0] after_q;
  logic             fits;

  assign fits = (used_q + cycles_q + after_q + WideW'(GuardReserve)) <= WideW'(GuardBudget);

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
        used_q  <= used_q + WideW'(GuardCuCycles);
        after_q <= WideW'(cus_after_i) * WideW'(GuardCuCycles);
      end
      if (stage1_q) begin
        keep_o <= cbf_q && fits;
        if (cbf_q && fits) begin
          used_q <= used_q + cycles_q;
        end
      end
    end
  end

  assign bound_o = GuardW'(used_q + WideW'(GuardReserve));

  logic unused_stat;
  assign unused_stat = ^{tu_stat_i.distortion, tu_stat_i.pzb};

  `ALR_ASSERT(guard_no_cu_during_tu, !(cu_start_i && stage1_q))
  `ALR_ASSERT(guard_used_in_budget, used_q + WideW'(GuardReserve) <= WideW'(GuardBudget))

endmodule
