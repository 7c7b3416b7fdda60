// Flat quantizer on every lane of a beat: the coefficient magnitude is
// multiplied by the scale of qp mod 6 in the first stage, then rounded with
// the intra or inter offset and shifted in the second. The coefficients
// travel along so that the statistics can measure the quantization error.
`include "alr_assert.svh"

module alr_tq_quant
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
    output lane_vec_t level_o,
    output lane_vec_t coef_o,
    output tq_meta_t  out_meta_o
);

  localparam int unsigned ProdW = 31;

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

  // Stage 1: magnitude times scale
  logic [Lanes-1:0][ProdW-1:0] prod_q;
  logic [Lanes-1:0] neg_q;
  lane_vec_t coef_q;

  always_ff @(posedge clk_i) begin
    if (en) begin
      meta_q[0] <= in_meta_i;
      coef_q    <= in_i;
      for (int l = 0; l < Lanes; l++) begin
        logic signed [CoefW:0] value;
        logic [CoefW-1:0] magnitude;
        value = (CoefW + 1)'($signed(in_i[l]));
        magnitude = CoefW'(value < 0 ? -value : value);
        neg_q[l]  <= value < 0;
        prod_q[l] <= ProdW'(magnitude) * ProdW'(quant_scale(in_meta_i.qp_rem));
      end
    end
  end

  // Stage 2: offset, shift and clip
  always_ff @(posedge clk_i) begin
    if (en) begin
      logic [4:0] qbits;
      logic [ProdW-1:0] offset;
      qbits = 5'd14 + 5'(meta_q[0].qp_per) + 5'd15 - 5'(meta_q[0].bit_depth) -
          5'(meta_q[0].log2_size);
      offset = (meta_q[0].intra ? ProdW'(171) : ProdW'(85)) << (qbits - 5'd9);
      meta_q[1] <= meta_q[0];
      coef_o    <= coef_q;
      for (int l = 0; l < Lanes; l++) begin
        logic [  ProdW:0] magnitude;
        logic [CoefW-1:0] clipped;
        magnitude = ((ProdW + 1)'(prod_q[l]) + (ProdW + 1)'(offset)) >> qbits;
        clipped   = (magnitude > 32'd32767) ? 16'd32767 : magnitude[CoefW-1:0];
        level_o[l] <= neg_q[l] ? -clipped : clipped;
      end
    end
  end

  assign out_valid_o = valid_q[1];
  assign out_meta_o  = meta_q[1];

  `ALR_ASSERT_KNOWN(quant_valid_known, in_valid_i)
  `ALR_ASSERT(quant_qp_range, in_valid_i |-> in_meta_i.qp_rem <= 3'd5 && in_meta_i.qp_per <= 4'd10)

endmodule
