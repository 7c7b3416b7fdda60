// Pairs the charge of every final block with its statistics, in block order,
// for the bin guard and the frame-bit guard. Either side may come first: the
// first one waits in its own queue until the other arrives, and a side that
// meets the other in its own cycle passes straight through.
`include "alr_assert.svh"

module alr_md_pair
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic               charge_valid_i,
    input logic [ChargeW-1:0] charge_i,
    input logic [       10:0] charge_nz_i,
    input logic [        2:0] charge_log2_i,

    input logic           stat_valid_i,
    input tq_stat_t       stat_i,
    input logic     [2:0] stat_log2_i,

    output logic                   pair_valid_o,
    output tq_stat_t               pair_stat_o,
    output logic     [        2:0] pair_log2_o,
    output logic     [ChargeW-1:0] pair_charge_o
);

  // Blocks between alr_tq's levels and its statistics, at most one per job in
  // the forward path
  localparam int unsigned Depth = 8;

  typedef struct packed {
    logic [2:0]         log2;
    logic [10:0]        num_nz;
    logic [ChargeW-1:0] cycles;
  } charge_t;

  typedef struct packed {
    logic [2:0]  log2;
    logic        cbf;
    logic [10:0] num_nz;
    logic [19:0] abs_sum;
  } stat_t;

  charge_t       charge_in;
  charge_t       charge_head;
  charge_t       charge_sel;
  logic          charge_waiting;
  logic          charge_room;
  logic          charge_push;
  logic    [3:0] charge_count;
  stat_t         stat_in;
  stat_t         stat_head;
  stat_t         stat_sel;
  logic          stat_waiting;
  logic          stat_room;
  logic          stat_push;
  logic    [3:0] stat_count;
  logic          fire;

  assign charge_in = '{log2: charge_log2_i, num_nz: charge_nz_i, cycles: charge_i};
  assign stat_in = '{
          log2: stat_log2_i,
          cbf: stat_i.cbf,
          num_nz: stat_i.num_nz,
          abs_sum: stat_i.abs_sum
      };

  // Queued entries go first, so the order holds
  assign fire = (charge_waiting || charge_valid_i) && (stat_waiting || stat_valid_i);
  assign charge_sel = charge_waiting ? charge_head : charge_in;
  assign stat_sel = stat_waiting ? stat_head : stat_in;
  assign charge_push = charge_valid_i && !(fire && !charge_waiting);
  assign stat_push = stat_valid_i && !(fire && !stat_waiting);

  alr_fifo #(
      .Width($bits(charge_t)),
      .Depth(Depth)
  ) u_charge_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(charge_push),
      .push_ready_o(charge_room),
      .push_data_i (charge_in),
      .pop_valid_o (charge_waiting),
      .pop_ready_i (fire),
      .pop_data_o  (charge_head),
      .count_o     (charge_count)
  );

  alr_fifo #(
      .Width($bits(stat_t)),
      .Depth(Depth)
  ) u_stat_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(stat_push),
      .push_ready_o(stat_room),
      .push_data_i (stat_in),
      .pop_valid_o (stat_waiting),
      .pop_ready_i (fire),
      .pop_data_o  (stat_head),
      .count_o     (stat_count)
  );

  assign pair_valid_o  = fire;
  assign pair_log2_o   = stat_sel.log2;
  assign pair_charge_o = charge_sel.cycles;

  always_comb begin
    pair_stat_o = '0;
    pair_stat_o.cbf = stat_sel.cbf;
    pair_stat_o.num_nz = stat_sel.num_nz;
    pair_stat_o.abs_sum = stat_sel.abs_sum;
  end

  logic unused_pair;
  assign unused_pair = ^{charge_count, stat_count, stat_i.distortion, stat_i.pzb};

  `ALR_ASSERT(pair_charge_room, charge_push |-> charge_room)
  `ALR_ASSERT(pair_stat_room, stat_push |-> stat_room)
  // Whenever both sides are in, they leave together
  `ALR_ASSERT(pair_one_side_waits, !(charge_waiting && stat_waiting))
  // The charge counted the levels that the statistics describe
  `ALR_ASSERT(pair_same_size, fire |-> charge_sel.log2 == stat_sel.log2)
  `ALR_ASSERT(pair_same_levels, fire |-> charge_sel.num_nz == stat_sel.num_nz)
  `ALR_ASSERT(pair_cbf_has_levels, fire |-> stat_sel.cbf == (charge_sel.num_nz != '0))
  `ALR_COVER(pair_charge_first, charge_waiting && stat_valid_i)
  `ALR_COVER(pair_stat_first, stat_waiting && charge_valid_i)
  `ALR_COVER(pair_together, charge_valid_i && stat_valid_i && !charge_waiting && !stat_waiting)

endmodule
