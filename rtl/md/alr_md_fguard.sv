// Frame-bit guard: holds the CTU to the bit allowance that alr_rc gives it.
// A running estimate of the CTU's bits grows with the rate of every CU as the
// decision formed it and with the residual that rate did not count. Once a CU
// would take the estimate past the allowance, that CU and every later one are
// forced to skip, or to intra without residual, and their TUs lose their cbf.
`include "alr_assert.svh"

module alr_md_fguard
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic        ctu_start_i,
    input logic        row_first_i,
    input logic [31:0] allow_i,

    input logic       cu_start_i,
    input logic       intra_only_i,
    input logic       nxn_i,
    input logic [4:0] cus_after_i,

    input  logic             final_i,
    input  logic [RateW-1:0] rate_i,
    output logic             force_o,
    output logic             cu_forced_o,
    output logic             ctu_forced_o,

    input  logic           tu_valid_i,
    input  logic           tu_chroma_i,
    input  logic     [2:0] tu_log2_i,
    input  tq_stat_t       tu_stat_i,
    input  logic           bin_fit_i,
    output logic           fit_o
);

  localparam int unsigned EstW = 34;
  localparam int unsigned RowBits = 80;
  localparam int unsigned LaterCuBits = 2;
  localparam int unsigned IntraBits = 10;
  localparam int unsigned IntraNxnBits = 28;

  typedef logic [EstW-1:0] est_t;

  est_t estimate_q;
  logic forced_q;
  logic cu_forced_q;
  logic intra_cu_q;
  logic decided_q;
  est_t later;

  assign later = est_t'(cus_after_i) * est_t'(LaterCuBits);

  // Check of a CU against the allowance. The rate of the RD choice is taken
  // one cycle late, off the path through the cost comparisons. It is stable
  // from the last cost step to the end of the CU, and the decision of the
  // skip exits is committed a cycle into the final pass for the same reason.
  est_t rate_q;
  est_t intra_rate;
  logic intra_force;
  logic first_final;
  logic decide_q;
  logic intra_check;

  // Room left for the CU, also a cycle late: the estimate, the allowance and
  // the count of later CUs do not change in the cycle before a decision
  typedef logic signed [EstW:0] room_t;

  room_t room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_q <= '0;
      room_q <= '0;
    end else begin
      rate_q <= est_t'(rate_i);
      room_q <= room_t'(allow_i) - room_t'(estimate_q) - room_t'(later);
    end
  end

  assign force_o = forced_q || (room_t'(rate_q) > room_q);

  // Intra-only CUs are checked when they start, with a fixed rate
  assign intra_rate = nxn_i ? est_t'(IntraNxnBits) : est_t'(IntraBits);
  assign intra_force = forced_q || ((estimate_q + intra_rate + later) > est_t'(allow_i));
  assign first_final = final_i && !decided_q && !intra_cu_q;
  assign intra_check = cu_start_i && intra_only_i;

  // Residual the decision did not count: chroma, and every TU of intra-only CUs
  logic stage1_q;
  logic charged_q;
  logic cbf_q;
  est_t tu_bits_q;
  est_t tu_need_q;
  est_t tu_blocks_q;
  logic tu_over;

  // Sub-blocks that can hold a level, eight bits each
  est_t nsb;
  est_t blocks;
  est_t tu_bits;

  assign nsb = est_t'(1) << (2 * (tu_log2_i - 3'd2));
  assign blocks = ((est_t'(tu_stat_i.num_nz) < nsb) ? est_t'(tu_stat_i.num_nz) : nsb) << 3;
  assign tu_bits = est_t'(5) + (est_t'(tu_stat_i.num_nz) << 1) + est_t'(tu_stat_i.abs_sum) + blocks;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q    <= 1'b0;
      charged_q   <= 1'b0;
      cbf_q       <= 1'b0;
      tu_bits_q   <= '0;
      tu_need_q   <= '0;
      tu_blocks_q <= '0;
    end else if (clear_i) begin
      stage1_q <= 1'b0;
    end else begin
      stage1_q <= tu_valid_i;
      if (tu_valid_i) begin
        charged_q <= tu_chroma_i || intra_cu_q;
        cbf_q <= tu_stat_i.cbf;
        tu_bits_q <= tu_bits;
        tu_need_q <= tu_bits + later;
        tu_blocks_q <= blocks;
      end
    end
  end

  assign tu_over = forced_q || ((estimate_q + tu_need_q) > est_t'(allow_i));
  assign fit_o   = !cu_forced_q && !(charged_q && tu_over);

  // Estimate and flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      estimate_q <= '0;
      forced_q <= 1'b0;
      cu_forced_q <= 1'b0;
      intra_cu_q <= 1'b0;
      decided_q <= 1'b0;
      decide_q <= 1'b0;
    end else if (clear_i || ctu_start_i) begin
      estimate_q <= row_first_i ? est_t'(RowBits) : '0;
      forced_q <= 1'b0;
      cu_forced_q <= 1'b0;
      intra_cu_q <= 1'b0;
      decided_q <= 1'b0;
      decide_q <= 1'b0;
    end else begin
      decide_q <= first_final;
      if (first_final) begin
        decided_q <= 1'b1;
      end

      if (cu_start_i) begin
        intra_cu_q  <= intra_only_i;
        decided_q   <= 1'b0;
        cu_forced_q <= intra_check && intra_force;
        if (intra_check) begin
          forced_q <= intra_force;
          if (!intra_force) begin
            estimate_q <= estimate_q + intra_rate;
          end
        end
      end

      if (decide_q) begin
        cu_forced_q <= force_o;
        forced_q    <= force_o;
        if (!force_o) begin
          estimate_q <= estimate_q + rate_q;
        end
      end

      if (stage1_q && charged_q && cbf_q) begin
        if (tu_over || cu_forced_q) begin
          forced_q <= 1'b1;
        end else if (bin_fit_i) begin
          estimate_q <= estimate_q + tu_bits_q;
        end
      end

      // Luma the decision counted, all but its sub-blocks
      if (stage1_q && !charged_q && cbf_q && !cu_forced_q && bin_fit_i) begin
        estimate_q <= estimate_q + tu_blocks_q;
      end
    end
  end

  assign cu_forced_o  = cu_forced_q;
  assign ctu_forced_o = forced_q;

  logic unused_stat;
  assign unused_stat = ^{tu_stat_i.distortion, tu_stat_i.pzb};

  `ALR_ASSERT(fguard_no_tu_at_cu_start, !(cu_start_i && stage1_q))
  `ALR_ASSERT(fguard_no_tu_at_decision, !(decide_q && stage1_q))
  `ALR_ASSERT(fguard_no_cu_at_decision, !(decide_q && cu_start_i))
  `ALR_ASSERT(fguard_room_settled, decide_q |-> $stable(estimate_q) && $stable(cus_after_i))
  `ALR_ASSERT(fguard_forced_sticks, forced_q && !ctu_start_i && !clear_i |=> forced_q)

endmodule
