// QpY in decoding order. A CU that starts a quantization group predicts the
// group's QP from its left and above neighbours inside the CTU and from the
// previous CU, and clamps the rate-control target, raised by the bin pressure
// offset, to what one delta can reach. The delta is coded by the first CU of
// the group with a residual, and a CU's QpY is the predicted QP until then.
`include "alr_assert.svh"

module alr_md_qp
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic              frame_start_i,
    input logic signed [6:0] slice_qp_i,
    input logic        [1:0] qg_depth_i,
    input logic        [3:0] bit_depth_i,

    input  logic                        cu_start_i,
    input  logic        [          4:0] cu_x_i,
    input  logic        [          4:0] cu_y_i,
    input  logic        [          2:0] cu_log2_i,
    input  logic signed [          6:0] target_i,
    input  logic        [PressureW-1:0] offset_i,
    output logic signed [          6:0] qp_cu_o,

    input  logic              cu_end_i,
    input  logic              has_residual_i,
    output logic              delta_coded_o,
    output logic signed [6:0] delta_o,
    output logic signed [6:0] qp_y_o,

    output logic signed [15:0][6:0] map_o
);

  logic signed [15:0][6:0] map_q;
  logic signed [ 6:0]      prev_q;
  logic signed [ 6:0]      pred_q;
  logic signed [ 6:0]      qp_cu_q;
  logic                    coded_q;
  logic        [ 2:0]      qg_log2;
  logic                    starts_group;
  logic signed [ 6:0]      qp_a;
  logic signed [ 6:0]      qp_b;
  logic signed [ 7:0]      pred_d;
  logic signed [ 6:0]      half_offset;
  logic signed [ 7:0]      low;
  logic signed [ 7:0]      high;
  logic signed [ 6:0]      qp_y_d;

  assign qg_log2 = 3'd5 - 3'(qg_depth_i);
  assign starts_group = ((cu_x_i & 5'((1 << qg_log2) - 1)) == '0) &&
      ((cu_y_i & 5'((1 << qg_log2) - 1)) == '0);

  // Neighbours of the group, inside the CTU only
  assign qp_a = (cu_x_i == '0) ? prev_q : map_q[{cu_y_i[4:3], 2'(cu_x_i[4:3]-2'd1)}];
  assign qp_b = (cu_y_i == '0) ? prev_q : map_q[{2'(cu_y_i[4:3]-2'd1), cu_x_i[4:3]}];
  assign pred_d = (8'(qp_a) + 8'(qp_b) + 8'sd1) >>> 1;
  assign half_offset = 7'(3 * (32'(bit_depth_i) - 8));
  assign low = pred_d - 8'sd26 - 8'(half_offset);
  assign high = pred_d + 8'sd25 + 8'(half_offset);

  // Target with the pressure offset, at most 51
  logic signed [7:0] raised;
  logic signed [7:0] target;

  assign raised = 8'(target_i) + $signed({4'b0000, offset_i});
  assign target = (raised > 8'sd51) ? 8'sd51 : raised;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_q  <= '0;
      pred_q  <= '0;
      qp_cu_q <= '0;
      coded_q <= 1'b0;
      map_q   <= '0;
    end else if (clear_i) begin
      coded_q <= 1'b0;
    end else begin
      if (frame_start_i) begin
        prev_q <= slice_qp_i;
      end
      if (cu_start_i && starts_group) begin
        pred_q  <= 7'(pred_d);
        coded_q <= 1'b0;
        if (target < low) begin
          qp_cu_q <= 7'(low);
        end else if (target > high) begin
          qp_cu_q <= 7'(high);
        end else begin
          qp_cu_q <= 7'(target);
        end
      end
      if (cu_end_i) begin
        prev_q <= qp_y_d;
        if (has_residual_i) begin
          coded_q <= 1'b1;
        end
        for (int b = 0; b < 16; b++) begin
          logic [4:0] bx;
          logic [4:0] by;
          bx = 5'(8 * (b % 4));
          by = 5'(8 * (b / 4));
          if (bx >= cu_x_i && 6'(bx) < 6'(cu_x_i) + (6'd1 << cu_log2_i) &&
              by >= cu_y_i && 6'(by) < 6'(cu_y_i) + (6'd1 << cu_log2_i)) begin
            map_q[b] <= qp_y_d;
          end
        end
      end
    end
  end

  assign qp_y_d = (coded_q || has_residual_i) ? qp_cu_q : pred_q;
  assign qp_cu_o = qp_cu_q;
  assign delta_coded_o = has_residual_i && !coded_q;
  assign delta_o = (has_residual_i && !coded_q) ? 7'(qp_cu_q - pred_q) : '0;
  assign qp_y_o = qp_y_d;
  assign map_o = map_q;

  `ALR_ASSERT(qp_range, cu_end_i |-> (qp_y_d <= 7'sd51))

endmodule
