// Split depth and skip flag of the 8x8 blocks around the CU, for the context
// of split_cu_flag and cu_skip_flag. We keep the CTU's own blocks, its left
// column and the row above, which comes from a RAM written at the end of
// every CTU.
`include "alr_assert.svh"

module alr_cabac_bin_nbr
  import alr_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  logic               start_i,
    input  logic               ctu_start_i,
    input  logic [CtuColW-1:0] start_ctu_x_i,
    input  logic [CtuColW-1:0] ctu_x_i,
    input  logic [CtuRowW-1:0] ctu_y_i,
    input  logic               cu_done_i,
    input  logic               ctu_done_i,
    input  logic [        1:0] x8_i,
    input  logic [        1:0] y8_i,
    input  logic [        2:0] log2_size_i,
    input  logic               skip_i,
    output logic [        1:0] split_ctx32_o,
    output logic [        1:0] split_ctx16_o,
    output logic [        1:0] skip_ctx_o
);
  // Depth in bits 2:1 and skip in bit 0 of each 8x8
  logic [3:0][3:0][2:0] cur_q;
  logic [3:0][2:0]      left_q;
  logic [3:0][2:0]      above_q;
  logic [3:0][2:0]      above_rd;
  logic                 above_load_q;
  logic [1:0]           cu_depth;

  assign cu_depth = 2'(3'd5 - log2_size_i);

  // Row above, 64 entries for the 60 CTU columns so that every address is in range
  alr_ram_1r1w #(
      .Width(12),
      .Depth(64)
  ) u_above (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ctu_done_i),
      .waddr_i(ctu_x_i),
      .wdata_i(cur_q[3]),
      .re_i   (start_i),
      .raddr_i(start_ctu_x_i),
      .rdata_o(above_rd)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q <= '0;
      left_q <= '0;
      above_q <= '0;
      above_load_q <= 1'b0;
    end else if (clear_i) begin
      above_load_q <= 1'b0;
    end else begin
      above_load_q <= start_i;
      if (above_load_q) begin
        above_q <= above_rd;
      end
      if (ctu_start_i) begin
        cur_q <= '0;
      end
      if (cu_done_i) begin
        for (int y = 0; y < 4; y++) begin
          for (int x = 0; x < 4; x++) begin
            if ((2'(x) >> (log2_size_i - 3'd3)) == (x8_i >> (log2_size_i - 3'd3)) &&
                (2'(y) >> (log2_size_i - 3'd3)) == (y8_i >> (log2_size_i - 3'd3))) begin
              cur_q[y][x] <= {cu_depth, skip_i};
            end
          end
        end
      end
      if (ctu_done_i) begin
        left_q <= {cur_q[3][3], cur_q[2][3], cur_q[1][3], cur_q[0][3]};
      end
    end
  end

  // Left and above neighbours of the CU
  logic       left_avail;
  logic       above_avail;
  logic [2:0] left_cell;
  logic [2:0] above_cell;

  assign left_avail = (x8_i != '0) || (ctu_x_i != '0);
  assign above_avail = (y8_i != '0) || (ctu_y_i != '0);
  assign left_cell = (x8_i != '0) ? cur_q[y8_i][x8_i-2'd1] : left_q[y8_i];
  assign above_cell = (y8_i != '0) ? cur_q[y8_i-2'd1][x8_i] : above_q[x8_i];
  assign split_ctx32_o = {1'b0, left_avail && (left_cell[2:1] > 2'd0)} +
                         {1'b0, above_avail && (above_cell[2:1] > 2'd0)};
  assign split_ctx16_o = {1'b0, left_avail && (left_cell[2:1] > 2'd1)} +
                         {1'b0, above_avail && (above_cell[2:1] > 2'd1)};
  assign skip_ctx_o = {1'b0, left_avail && left_cell[0]} + {1'b0, above_avail && above_cell[0]};

endmodule
