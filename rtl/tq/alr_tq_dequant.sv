// HEVC scaling with flat lists on every lane of a beat, clipped to 16 bits
`include "alr_assert.svh"

module alr_tq_dequant
  import alr_pkg::*;
  import alr_tq_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      clear_i,
    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  lane_vec_t in_i,
    input  tq_meta_t  in_meta_i,
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output lane_vec_t out_o,
    output tq_meta_t  out_meta_o
);

  localparam int unsigned ProdW = 40;

  logic en;
  logic [1:0] valid_q;
  tq_meta_t [1:0] meta_q;

  assign en = !valid_q[1] || out_ready_i;
  assign in_ready_o = en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else if (en) begin
      valid_q <= {valid_q[0], in_valid_i};
    end
  end

  // Stage 1: level times scale
  logic signed [Lanes-1:0][ProdW-1:0] prod_q;

  always_ff @(posedge clk_i) begin
    if (en) begin
      logic signed [ProdW-1:0] scale;
      scale = ProdW'({level_scale(in_meta_i.qp_rem), 4'd0}) <<< in_meta_i.qp_per;
      meta_q[0] <= in_meta_i;
      for (int l = 0; l < Lanes; l++) begin
        prod_q[l] <= ProdW'($signed(in_i[l])) * scale;
      end
    end
  end

  // Stage 2: round, shift and clip
  always_ff @(posedge clk_i) begin
    if (en) begin
      logic [3:0] shift;
      shift = 4'(meta_q[0].bit_depth) + 4'(meta_q[0].log2_size) - 4'd5;
      meta_q[1] <= meta_q[0];
      for (int l = 0; l < Lanes; l++) begin
        logic signed [ProdW-1:0] rounded;
        rounded = ($signed(prod_q[l]) + (ProdW'(1) <<< (shift - 1'b1))) >>> shift;
        out_o[l] <= clip16(48'(rounded));
      end
    end
  end

  assign out_valid_o = valid_q[1];
  assign out_meta_o  = meta_q[1];

  `ALR_ASSERT_KNOWN(dequant_valid_known, in_valid_i)
  `ALR_ASSERT(dequant_qp_range,
              in_valid_i |-> in_meta_i.qp_rem <= 3'd5 && in_meta_i.qp_per <= 4'd10)

endmodule
