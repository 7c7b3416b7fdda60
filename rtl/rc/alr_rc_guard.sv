// Frame-bit allowance of the CTU in S1. The cap of the picture, less the bits
// known so far, the allowances of the three CTUs still in flight and a small
// reserve for every later CTU and row header, is what is free, and each CTU
// may take a quarter of it. The result is ready four cycles after the slot.
`include "alr_assert.svh"

module alr_rc_guard
  import alr_pkg::*;
(
    // Only the rate-control fields of the configuration are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              clear_i,
    input  alr_pkg::frame_cfg_t               cfg_i,
    input  logic                              start_i,
    input  logic                              first_i,
    input  logic                [CtuIdxW-1:0] ctu_idx_i,
    input  logic                [CtuRowW-1:0] ctu_y_i,
    input  logic                              use_bits_i,
    input  logic                [       31:0] bits_i,
    output logic                [       31:0] allow_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SumW = 48;
  localparam int unsigned CtuReserve = 8;
  localparam int unsigned RowReserve = 80;

  typedef logic signed [SumW-1:0] sum_t;

  logic fixed_mode;
  logic vbr_mode;

  assign vbr_mode   = (cfg_i.rc_mode == RcVbr);
  assign fixed_mode = !vbr_mode && (cfg_i.rc_mode != RcCbr);

  // Picture cap and CTU count
  sum_t cap_q;
  logic [CtuIdxW:0] num_ctus_q;

  always_ff @(posedge clk_i) begin
    cap_q <= vbr_mode ? sum_t'(cfg_i.rc_peak_bits) :
             sum_t'(cfg_i.rc_frame_bits) + (sum_t'(cfg_i.rc_frame_bits) >>> 2);
    num_ctus_q <= (CtuIdxW + 1)'(cfg_i.ctu_cols) * (CtuIdxW + 1)'(cfg_i.ctu_rows);
  end

  // Stage 1: bits known so far and the later reserve
  logic [3:0] stage_q;
  sum_t spent_q;
  sum_t reserve_q;
  logic [2:0][31:0] inflight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spent_q <= '0;
    end else if (clear_i) begin
      spent_q <= '0;
    end else if (start_i) begin
      spent_q <= (first_i ? '0 : spent_q) + (use_bits_i ? sum_t'(bits_i) : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      logic [  CtuIdxW:0] later_ctus;
      logic [CtuRowW-1:0] later_rows;
      later_ctus = num_ctus_q - (CtuIdxW + 1)'(ctu_idx_i);
      later_rows = cfg_i.ctu_rows - ctu_y_i - 1'b1;
      reserve_q <= sum_t'(later_ctus) * sum_t'(CtuReserve) +
                   sum_t'(later_rows) * sum_t'(RowReserve);
    end
  end

  // Stage 2: the two partial sums
  sum_t known_q;
  sum_t flight_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[0]) begin
      known_q  <= cap_q - spent_q - reserve_q;
      flight_q <= sum_t'(inflight_q[0]) + sum_t'(inflight_q[1]) + sum_t'(inflight_q[2]);
    end
  end

  // Stage 3: free bits
  sum_t free_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[1]) begin
      free_q <= known_q - flight_q;
    end
  end

  // Stage 4: allowance, and the shift of the in-flight allowances
  logic [31:0] allow;
  logic [31:0] allow_q;
  logic saturate;

  assign saturate = (free_q >= 0) && ((free_q >>> 2) >= sum_t'(32'hFFFF_FFF8));

  always_comb begin
    if (fixed_mode || saturate) begin
      allow = '1;
    end else if (free_q < 0) begin
      allow = 32'(CtuReserve);
    end else begin
      allow = free_q[33:2] + 32'(CtuReserve);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      inflight_q <= '0;
      allow_q <= '1;
    end else if (clear_i) begin
      stage_q <= '0;
      inflight_q <= '0;
      allow_q <= '1;
    end else begin
      stage_q <= {stage_q[2:0], start_i};
      if (start_i && first_i) begin
        inflight_q <= '0;
      end
      if (stage_q[2]) begin
        allow_q <= allow;
        inflight_q <= {inflight_q[1:0], allow};
      end
    end
  end

  assign allow_o = allow_q;

  `ALR_ASSERT(guard_one_ctu, stage_q[0] |-> !start_i)
  `ALR_ASSERT_KNOWN(guard_allow_known, stage_q[3] ? allow_o : '0)

endmodule
