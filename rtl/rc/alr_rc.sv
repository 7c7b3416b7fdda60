// Rate control in S1, fixed-QP mode. The CTU QP is the frame QP plus the ROI
// offset, clipped to the programmed window and then to the legal range, and
// both lambdas are read from tables indexed by QP + QpBdOffsetY. The record is
// ready two cycles after the slot pulse, ahead of the searches that need it.
`include "alr_assert.svh"

module alr_rc
  import alr_pkg::*;
  import alr_rc_tables_pkg::*;
(
    // Only the fixed-QP fields are read. The coded bits and the source samples
    // are for CBR, VBR and adaptive quantization, which are not built yet.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  alr_pkg::frame_cfg_t cfg_i,
    input  logic                slot_start_i,
    input  alr_pkg::token_vec_t tokens_i,
    output logic                done_o,

    input  alr_pkg::ctu_info_t info_s1_i,
    input  logic               src_s1_valid_i,
    input  alr_pkg::src_row_t  src_s1_i,
    input  logic               ctu_bits_valid_i,
    input  alr_pkg::ctu_bits_t ctu_bits_i,
    output logic               res_valid_o,
    output logic               qg_valid_o,
    output alr_pkg::rc_res_t   res_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned QpW = 9;

  function automatic logic signed [QpW-1:0] clip(input logic signed [QpW-1:0] value,
                                                 input logic signed [QpW-1:0] low,
                                                 input logic signed [QpW-1:0] high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  // Pipeline valid: QP registered, record ready
  logic [1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else if (clear_i) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[0], slot_start_i && tokens_i[1].valid};
    end
  end

  // CTU QP
  logic signed [QpW-1:0] qp_q;
  logic [5:0] bd_offset_q;

  always_ff @(posedge clk_i) begin
    if (slot_start_i && tokens_i[1].valid) begin
      logic signed [QpW-1:0] qp, bd_offset;
      bd_offset = QpW'(6) * (QpW'(cfg_i.bit_depth) - QpW'(8));
      qp = QpW'(cfg_i.init_qp) + (cfg_i.roi_en ? QpW'(info_s1_i.roi_offset) : '0);
      qp = clip(qp, QpW'(cfg_i.min_qp), QpW'(cfg_i.max_qp));
      qp_q <= clip(qp, -bd_offset, QpW'(51));
      bd_offset_q <= 6'(bd_offset);
    end
  end

  // Lambda tables
  rc_res_t res_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[0]) begin
      logic [5:0] index;
      index = 6'(qp_q + QpW'(bd_offset_q));
      res_q.ctu_qp <= 7'(qp_q);
      for (int g = 0; g < NumQg; g++) begin
        res_q.qg_qp[g] <= 7'(qp_q);
      end
      res_q.md_lambda  <= MdLambdaTable[index];
      res_q.ime_lambda <= ImeLambdaTable[index];
      res_q.bit_allow  <= '1;
    end
  end

  assign res_o = res_q;
  assign res_valid_o = stage_q[1];
  assign qg_valid_o = stage_q[1];
  assign done_o = stage_q[1];

  `ALR_ASSERT(rc_depth_supported, stage_q[0] |-> cfg_i.bit_depth inside {4'd8, 4'd10})
  `ALR_ASSERT(rc_qp_legal, stage_q[0] |-> (qp_q <= 51) && (qp_q >= -$signed({3'b0, bd_offset_q})))
  `ALR_ASSERT(rc_one_record, res_valid_o |=> !res_valid_o)
  `ALR_ASSERT_KNOWN(rc_valid_known, res_valid_o)

endmodule
