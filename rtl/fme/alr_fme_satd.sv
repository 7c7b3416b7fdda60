// Hadamard SATD of one 8x8 source and prediction pair per cycle. The
// difference block goes through three horizontal and three vertical
// butterfly levels; in 4x4 mode the third level of each direction is skipped,
// which turns the block into four independent 4x4 transforms on its quadrants.
// The absolute values are summed per quadrant and normalized once at the end.
`include "alr_assert.svh"

module alr_fme_satd
  import alr_pkg::*;
  import alr_fme_pkg::*;
#(
    parameter int unsigned TagW = 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          in_valid_i,
    input  logic                          in_4x4_i,
    input  logic  [ TagW-1:0]             in_tag_i,
    input  blk8_t                         src_i,
    input  blk8_t                         pred_i,
    output logic                          out_valid_o,
    output logic  [ TagW-1:0]             out_tag_o,
    output logic  [SatdW-1:0]             satd_o,
    output logic  [      3:0][Satd4W-1:0] satd4_o
);

  localparam int unsigned H1W = DiffW + 1;
  localparam int unsigned H3W = DiffW + 3;
  localparam int unsigned V3W = DiffW + 6;
  localparam int unsigned AbsW = V3W - 1;
  localparam int unsigned PartW = AbsW + 2;
  localparam int unsigned QuadW = AbsW + 4;

  // Butterfly helpers, index i of a group of eight with the given stride
  function automatic logic [7:0] bfly_upper(input int stride);
    logic [7:0] upper;
    for (int i = 0; i < 8; i++) begin
      upper[i] = ((i / stride) % 2) == 1;
    end
    return upper;
  endfunction

  // Valid and tag pipeline
  logic [SatdLatency-1:0] valid_q;
  logic [SatdLatency-1:0][TagW-1:0] tag_q;
  logic [SatdLatency-2:0] mode4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      tag_q   <= '0;
      mode4_q <= '0;
    end else begin
      valid_q <= {valid_q[SatdLatency-2:0], in_valid_i};
      tag_q   <= {tag_q[SatdLatency-2:0], in_tag_i};
      mode4_q <= {mode4_q[SatdLatency-3:0], in_4x4_i};
    end
  end

  // Stage 1: difference and first horizontal level
  logic signed [7:0][7:0][H1W-1:0] h1_d, h1_q;

  always_comb begin
    logic signed [7:0][DiffW-1:0] diff;
    for (int r = 0; r < 8; r++) begin
      for (int c = 0; c < 8; c++) begin
        diff[c] = DiffW'($signed({1'b0, src_i[r*8+c]}) - $signed({1'b0, pred_i[r*8+c]}));
      end
      for (int c = 0; c < 8; c++) begin
        h1_d[r][c] = bfly_upper(1) [c] ? H1W'($signed(diff[c-1])) - H1W'($signed(diff[c])) :
            H1W'($signed(diff[c])) + H1W'($signed(diff[c+1]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      h1_q <= h1_d;
    end
  end

  // Stage 2: remaining horizontal levels
  logic signed [7:0][7:0][H3W-1:0] h3_d, h3_q;

  always_comb begin
    logic signed [7:0][H3W-1:0] h2;
    for (int r = 0; r < 8; r++) begin
      for (int c = 0; c < 8; c++) begin
        h2[c] = bfly_upper(2) [c] ? H3W'($signed(h1_q[r][c-2])) - H3W'($signed(h1_q[r][c])) :
            H3W'($signed(h1_q[r][c])) + H3W'($signed(h1_q[r][c+2]));
      end
      for (int c = 0; c < 8; c++) begin
        if (mode4_q[0]) begin
          h3_d[r][c] = h2[c];
        end else begin
          h3_d[r][c] = bfly_upper(4) [c] ? $signed(h2[c-4]) - $signed(h2[c]) :
              $signed(h2[c]) + $signed(h2[c+4]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      h3_q <= h3_d;
    end
  end

  // Stage 3: vertical levels
  logic signed [7:0][7:0][V3W-1:0] v3_d, v3_q;

  always_comb begin
    logic signed [7:0][V3W-1:0] v1, v2;
    for (int c = 0; c < 8; c++) begin
      for (int r = 0; r < 8; r++) begin
        v1[r] = bfly_upper(1) [r] ? V3W'($signed(h3_q[r-1][c])) - V3W'($signed(h3_q[r][c])) :
            V3W'($signed(h3_q[r][c])) + V3W'($signed(h3_q[r+1][c]));
      end
      for (int r = 0; r < 8; r++) begin
        v2[r] = bfly_upper(2) [r] ? $signed(v1[r-2]) - $signed(v1[r]) :
            $signed(v1[r]) + $signed(v1[r+2]);
      end
      for (int r = 0; r < 8; r++) begin
        if (mode4_q[1]) begin
          v3_d[r][c] = v2[r];
        end else begin
          v3_d[r][c] = bfly_upper(4) [r] ? $signed(v2[r-4]) - $signed(v2[r]) :
              $signed(v2[r]) + $signed(v2[r+4]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      v3_q <= v3_d;
    end
  end

  // Stage 4: magnitudes summed by 2x2 groups
  logic [3:0][3:0][PartW-1:0] part_d, part_q;

  always_comb begin
    for (int q = 0; q < 4; q++) begin
      for (int g = 0; g < 4; g++) begin
        part_d[q][g] = '0;
        for (int k = 0; k < 4; k++) begin
          int r;
          int c;
          logic signed [V3W-1:0] value;
          r = (q / 2) * 4 + (g / 2) * 2 + k / 2;
          c = (q % 2) * 4 + (g % 2) * 2 + k % 2;
          value = $signed(v3_q[r][c]);
          part_d[q][g] = part_d[q][g] + PartW'(value < 0 ? -value : value);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      part_q <= part_d;
    end
  end

  // Stage 5: quadrant sums
  logic [3:0][QuadW-1:0] quad_d, quad_q;

  always_comb begin
    for (int q = 0; q < 4; q++) begin
      quad_d[q] = QuadW'(part_q[q][0]) + QuadW'(part_q[q][1]) + QuadW'(part_q[q][2])
          + QuadW'(part_q[q][3]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      quad_q <= quad_d;
    end
  end

  // Stage 6: normalization
  logic [SatdW-1:0] satd_d, satd_q;
  logic [3:0][Satd4W-1:0] satd4_d, satd4_q;

  always_comb begin
    logic [SatdW-1:0] total;
    total = '0;
    for (int q = 0; q < 4; q++) begin
      satd4_d[q] = Satd4W'((QuadW'(quad_q[q]) + 1'b1) >> 1);
      total = total + SatdW'(quad_q[q]);
    end
    if (mode4_q[4]) begin
      satd_d = SatdW'(satd4_d[0]) + SatdW'(satd4_d[1]) + SatdW'(satd4_d[2]) + SatdW'(satd4_d[3]);
    end else begin
      satd_d  = (total + SatdW'(2)) >> 2;
      satd4_d = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      satd_q  <= satd_d;
      satd4_q <= satd4_d;
    end
  end

  assign out_valid_o = valid_q[SatdLatency-1];
  assign out_tag_o = tag_q[SatdLatency-1];
  assign satd_o = satd_q;
  assign satd4_o = satd4_q;

  `ALR_ASSERT_KNOWN(satd_in_valid_known, in_valid_i)
  `ALR_ASSERT_KNOWN(satd_in_data_known, in_valid_i ? {src_i, pred_i} : '0)
  `ALR_ASSERT_KNOWN(satd_out_known, out_valid_o ? satd_o : '0)

endmodule
