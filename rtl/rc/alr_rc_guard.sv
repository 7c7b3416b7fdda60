// Frame-bit allowance of the CTU in S1. The cap of the picture, less the bits
// known so far, the allowances of the three CTUs still in flight and a small
// reserve for every later CTU and row header, is what is free, and each CTU
// may take a quarter of it on top of its own reserve. In CBR the cap is also
// held to the room left in the virtual buffer. The result is ready four
// cycles after the slot.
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
    input  logic                              row_first_i,
    input  logic signed         [       47:0] fill_i,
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
  sum_t frame_cap_q;
  sum_t plan_q;
  sum_t room_q;
  sum_t cap;
  logic [CtuIdxW:0] num_ctus_q;

  always_ff @(posedge clk_i) begin
    frame_cap_q <= vbr_mode ? sum_t'(cfg_i.rc_peak_bits) :
                   sum_t'(cfg_i.rc_frame_bits) + (sum_t'(cfg_i.rc_frame_bits) >>> 2);
    num_ctus_q <= (CtuIdxW + 1)'(cfg_i.ctu_cols) * (CtuIdxW + 1)'(cfg_i.ctu_rows);
    plan_q <= sum_t'(cfg_i.rc_frame_bits) + sum_t'(cfg_i.rc_ctu_bits) * sum_t'(num_ctus_q);
  end

  // Buffer room, taken with the fullness at the start of the picture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '0;
    end else if (start_i && first_i) begin
      room_q <= plan_q - sum_t'(fill_i);
    end
  end

  assign cap = (!vbr_mode && room_q < frame_cap_q) ? room_q : frame_cap_q;

  // The first picture after a reset is left free
  logic coded_q;
  logic fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coded_q <= 1'b0;
      fresh_q <= 1'b1;
    end else if (clear_i) begin
      coded_q <= 1'b0;
      fresh_q <= 1'b1;
    end else if (start_i && first_i) begin
      coded_q <= 1'b1;
      fresh_q <= !coded_q;
    end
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

  logic [2:0] row_first_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      logic [  CtuIdxW:0] later_ctus;
      logic [CtuRowW-1:0] later_rows;
      later_ctus = num_ctus_q - (CtuIdxW + 1)'(ctu_idx_i);
      later_rows = cfg_i.ctu_rows - ctu_y_i - (row_first_i ? '0 : CtuRowW'(1));
      reserve_q <= sum_t'(later_ctus) * sum_t'(CtuReserve) +
                   sum_t'(later_rows) * sum_t'(RowReserve);
    end
    row_first_q <= {row_first_q[1:0], row_first_i};
  end

  // Stage 2: the two partial sums
  sum_t known_q;
  sum_t flight_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[0]) begin
      known_q  <= cap - spent_q - reserve_q;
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
  logic [31:0] own;
  logic saturate;

  assign own = 32'(CtuReserve) + (row_first_q[2] ? 32'(RowReserve) : 32'd0);
  assign saturate = (free_q >= 0) && ((free_q >>> 2) >= sum_t'(32'hFFFF_FFFF) - sum_t'(own));

  always_comb begin
    if (fixed_mode || fresh_q || saturate) begin
      allow = '1;
    end else if (free_q < 0) begin
      allow = own;
    end else begin
      allow = free_q[33:2] + own;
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
