// Split and PartMode decision of the integer search. After the last search
// point it costs every allowed PartMode of the 21 CUs from the best PU costs
// plus fixed bit estimates, then compares split against whole bottom-up,
// first at 16x16 and then at 32x32. It runs as a short sequence of steps, one
// registered operation per step, because it happens once per CTU.
`include "alr_assert.svh"

module alr_ime_decide
  import alr_pkg::*;
  import alr_ime_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic                               start_i,
    input  logic                               amp_en_i,
    input  logic        [     15:0]            lambda_i,
    input  logic        [      2:0]            cols8_i,
    input  logic        [      2:0]            rows8_i,
    input  logic signed [     13:0]            center_x_i,
    input  logic signed [     13:0]            center_y_i,
    input  best_t       [     15:0][ Pus8-1:0] best8_i,
    input  best_t       [      3:0][Pus16-1:0] best16_i,
    input  best_t       [Pus16-1:0]            best32_i,
    output logic                               valid_o,
    output ime_res_t                           res_o
);

  localparam int unsigned Nodes = NumCuNodes;
  localparam int unsigned LastStep = 15;
  localparam int unsigned MaxBits = 5;

  // PUs of each PartMode in the order 2Nx2N, 2NxN, Nx2N, 2NxnU, 2NxnD, nLx2N, nRx2N
  localparam int unsigned FirstPu[NumParts] = '{0, 1, 3, 5, 7, 9, 11};

  function automatic logic [JW-1:0] bit_cost(input logic [15:0] lambda, input logic [2:0] bits);
    logic [JW-1:0] product;
    product = JW'(lambda) * JW'(bits);
    return product >> 4;
  endfunction

  // Node geometry in 8-sample units
  logic [Nodes-1:0] outside, crossing;

  always_comb begin
    for (int n = 0; n < Nodes; n++) begin
      int x8, y8, size8;
      if (n == 0) begin
        x8 = 0;
        y8 = 0;
        size8 = 4;
      end else if (n < 5) begin
        x8 = 2 * ((n - 1) % 2);
        y8 = 2 * ((n - 1) / 2);
        size8 = 2;
      end else begin
        x8 = 2 * (((n - 5) / 4) % 2) + ((n - 5) % 2);
        y8 = 2 * (((n - 5) / 4) / 2) + (((n - 5) % 4) / 2);
        size8 = 1;
      end
      outside[n]  = (x8 >= int'(cols8_i)) || (y8 >= int'(rows8_i));
      crossing[n] = !outside[n] && ((x8 + size8 > int'(cols8_i)) || (y8 + size8 > int'(rows8_i)));
    end
  end

  // Best cost and point of every PU of every node
  // Padded to 16 PUs so that any 4-bit PU index stays inside the array
  best_t [Nodes-1:0][15:0] best;

  always_comb begin
    for (int n = 0; n < Nodes; n++) begin
      best[n][15:Pus16] = '0;
    end
    best[0][Pus16-1:0] = best32_i;
    for (int i = 0; i < 4; i++) begin
      best[1+i][Pus16-1:0] = best16_i[i];
    end
    for (int i = 0; i < 16; i++) begin
      best[5+i][Pus8-1:0] = best8_i[i];
      best[5+i][Pus16-1:Pus8] = '0;
    end
  end

  // Step counter
  logic [3:0] step_q;
  logic       busy_q;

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

  // Bit costs, ahead of the sums so that no multiply sits in an add path
  logic [MaxBits:0][JW-1:0] bit_cost_q;

  always_ff @(posedge clk_i) begin
    if (busy_q && step_q == 4'd0) begin
      for (int b = 0; b <= MaxBits; b++) begin
        bit_cost_q[b] <= bit_cost(lambda_i, 3'(b));
      end
    end
  end

  // Part costs
  logic [Nodes-1:0][NumParts-1:0][JW-1:0] part_cost_q;
  logic [Nodes-1:0][NumParts-1:0]         allowed_q;
  logic [Nodes-1:0][      JW-1:0]         cu_cost_q;
  logic [Nodes-1:0][         2:0]         cu_part_q;

  always_ff @(posedge clk_i) begin
    if (busy_q && step_q == 4'd1) begin
      for (int n = 0; n < Nodes; n++) begin
        int unsigned flag_bits;
        flag_bits = (n < 5 && !crossing[n]) ? 1 : 0;
        for (int p = 0; p < NumParts; p++) begin
          int unsigned part_bits;
          if (p == 0) begin
            part_bits = 1;
          end else if (p < 3) begin
            part_bits = (n >= 5 || !amp_en_i) ? 2 : 3;
          end else begin
            part_bits = 4;
          end
          allowed_q[n][p] <= !outside[n] && (p < 3 || (n < 5 && amp_en_i));
          if (p == 0) begin
            part_cost_q[n][p] <= JW'(best[n][0].cost) + bit_cost_q[part_bits+flag_bits];
          end else begin
            part_cost_q[n][p] <= JW'(best[n][FirstPu[p]].cost) + JW'(best[n][FirstPu[p]+1].cost) +
                                 bit_cost_q[part_bits+flag_bits];
          end
        end
      end
    end
  end

  // PartMode choice, one candidate per step, strict compare keeps the earlier
  always_ff @(posedge clk_i) begin
    if (busy_q && step_q == 4'd2) begin
      for (int n = 0; n < Nodes; n++) begin
        cu_cost_q[n] <= outside[n] ? '0 : part_cost_q[n][0];
        cu_part_q[n] <= '0;
      end
    end else if (busy_q && step_q >= 4'd3 && step_q <= 4'd8) begin
      for (int n = 0; n < Nodes; n++) begin
        for (int p = 1; p < NumParts; p++) begin
          if (step_q == 4'(p + 2) && allowed_q[n][p] && part_cost_q[n][p] < cu_cost_q[n]) begin
            cu_cost_q[n] <= part_cost_q[n][p];
            cu_part_q[n] <= 3'(p);
          end
        end
      end
    end
  end

  // Split of the 16x16 CUs
  logic [3:0][   1:0][JW-1:0] pair16_q;
  logic [3:0][JW-1:0]         split16_cost_q;
  logic [3:0][JW-1:0]         node16_cost_q;
  logic [3:0]                 split16_q;

  always_ff @(posedge clk_i) begin
    if (busy_q && step_q == 4'd9) begin
      for (int i = 0; i < 4; i++) begin
        pair16_q[i][0] <= cu_cost_q[5+4*i] + cu_cost_q[6+4*i];
        pair16_q[i][1] <= cu_cost_q[7+4*i] + cu_cost_q[8+4*i];
      end
    end
    if (busy_q && step_q == 4'd10) begin
      for (int i = 0; i < 4; i++) begin
        split16_cost_q[i] <= pair16_q[i][0] + pair16_q[i][1] + bit_cost_q[!crossing[1+i]];
      end
    end
    if (busy_q && step_q == 4'd11) begin
      for (int i = 0; i < 4; i++) begin
        if (outside[1+i]) begin
          split16_q[i] <= 1'b0;
          node16_cost_q[i] <= '0;
        end else if (crossing[1+i] || split16_cost_q[i] < cu_cost_q[1+i]) begin
          split16_q[i] <= 1'b1;
          node16_cost_q[i] <= split16_cost_q[i];
        end else begin
          split16_q[i] <= 1'b0;
          node16_cost_q[i] <= cu_cost_q[1+i];
        end
      end
    end
  end

  // Split of the 32x32 CU
  logic [   1:0][JW-1:0] pair32_q;
  logic [JW-1:0]         split32_cost_q;
  logic                  split32_q;

  always_ff @(posedge clk_i) begin
    if (busy_q && step_q == 4'd12) begin
      pair32_q[0] <= node16_cost_q[0] + node16_cost_q[1];
      pair32_q[1] <= node16_cost_q[2] + node16_cost_q[3];
    end
    if (busy_q && step_q == 4'd13) begin
      split32_cost_q <= pair32_q[0] + pair32_q[1] + bit_cost_q[!crossing[0]];
    end
    if (busy_q && step_q == 4'd14) begin
      split32_q <= crossing[0] || (split32_cost_q < cu_cost_q[0]);
    end
  end

  // Record
  function automatic mv_t point_mv(input point_t point, input logic signed [13:0] center_x,
                                   input logic signed [13:0] center_y);
    mv_t mv;
    logic signed [15:0] x, y;
    x = 16'(center_x) + 16'(point.dx);
    y = 16'(center_y) + 16'(point.dy);
    mv.x = x <<< 2;
    mv.y = y <<< 2;
    return mv;
  endfunction

  function automatic part_mode_e part_of(input logic [2:0] code);
    unique case (code)
      3'd1: return Part2NxN;
      3'd2: return PartNx2N;
      3'd3: return Part2NxnU;
      3'd4: return Part2NxnD;
      3'd5: return PartnLx2N;
      3'd6: return PartnRx2N;
      default: return Part2Nx2N;
    endcase
  endfunction

  function automatic logic [3:0] first_pu_of(input logic [2:0] code);
    unique case (code)
      3'd1: return 4'd1;
      3'd2: return 4'd3;
      3'd3: return 4'd5;
      3'd4: return 4'd7;
      3'd5: return 4'd9;
      3'd6: return 4'd11;
      default: return 4'd0;
    endcase
  endfunction

  always_comb begin
    res_o = '0;
    res_o.split32 = split32_q;
    res_o.split16 = split16_q;
    for (int n = 0; n < Nodes; n++) begin
      logic [3:0] first;
      first = first_pu_of(cu_part_q[n]);
      if (!outside[n]) begin
        res_o.part[n] = part_of(cu_part_q[n]);
        res_o.pu_mv[n][0] = point_mv(best[n][first].point, center_x_i, center_y_i);
        if (cu_part_q[n] != '0) begin
          res_o.pu_mv[n][1] = point_mv(best[n][first+4'd1].point, center_x_i, center_y_i);
        end
      end
    end
    res_o.ctu_mv = point_mv(best32_i[0].point, center_x_i, center_y_i);
  end

  `ALR_ASSERT(decide_no_restart, start_i |-> !busy_q)

endmodule
