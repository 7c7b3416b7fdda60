// N-point forward DCT as a two-level partial butterfly. The first stage folds
// the input into sums and differences, the second forms the products in
// groups of four, and the third adds the groups. Outputs are full-precision
// sums, so rounding and clipping stay with the caller.
`include "alr_assert.svh"

module alr_tq_fpb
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
  localparam int unsigned BflyW = InW + 2;

  function automatic logic signed [SumW-1:0] product(input logic signed [7:0] coef,
                                                     input logic signed [BflyW-1:0] value);
    return SumW'(coef) * SumW'(value);
  endfunction

  // Stage 1: fold
  logic signed [Half-1:0][BflyW-1:0] odd_d, odd_q;
  logic signed [Quarter-1:0][BflyW-1:0] even_even_d, even_even_q;
  logic signed [Quarter-1:0][BflyW-1:0] even_odd_d, even_odd_q;

  always_comb begin
    logic signed [Half-1:0][BflyW-1:0] even;
    for (int n = 0; n < Half; n++) begin
      even[n]  = BflyW'($signed(x_i[n])) + BflyW'($signed(x_i[N-1-n]));
      odd_d[n] = BflyW'($signed(x_i[n])) - BflyW'($signed(x_i[N-1-n]));
    end
    for (int n = 0; n < Quarter; n++) begin
      even_even_d[n] = $signed(even[n]) + $signed(even[Half-1-n]);
      even_odd_d[n]  = $signed(even[n]) - $signed(even[Half-1-n]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      odd_q       <= odd_d;
      even_even_q <= even_even_d;
      even_odd_q  <= even_odd_d;
    end
  end

  // Stage 2: products in groups of four
  logic signed [N-1:0][OddGroups-1:0][SumW-1:0] part_d, part_q;

  always_comb begin
    part_d = '0;
    for (int k = 0; k < N; k++) begin
      if (k % 2 == 1) begin
        for (int n = 0; n < Half; n++) begin
          part_d[k][n/4] = $signed(part_d[k][n/4]) + product(dct_coef(N, k, n), odd_q[n]);
        end
      end else if (k % 4 == 2) begin
        for (int n = 0; n < Quarter; n++) begin
          part_d[k][n/4] = $signed(part_d[k][n/4]) + product(dct_coef(N, k, n), even_odd_q[n]);
        end
      end else begin
        for (int n = 0; n < Quarter; n++) begin
          part_d[k][n/4] = $signed(part_d[k][n/4]) + product(dct_coef(N, k, n), even_even_q[n]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      part_q <= part_d;
    end
  end

  // Stage 3: group sums
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int k = 0; k < N; k++) begin
        logic signed [SumW-1:0] total;
        total = '0;
        for (int g = 0; g < OddGroups; g++) begin
          total = total + $signed(part_q[k][g]);
        end
        y_o[k] <= total;
      end
    end
  end

  `ALR_ASSERT_KNOWN(fpb_en_known, en_i)

endmodule
