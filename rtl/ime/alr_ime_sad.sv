// Sampled SAD tree of the integer search. Each cycle it takes the reference
// array of one search point, forms 256 absolute differences on the fixed
// four-of-sixteen pattern and sums them up into the 145 PU SADs of the CTU.
// The three CU levels leave the tree at different depths, each with its own
// valid, so the point information must be tapped at the matching stage.
`include "alr_assert.svh"

module alr_ime_sad
  import alr_pkg::*;
  import alr_ime_pkg::*;
(
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    valid_i,
    input  logic [ArrayRows-1:0][ArrayCols-1:0][PixW-1:0]           ref_i,
    input  logic [   Blocks-1:0][   Blocks-1:0][     3:0][PixW-1:0] src_i,
    input  logic [   Blocks-1:0][   Blocks-1:0]                     mask_i,
    output logic                                                    valid8_o,
    output logic [         15:0][     Pus8-1:0][SadW-1:0]           sad8_o,
    output logic                                                    valid16_o,
    output logic [          3:0][    Pus16-1:0][SadW-1:0]           sad16_o,
    output logic                                                    valid32_o,
    output logic [    Pus16-1:0][     SadW-1:0]                     sad32_o
);

  localparam int unsigned Depth = 9;

  // Column of the sampled sample in each row of a 4x4 block
  localparam int unsigned SampleCol[4] = '{0, 2, 1, 3};

  logic [Depth:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Depth-1:1], valid_i};
    end
  end

  // Absolute differences
  logic [Blocks-1:0][Blocks-1:0][3:0][AbsW-1:0] abs_q;

  always_ff @(posedge clk_i) begin
    for (int by = 0; by < Blocks; by++) begin
      for (int bx = 0; bx < Blocks; bx++) begin
        for (int s = 0; s < 4; s++) begin
          logic [PixW-1:0] ref_pix;
          ref_pix = ref_i[4*by+s][4*bx+SampleCol[s]];
          abs_q[by][bx][s] <= (src_i[by][bx][s] > ref_pix) ? src_i[by][bx][s] - ref_pix
                                                              : ref_pix - src_i[by][bx][s];
        end
      end
    end
  end

  // 4x4 SADs, zero outside the picture
  logic [Blocks-1:0][Blocks-1:0][Sad4W-1:0] sad4_q;

  always_ff @(posedge clk_i) begin
    for (int by = 0; by < Blocks; by++) begin
      for (int bx = 0; bx < Blocks; bx++) begin
        sad4_q[by][bx] <= mask_i[by][bx] ?
            Sad4W'(abs_q[by][bx][0]) + Sad4W'(abs_q[by][bx][1]) +
            Sad4W'(abs_q[by][bx][2]) + Sad4W'(abs_q[by][bx][3]) : '0;
      end
    end
  end

  // 8x4 and 4x8 halves of the 8x8 CUs
  logic [3:0][3:0][SadW-1:0] top8_q, bottom8_q, left8_q, right8_q;

  always_ff @(posedge clk_i) begin
    for (int cy = 0; cy < 4; cy++) begin
      for (int cx = 0; cx < 4; cx++) begin
        top8_q[cy][cx] <= SadW'(sad4_q[2*cy][2*cx]) + SadW'(sad4_q[2*cy][2*cx+1]);
        bottom8_q[cy][cx] <= SadW'(sad4_q[2*cy+1][2*cx]) + SadW'(sad4_q[2*cy+1][2*cx+1]);
        left8_q[cy][cx] <= SadW'(sad4_q[2*cy][2*cx]) + SadW'(sad4_q[2*cy+1][2*cx]);
        right8_q[cy][cx] <= SadW'(sad4_q[2*cy][2*cx+1]) + SadW'(sad4_q[2*cy+1][2*cx+1]);
      end
    end
  end

  // 8x8 CUs, and the 4-sample strips of the 16x16 CUs
  logic [3:0][3:0][SadW-1:0] full8_q;
  logic [3:0][3:0][3:0][SadW-1:0] halves8_q;
  logic [1:0][1:0][3:0][SadW-1:0] strip16_q;

  always_ff @(posedge clk_i) begin
    for (int cy = 0; cy < 4; cy++) begin
      for (int cx = 0; cx < 4; cx++) begin
        full8_q[cy][cx] <= top8_q[cy][cx] + bottom8_q[cy][cx];
        halves8_q[cy][cx] <= {right8_q[cy][cx], left8_q[cy][cx], bottom8_q[cy][cx], top8_q[cy][cx]};
      end
    end
    for (int qy = 0; qy < 2; qy++) begin
      for (int qx = 0; qx < 2; qx++) begin
        strip16_q[qy][qx][0] <= top8_q[2*qy][2*qx] + top8_q[2*qy][2*qx+1];
        strip16_q[qy][qx][1] <= bottom8_q[2*qy+1][2*qx] + bottom8_q[2*qy+1][2*qx+1];
        strip16_q[qy][qx][2] <= left8_q[2*qy][2*qx] + left8_q[2*qy+1][2*qx];
        strip16_q[qy][qx][3] <= right8_q[2*qy][2*qx+1] + right8_q[2*qy+1][2*qx+1];
      end
    end
  end

  // Level 8 leaves the tree here, z-order numbering of the CUs
  always_comb begin
    for (int cy = 0; cy < 4; cy++) begin
      for (int cx = 0; cx < 4; cx++) begin
        int z;
        z = 8 * (cy / 2) + 4 * (cx / 2) + 2 * (cy % 2) + (cx % 2);
        sad8_o[z][Pu2Nx2N] = full8_q[cy][cx];
        sad8_o[z][Pu2NxNTop] = halves8_q[cy][cx][0];
        sad8_o[z][Pu2NxNBottom] = halves8_q[cy][cx][1];
        sad8_o[z][PuNx2NLeft] = halves8_q[cy][cx][2];
        sad8_o[z][PuNx2NRight] = halves8_q[cy][cx][3];
      end
    end
  end
  assign valid8_o = valid_q[4];

  // 16x8 and 8x16 halves of the 16x16 CUs
  logic [1:0][1:0][3:0][SadW-1:0] half16_q;
  logic [1:0][1:0][3:0][SadW-1:0] strip16_d1_q;

  always_ff @(posedge clk_i) begin
    for (int qy = 0; qy < 2; qy++) begin
      for (int qx = 0; qx < 2; qx++) begin
        half16_q[qy][qx][0] <= full8_q[2*qy][2*qx] + full8_q[2*qy][2*qx+1];
        half16_q[qy][qx][1] <= full8_q[2*qy+1][2*qx] + full8_q[2*qy+1][2*qx+1];
        half16_q[qy][qx][2] <= full8_q[2*qy][2*qx] + full8_q[2*qy+1][2*qx];
        half16_q[qy][qx][3] <= full8_q[2*qy][2*qx+1] + full8_q[2*qy+1][2*qx+1];
      end
    end
    strip16_d1_q <= strip16_q;
  end

  // 16x16 CUs, and the 8-sample strips of the 32x32 CU
  logic [1:0][1:0][SadW-1:0] full16_q;
  logic [1:0][1:0][3:0][SadW-1:0] half16_d1_q;
  logic [1:0][1:0][3:0][SadW-1:0] strip16_d2_q;
  logic [3:0][SadW-1:0] strip32_q;

  always_ff @(posedge clk_i) begin
    for (int qy = 0; qy < 2; qy++) begin
      for (int qx = 0; qx < 2; qx++) begin
        full16_q[qy][qx] <= half16_q[qy][qx][0] + half16_q[qy][qx][1];
      end
    end
    half16_d1_q  <= half16_q;
    strip16_d2_q <= strip16_d1_q;
    strip32_q[0] <= half16_q[0][0][0] + half16_q[0][1][0];
    strip32_q[1] <= half16_q[1][0][1] + half16_q[1][1][1];
    strip32_q[2] <= half16_q[0][0][2] + half16_q[1][0][2];
    strip32_q[3] <= half16_q[0][1][3] + half16_q[1][1][3];
  end

  // AMP PUs of the 16x16 CUs, and the halves of the 32x32 CU
  logic [1:0][1:0][Pus16-1:0][SadW-1:0] pus16_q;
  logic [3:0][SadW-1:0] half32_q;
  logic [3:0][SadW-1:0] strip32_d1_q;

  always_ff @(posedge clk_i) begin
    for (int qy = 0; qy < 2; qy++) begin
      for (int qx = 0; qx < 2; qx++) begin
        pus16_q[qy][qx][Pu2Nx2N] <= full16_q[qy][qx];
        pus16_q[qy][qx][Pu2NxNTop] <= half16_d1_q[qy][qx][0];
        pus16_q[qy][qx][Pu2NxNBottom] <= half16_d1_q[qy][qx][1];
        pus16_q[qy][qx][PuNx2NLeft] <= half16_d1_q[qy][qx][2];
        pus16_q[qy][qx][PuNx2NRight] <= half16_d1_q[qy][qx][3];
        pus16_q[qy][qx][PuUpTop] <= strip16_d2_q[qy][qx][0];
        pus16_q[qy][qx][PuUpBottom] <= full16_q[qy][qx] - strip16_d2_q[qy][qx][0];
        pus16_q[qy][qx][PuDownTop] <= full16_q[qy][qx] - strip16_d2_q[qy][qx][1];
        pus16_q[qy][qx][PuDownBottom] <= strip16_d2_q[qy][qx][1];
        pus16_q[qy][qx][PuLeftLeft] <= strip16_d2_q[qy][qx][2];
        pus16_q[qy][qx][PuLeftRight] <= full16_q[qy][qx] - strip16_d2_q[qy][qx][2];
        pus16_q[qy][qx][PuRightLeft] <= full16_q[qy][qx] - strip16_d2_q[qy][qx][3];
        pus16_q[qy][qx][PuRightRight] <= strip16_d2_q[qy][qx][3];
      end
    end
    half32_q[0]  <= full16_q[0][0] + full16_q[0][1];
    half32_q[1]  <= full16_q[1][0] + full16_q[1][1];
    half32_q[2]  <= full16_q[0][0] + full16_q[1][0];
    half32_q[3]  <= full16_q[0][1] + full16_q[1][1];
    strip32_d1_q <= strip32_q;
  end

  assign sad16_o   = {pus16_q[1][1], pus16_q[1][0], pus16_q[0][1], pus16_q[0][0]};
  assign valid16_o = valid_q[7];

  // 32x32 CU
  logic [SadW-1:0] full32_q;
  logic [3:0][SadW-1:0] half32_d1_q;
  logic [3:0][SadW-1:0] strip32_d2_q;

  always_ff @(posedge clk_i) begin
    full32_q <= half32_q[0] + half32_q[1];
    half32_d1_q <= half32_q;
    strip32_d2_q <= strip32_d1_q;
  end

  logic [Pus16-1:0][SadW-1:0] pus32_q;

  always_ff @(posedge clk_i) begin
    pus32_q[Pu2Nx2N] <= full32_q;
    pus32_q[Pu2NxNTop] <= half32_d1_q[0];
    pus32_q[Pu2NxNBottom] <= half32_d1_q[1];
    pus32_q[PuNx2NLeft] <= half32_d1_q[2];
    pus32_q[PuNx2NRight] <= half32_d1_q[3];
    pus32_q[PuUpTop] <= strip32_d2_q[0];
    pus32_q[PuUpBottom] <= full32_q - strip32_d2_q[0];
    pus32_q[PuDownTop] <= full32_q - strip32_d2_q[1];
    pus32_q[PuDownBottom] <= strip32_d2_q[1];
    pus32_q[PuLeftLeft] <= strip32_d2_q[2];
    pus32_q[PuLeftRight] <= full32_q - strip32_d2_q[2];
    pus32_q[PuRightLeft] <= full32_q - strip32_d2_q[3];
    pus32_q[PuRightRight] <= strip32_d2_q[3];
  end

  assign sad32_o   = pus32_q;
  assign valid32_o = valid_q[9];

  `ALR_ASSERT_KNOWN(sad_valid_known, valid_q)

endmodule
