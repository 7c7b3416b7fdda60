// N-point inverse DCT as a two-level partial butterfly. The products of the
// odd, even-odd and even-even coefficients are summed in groups of four, the
// groups are then added, and the last stage unfolds the three sums into the
// N outputs. Outputs are full-precision sums.
`include "alr_assert.svh"

module alr_tq_ipb
  import alr_tq_pkg::*;
#(
    parameter int unsigned N = 32,
    parameter int unsigned InW = 16,
    parameter int unsigned SumW = InW + 14
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          en_i,
    input  logic signed [N-1:0][ InW-1:0] x_i,
    output logic signed [N-1:0][SumW-1:0] y_o
);

  localparam int unsigned Half = N / 2;
  localparam int unsigned Quarter = N / 4;
  localparam int unsigned OddGroups = (Half + 3) / 4;
  localparam int unsigned EvenGroups = (Quarter + 3) / 4;

  function automatic logic signed [SumW-1:0] product(input logic signed [7:0] coef,
                                                     input logic signed [InW-1:0] value);
    return SumW'(coef) * SumW'(value);
  endfunction

  // Stage 1: products in groups of four
  logic signed [Half-1:0][OddGroups-1:0][SumW-1:0] odd_d, odd_q;
  logic signed [Quarter-1:0][EvenGroups-1:0][SumW-1:0] even_odd_d, even_odd_q;
  logic signed [Quarter-1:0][EvenGroups-1:0][SumW-1:0] even_even_d, even_even_q;

  always_comb begin
    odd_d = '0;
    even_odd_d = '0;
    even_even_d = '0;
    for (int n = 0; n < Half; n++) begin
      for (int j = 0; j < Half; j++) begin
        odd_d[n][j/4] = $signed(odd_d[n][j/4]) + product(dct_coef(N, 2 * j + 1, n), x_i[2*j+1]);
      end
    end
    for (int n = 0; n < Quarter; n++) begin
      for (int j = 0; j < Quarter; j++) begin
        even_odd_d[n][j/4] = $signed(even_odd_d[n][j/4]) +
            product(dct_coef(N, 4 * j + 2, n), x_i[4*j+2]);
        even_even_d[n][j/4] = $signed(even_even_d[n][j/4]) +
            product(dct_coef(N, 4 * j, n), x_i[4*j]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      odd_q       <= odd_d;
      even_odd_q  <= even_odd_d;
      even_even_q <= even_even_d;
    end
  end

  // Stage 2: group sums
  logic signed [Half-1:0][SumW-1:0] odd_sum_q;
  logic signed [Quarter-1:0][SumW-1:0] even_odd_sum_q;
  logic signed [Quarter-1:0][SumW-1:0] even_even_sum_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int n = 0; n < Half; n++) begin
        logic signed [SumW-1:0] total;
        total = '0;
        for (int g = 0; g < OddGroups; g++) begin
          total = total + $signed(odd_q[n][g]);
        end
        odd_sum_q[n] <= total;
      end
      for (int n = 0; n < Quarter; n++) begin
        logic signed [SumW-1:0] total_odd;
        logic signed [SumW-1:0] total_even;
        total_odd  = '0;
        total_even = '0;
        for (int g = 0; g < EvenGroups; g++) begin
          total_odd  = total_odd + $signed(even_odd_q[n][g]);
          total_even = total_even + $signed(even_even_q[n][g]);
        end
        even_odd_sum_q[n]  <= total_odd;
        even_even_sum_q[n] <= total_even;
      end
    end
  end

  // Stage 3: unfold
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int n = 0; n < Quarter; n++) begin
        logic signed [SumW-1:0] even_low;
        logic signed [SumW-1:0] even_high;
        even_low  = $signed(even_even_sum_q[n]) + $signed(even_odd_sum_q[n]);
        even_high = $signed(even_even_sum_q[n]) - $signed(even_odd_sum_q[n]);
        y_o[n]        <= even_low + $signed(odd_sum_q[n]);
        y_o[N-1-n]    <= even_low - $signed(odd_sum_q[n]);
        y_o[Half-1-n] <= even_high + $signed(odd_sum_q[Half-1-n]);
        y_o[Half+n]   <= even_high - $signed(odd_sum_q[Half-1-n]);
      end
    end
  end

  `ALR_ASSERT_KNOWN(ipb_en_known, en_i)

endmodule
