// Best cost and point of a group of PUs over the search
`include "alr_assert.svh"

module alr_ime_best
  import alr_ime_pkg::*;
#(
    parameter int unsigned NumPus = 13
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                init_i,
    input  logic signed [        6:0]           dx_max_i,
    input  logic                                valid_i,
    input  logic        [ NumPus-1:0][SadW-1:0] sad_i,
    input  logic        [MvCostW-1:0]           mv_cost_i,
    input  point_t                              point_i,
    output best_t       [ NumPus-1:0]           best_o
);

  // Point cost
  logic                           cost_valid_q;
  logic   [NumPus-1:0][CostW-1:0] cost_q;
  point_t                         cost_point_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cost_valid_q <= 1'b0;
    end else begin
      cost_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPus; p++) begin
      cost_q[p] <= CostW'(sad_i[p]) + CostW'(mv_cost_i);
    end
    cost_point_q <= point_i;
  end

  // Points right of dx_max_i are left out, for the refresh limit
  logic allowed;

  assign allowed = (cost_point_q.dx <= dx_max_i);

  // Running minimum, the earlier point wins a tie
  best_t [NumPus-1:0] best_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_q <= '1;
    end else if (init_i) begin
      best_q <= '1;
    end else if (cost_valid_q && allowed) begin
      for (int p = 0; p < NumPus; p++) begin
        if (cost_q[p] < best_q[p].cost) begin
          best_q[p].cost  <= cost_q[p];
          best_q[p].point <= cost_point_q;
        end
      end
    end
  end

  assign best_o = best_q;

  `ALR_ASSERT(best_no_init_during_search, init_i |-> !cost_valid_q)

endmodule
