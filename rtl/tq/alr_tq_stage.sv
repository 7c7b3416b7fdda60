// One-dimensional transform of a 32-lane beat for blocks of 8x8 to 32x32:
// one 32-point, two 16-point or four 8-point transforms run side by side and
// the block size picks the result. The last stage rounds, shifts and clips to
// 16 bits. The whole pipeline stalls as one when its output is not taken.
`include "alr_assert.svh"

module alr_tq_stage
  import alr_pkg::*;
  import alr_tq_pkg::*;
#(
    parameter bit Inverse = 1'b0,
    parameter bit Second = 1'b0,
    parameter int unsigned InW = 16
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             clear_i,
    input  logic                             in_valid_i,
    output logic                             in_ready_o,
    input  logic signed [Lanes-1:0][InW-1:0] in_i,
    input  tq_meta_t                         in_meta_i,
    output logic                             out_valid_o,
    input  logic                             out_ready_i,
    output lane_vec_t                        out_o,
    output tq_meta_t                         out_meta_o
);

  localparam int unsigned Depth = 4;
  localparam int unsigned SumW = InW + 15;

  logic en;
  logic [Depth-1:0] valid_q;
  tq_meta_t [Depth-1:0] meta_q;

  assign en = !valid_q[Depth-1] || out_ready_i;
  assign in_ready_o = en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else if (en) begin
      valid_q <= {valid_q[Depth-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      meta_q <= {meta_q[Depth-2:0], in_meta_i};
    end
  end

  // Transforms of every size
  logic signed [Lanes-1:0][SumW-1:0] sum32, sum16, sum8;

  if (Inverse) begin : g_size32_inv
    alr_tq_ipb #(
        .N(32),
        .InW(InW),
        .SumW(SumW)
    ) u_pb (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (en),
        .x_i   (in_i),
        .y_o   (sum32)
    );
  end else begin : g_size32_fwd
    alr_tq_fpb #(
        .N(32),
        .InW(InW),
        .SumW(SumW)
    ) u_pb (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (en),
        .x_i   (in_i),
        .y_o   (sum32)
    );
  end

  for (genvar i = 0; i < 2; i++) begin : g_size16
    if (Inverse) begin : g_inv
      alr_tq_ipb #(
          .N(16),
          .InW(InW),
          .SumW(SumW)
      ) u_pb (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .en_i  (en),
          .x_i   (in_i[16*i+:16]),
          .y_o   (sum16[16*i+:16])
      );
    end else begin : g_fwd
      alr_tq_fpb #(
          .N(16),
          .InW(InW),
          .SumW(SumW)
      ) u_pb (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .en_i  (en),
          .x_i   (in_i[16*i+:16]),
          .y_o   (sum16[16*i+:16])
      );
    end
  end

  for (genvar i = 0; i < 4; i++) begin : g_size8
    if (Inverse) begin : g_inv
      alr_tq_ipb #(
          .N(8),
          .InW(InW),
          .SumW(SumW)
      ) u_pb (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .en_i  (en),
          .x_i   (in_i[8*i+:8]),
          .y_o   (sum8[8*i+:8])
      );
    end else begin : g_fwd
      alr_tq_fpb #(
          .N(8),
          .InW(InW),
          .SumW(SumW)
      ) u_pb (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .en_i  (en),
          .x_i   (in_i[8*i+:8]),
          .y_o   (sum8[8*i+:8])
      );
    end
  end

  // Round, shift and clip
  function automatic logic [4:0] stage_shift(input logic [2:0] log2_size,
                                             input logic [3:0] bit_depth);
    if (Inverse) begin
      return Second ? 5'd20 - 5'(bit_depth) : 5'd7;
    end
    return Second ? 5'(log2_size) + 5'd6 : 5'(log2_size) + 5'(bit_depth) - 5'd9;
  endfunction

  always_ff @(posedge clk_i) begin
    if (en) begin
      logic [4:0] shift;
      shift = stage_shift(meta_q[Depth-2].log2_size, meta_q[Depth-2].bit_depth);
      for (int l = 0; l < Lanes; l++) begin
        logic signed [SumW-1:0] sum;
        logic signed [47:0] rounded;
        case (meta_q[Depth-2].log2_size)
          3'd5: sum = sum32[l];
          3'd4: sum = sum16[l];
          default: sum = sum8[l];
        endcase
        rounded = (48'(sum) + (48'sd1 <<< (shift - 1'b1))) >>> shift;
        out_o[l] <= clip16(rounded);
      end
    end
  end

  assign out_valid_o = valid_q[Depth-1];
  assign out_meta_o  = meta_q[Depth-1];

  `ALR_ASSERT_KNOWN(stage_valid_known, in_valid_i)
  `ALR_ASSERT(stage_size_legal, in_valid_i |-> in_meta_i.log2_size inside {3'd3, 3'd4, 3'd5})

endmodule
