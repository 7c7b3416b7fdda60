// Bin guard: bounds the S4 cycles of every kept TU against the slot budget.
// Stage 1 takes a block's charge, counted from its levels, with its
// statistics, and stage 2 keeps the block only when that charge, the
// residual-free syntax of the CUs still to come and the CTU's reserve fit in
// the budget. A block that fails here alone is a drop, and drops raise the
// pressure offset that later CTUs of the picture type add to their QP target.
`include "alr_assert.svh"

module alr_md_guard
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // CTU place, picture type and format
    input logic intra_picture_i,
    input logic main10_i,
    input logic sao_i,
    input logic row_first_i,
    input logic row_zero_i,
    input logic row_last_i,

    input logic       ctu_start_i,
    input logic       ctu_end_i,
    input logic       cu_start_i,
    input logic [4:0] cus_after_i,

    input  logic                   tu_valid_i,
    input  tq_stat_t               tu_stat_i,
    input  logic     [ChargeW-1:0] tu_cycles_i,
    input  logic                   bits_fit_i,
    output logic                   fits_o,
    output logic                   keep_valid_o,
    output logic                   keep_o,

    output logic [PressureW-1:0] offset_o,
    output logic [   GuardW-1:0] bound_o
);

  localparam int unsigned WideW = 24;
  localparam int unsigned CuCyclesP = 93;
  localparam int unsigned CuCyclesI = 38;

  // Largest residual-free CU of the picture
  logic [WideW-1:0] cu_cycles;

  assign cu_cycles = intra_picture_i ? WideW'(CuCyclesI) : WideW'(CuCyclesP);

  // Reserve of the CTU
  logic [ReserveW-1:0] reserve_d;
  logic [ReserveW-1:0] reserve_q;

  always_comb begin
    logic [ReserveW-1:0] start;
    logic [ReserveW-1:0] sao;
    logic [ReserveW-1:0] tail;
    if (!row_first_i) begin
      start = ReserveW'(ReserveStartCtu);
    end else if (!row_zero_i) begin
      start = ReserveW'(ReserveStartRow);
    end else begin
      start = intra_picture_i ? ReserveW'(ReserveStartI) : ReserveW'(ReserveStartP);
    end
    sao = !sao_i ? '0 : main10_i ? ReserveW'(ReserveSaoMain10) : ReserveW'(ReserveSaoMain);
    tail = row_last_i ? ReserveW'(ReserveTailRow) : ReserveW'(ReserveTailCtu);
    reserve_d = start + sao + tail + ReserveW'(ReserveFixed + ReserveMargin);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_q <= '0;
    end else if (ctu_start_i) begin
      reserve_q <= reserve_d;
    end
  end

  // Stage 1: the block's charge and coded flag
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
        cycles_q <= WideW'(tu_cycles_i);
      end
    end
  end

  // Stage 2: fit against the budget and count what is kept
  logic [WideW-1:0] used_q;
  logic [WideW-1:0] cus_q;
  logic [WideW-1:0] after_q;
  logic             fits;
  logic             drop;

  assign fits = (used_q + cycles_q + after_q + WideW'(reserve_q)) <= WideW'(GuardBudget);
  assign drop = stage1_q && cbf_q && bits_fit_i && !fits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      cus_q <= '0;
      after_q <= '0;
      keep_valid_o <= 1'b0;
      keep_o <= 1'b0;
    end else if (clear_i || ctu_start_i) begin
      used_q <= '0;
      cus_q <= '0;
      after_q <= '0;
      keep_valid_o <= 1'b0;
      keep_o <= 1'b0;
    end else begin
      keep_valid_o <= stage1_q;
      if (cu_start_i) begin
        used_q  <= used_q + cu_cycles;
        cus_q   <= cus_q + cu_cycles;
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
  assign bound_o = GuardW'(used_q + WideW'(reserve_q));

  // Bin pressure, one offset per picture type
  logic [          1:0][PressureW-1:0] pressure_q;
  logic [PressureW-1:0]                ctu_offset_q;
  logic                                ctu_intra_q;
  logic                                dropped_q;
  logic [PressureW-1:0]                offset_next;
  logic                                ease;

  // The block charges took at most half the room that the CU charges and the
  // reserve left
  assign ease = ((used_q - cus_q) << 1) <= WideW'(GuardBudget) - WideW'(reserve_q) - cus_q;

  always_comb begin
    offset_next = ctu_offset_q;
    if (dropped_q || drop) begin
      if (ctu_offset_q != PressureW'(PressureMax)) begin
        offset_next = ctu_offset_q + PressureW'(1);
      end
    end else if (ctu_offset_q != '0 && ease) begin
      offset_next = ctu_offset_q - PressureW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pressure_q <= '0;
      ctu_offset_q <= '0;
      ctu_intra_q <= 1'b0;
      dropped_q <= 1'b0;
    end else if (clear_i) begin
      pressure_q <= '0;
      ctu_offset_q <= '0;
      ctu_intra_q <= 1'b0;
      dropped_q <= 1'b0;
    end else if (ctu_start_i) begin
      ctu_offset_q <= pressure_q[intra_picture_i];
      ctu_intra_q <= intra_picture_i;
      dropped_q <= 1'b0;
    end else begin
      if (drop) begin
        dropped_q <= 1'b1;
      end
      if (ctu_end_i) begin
        pressure_q[ctu_intra_q] <= offset_next;
      end
    end
  end

  assign offset_o = ctu_offset_q;

  logic unused_stat;
  assign unused_stat = ^{tu_stat_i.distortion, tu_stat_i.pzb, tu_stat_i.num_nz, tu_stat_i.abs_sum};

  `ALR_ASSERT(guard_no_cu_during_tu, !(cu_start_i && stage1_q))
  `ALR_ASSERT(guard_used_in_budget, used_q + WideW'(reserve_q) <= WideW'(GuardBudget))
  `ALR_ASSERT(guard_end_settled, ctu_end_i |-> !stage1_q && !tu_valid_i)
  `ALR_ASSERT(guard_pressure_range,
              pressure_q[0] <= PressureW'(PressureMax) && pressure_q[1] <= PressureW'(PressureMax))
  `ALR_ASSERT(
      guard_reserve_range,
      ctu_start_i |-> reserve_d <= ReserveW'(ReserveStartI + ReserveSaoMain10 + ReserveFixed + ReserveTailRow + ReserveMargin))

endmodule
