// CU split and N×N choice of the rough intra search, bottom-up from the best
// SAD of every PU and fixed bit estimates, one registered step at a time. In
// the last column of a refresh band the PUs in the CTU's top-right corner lose
// the modes that read above-right samples of the unrefreshed area, before the
// split is chosen.
`include "alr_assert.svh"

module alr_intra_rough_decide
  import alr_pkg::*;
  import alr_intra_rough_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        clear_i,
    input  logic                                        start_i,
    input  logic  [          15:0]                      lambda_i,
    input  logic  [           2:0]                      cols8_i,
    input  logic  [           2:0]                      rows8_i,
    input  logic  [          63:0][SadW-1:0]            sad4_i,
    input  logic  [          15:0][SadW-1:0]            sad8_i,
    input  logic  [           3:0][SadW-1:0]            sad16_i,
    input  logic  [      SadW-1:0]                      sad32_i,
    input  logic                                        edge_i,
    input  cand_t [NumEdgePus-1:0][     2:0]            edge_cand_i,
    output logic                                        valid_o,
    output logic                                        split32_o,
    output logic  [           3:0]                      split16_o,
    output logic  [          15:0]                      nxn_o,
    output logic  [NumEdgePus-1:0][     2:0][ModeW-1:0] edge_mode_o
);

  localparam int unsigned JW = 24;
  localparam int unsigned LastStep = 9;

  function automatic logic [JW-1:0] bit_cost(input logic [15:0] lambda, input logic [3:0] bits);
    logic [JW-1:0] product;
    product = JW'(lambda) * JW'(bits);
    return product >> 4;
  endfunction

  // Modes a corner PU of the given size may keep
  function automatic logic mode_allowed(input logic [ModeW-1:0] mode, input edge_pu_e pu);
    unique case (pu)
      EdgePu32: return mode inside {6'd1, 6'd10, 6'd26};
      EdgePu16: return !(mode inside {6'd0, [6'd19 : 6'd24], [6'd27 : 6'd34]});
      default:  return !(mode inside {6'd0, [6'd27 : 6'd34]});
    endcase
  endfunction

  // Allowed candidates in order, then DC, vertical and horizontal as needed
  function automatic edge_list_t restrict_list(input cand_t [2:0] cand, input edge_pu_e pu);
    edge_list_t list;
    logic [1:0] count;
    logic kept;
    list = '0;
    count = '0;
    kept = 1'b0;
    list.cost = cand[2].cost;
    for (int k = 0; k < 3; k++) begin
      if (mode_allowed(cand[k].mode, pu)) begin
        list.mode[count] = cand[k].mode;
        count = count + 2'd1;
        if (!kept) begin
          list.cost = cand[k].cost;
        end
        kept = 1'b1;
      end
    end
    for (int f = 0; f < 3; f++) begin
      logic [ModeW-1:0] fill;
      logic present;
      fill = fill_mode(f);
      present = 1'b0;
      for (int k = 0; k < 3; k++) begin
        if (2'(k) < count && list.mode[k] == fill) begin
          present = 1'b1;
        end
      end
      if (!present && count != 2'd3) begin
        list.mode[count] = fill;
        count = count + 2'd1;
      end
    end
    return list;
  endfunction

  // Geometry in 8-sample units, CUs in raster order
  logic [15:0] outside8;
  logic [3:0] outside16, crossing16;
  logic crossing32;

  always_comb begin
    for (int p = 0; p < 16; p++) begin
      outside8[p] = (3'(p % 4) >= cols8_i) || (3'(p / 4) >= rows8_i);
    end
    for (int q = 0; q < 4; q++) begin
      outside16[q] = (3'(2 * (q % 2)) >= cols8_i) || (3'(2 * (q / 2)) >= rows8_i);
      crossing16[q] = !outside16[q] && ((3'(2 * (q % 2) + 2) > cols8_i) ||
                                        (3'(2 * (q / 2) + 2) > rows8_i));
    end
    crossing32 = (cols8_i < 3'd4) || (rows8_i < 3'd4);
  end

  logic [3:0] step_q;
  logic busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (clear_i) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      step_q <= '0;
    end else if (busy_q) begin
      busy_q <= (step_q != 4'(LastStep));
      step_q <= step_q + 4'd1;
    end
  end

  assign valid_o = busy_q && (step_q == 4'(LastStep));

  // Band-edge lists, ahead of the first use of the SADs
  logic edge_q;
  edge_list_t [NumEdgePus-1:0] edge_list_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_q <= 1'b0;
    end else if (clear_i) begin
      edge_q <= 1'b0;
    end else if (start_i) begin
      edge_q <= edge_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (busy_q && step_q == 4'd0) begin
      for (int e = 0; e < NumEdgePus; e++) begin
        edge_list_q[e] <= restrict_list(edge_cand_i[e], edge_pu_of(e));
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NumEdgePus; e++) begin
      edge_mode_o[e] = edge_list_q[e].mode;
    end
  end

  // SADs seen by the decision, with the corner PUs replaced in an edge CTU
  logic [63:0][SadW-1:0] sad4;
  logic [15:0][SadW-1:0] sad8;
  logic [3:0][SadW-1:0] sad16;
  logic [SadW-1:0] sad32;

  always_comb begin
    sad4  = sad4_i;
    sad8  = sad8_i;
    sad16 = sad16_i;
    sad32 = sad32_i;
    if (edge_q) begin
      sad32 = edge_list_q[EdgePu32].cost;
      sad16[1] = edge_list_q[EdgePu16].cost;
      sad8[3] = edge_list_q[EdgePu8].cost;
      sad4[6] = edge_list_q[EdgePu4Left].cost;
      sad4[7] = edge_list_q[EdgePu4Right].cost;
    end
  end

  // Bit costs of 4 and 13 bits, ahead of the sums, in the bits they can take. The cost of one
  // bit, lambda >> 4, is the 4-bit cost, lambda >> 2, shifted by two.
  logic [13:0] bits4_q;
  logic [15:0] bits13_q;
  logic [JW-1:0] bits1, bits4, bits13;

  always_ff @(posedge clk_i) begin
    if (busy_q && step_q == 4'd0) begin
      bits4_q  <= 14'(bit_cost(lambda_i, 4'd4));
      bits13_q <= 16'(bit_cost(lambda_i, 4'd13));
    end
  end

  assign bits1  = JW'(bits4_q >> 2);
  assign bits4  = JW'(bits4_q);
  assign bits13 = JW'(bits13_q);

  // 8x8 CUs: 2Nx2N against NxN
  logic [15:0][JW-1:0] whole8_q, quarter8_q, cost8_q;
  logic [15:0] nxn_q;

  always_ff @(posedge clk_i) begin
    if (busy_q && step_q == 4'd1) begin
      for (int p = 0; p < 16; p++) begin
        int x4, y4;
        x4 = 2 * (p % 4);
        y4 = 2 * (p / 4);
        whole8_q[p] <= JW'(sad8[p]) + bits4;
        quarter8_q[p] <= JW'(sad4[8*y4+x4]) + JW'(sad4[8*y4+x4+1]) +
                         JW'(sad4[8*y4+x4+8]) + JW'(sad4[8*y4+x4+9]) +
                         bits13;
      end
    end
    if (busy_q && step_q == 4'd2) begin
      for (int p = 0; p < 16; p++) begin
        nxn_q[p] <= !outside8[p] && (quarter8_q[p] < whole8_q[p]);
        cost8_q[p] <= outside8[p] ? '0 : (quarter8_q[p] < whole8_q[p]) ? quarter8_q[p] :
                      whole8_q[p];
      end
    end
  end

  // 16x16 CUs
  logic [3:0][1:0][JW-1:0] pair16_q;
  logic [3:0][JW-1:0] split16_cost_q, whole16_q, cost16_q;
  logic [3:0] split16_q;

  always_ff @(posedge clk_i) begin
    if (busy_q && step_q == 4'd3) begin
      for (int q = 0; q < 4; q++) begin
        int base;
        base = 8 * (q / 2) + 2 * (q % 2);
        pair16_q[q][0] <= cost8_q[base] + cost8_q[base+1];
        pair16_q[q][1] <= cost8_q[base+4] + cost8_q[base+5];
      end
    end
    if (busy_q && step_q == 4'd4) begin
      for (int q = 0; q < 4; q++) begin
        split16_cost_q[q] <= pair16_q[q][0] + pair16_q[q][1] + (crossing16[q] ? '0 : bits1);
        whole16_q[q] <= JW'(sad16[q]) + bits4;
      end
    end
    if (busy_q && step_q == 4'd5) begin
      for (int q = 0; q < 4; q++) begin
        if (outside16[q]) begin
          split16_q[q] <= 1'b0;
          cost16_q[q]  <= '0;
        end else if (crossing16[q] || split16_cost_q[q] < whole16_q[q]) begin
          split16_q[q] <= 1'b1;
          cost16_q[q]  <= split16_cost_q[q];
        end else begin
          split16_q[q] <= 1'b0;
          cost16_q[q]  <= whole16_q[q];
        end
      end
    end
  end

  // 32x32 CU
  logic [1:0][JW-1:0] pair32_q;
  logic [JW-1:0] split32_cost_q;
  logic split32_q;

  always_ff @(posedge clk_i) begin
    if (busy_q && step_q == 4'd6) begin
      pair32_q[0] <= cost16_q[0] + cost16_q[1];
      pair32_q[1] <= cost16_q[2] + cost16_q[3];
    end
    if (busy_q && step_q == 4'd7) begin
      split32_cost_q <= pair32_q[0] + pair32_q[1] + (crossing32 ? '0 : bits1);
    end
    if (busy_q && step_q == 4'd8) begin
      split32_q <= crossing32 || (split32_cost_q < JW'(sad32) + bits4);
    end
  end

  // Raster to z-order
  always_comb begin
    split32_o = split32_q;
    split16_o = split16_q;
    for (int z = 0; z < 16; z++) begin
      logic [3:0] zi;
      zi = 4'(z);
      nxn_o[z] = nxn_q[{zi[3], zi[1], zi[2], zi[0]}];
    end
  end

  `ALR_ASSERT(rough_decide_no_restart, start_i |-> !busy_q)
  `ALR_COVER(rough_decide_edge, valid_o && edge_q)

endmodule
