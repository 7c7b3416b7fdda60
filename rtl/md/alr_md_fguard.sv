// Frame-bit guard: holds the picture to its cap with an upper bound on every
// bit it can still produce. alr_rc's allowance already holds back the forced
// form of every later CTU; here we subtract the bounds of the three CTUs still
// in flight and of this CTU so far, then let a CU or a transform block spend
// bits only if the rest of the CTU still fits in its forced form. A CTU whose
// S1 split cannot fit even fully forced is forced whole and walked again in
// the split that the picture edges infer.
`include "alr_assert.svh"

module alr_md_fguard
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic                         ctu_start_i,
    input  logic                         frame_first_i,
    input  logic                  [31:0] allow_i,
    input  alr_pkg::guard_terms_t        terms_i,
    input  logic                  [ 4:0] num_cu_i,
    output logic                         ready_o,
    output logic                         rewalk_o,
    output logic                         whole_o,
    input  logic                         ctu_end_i,

    input logic       cu_start_i,
    input logic       intra_only_i,
    input logic       nxn_i,
    input logic [4:0] cus_after_i,

    input  logic             final_i,
    input  logic [RateW-1:0] rate_i,
    input  logic             intra_i,
    output logic             force_o,
    output logic             cu_forced_o,
    output logic             ctu_forced_o,

    input  logic           tu_valid_i,
    input  logic     [2:0] tu_log2_i,
    input  tq_stat_t       tu_stat_i,
    input  logic           bin_fit_i,
    output logic           fit_o
);

  localparam int unsigned BoundW = 36;
  localparam int unsigned RoomW = BoundW + 2;
  localparam int unsigned StartStages = 6;

  // Bits of the bound
  localparam int unsigned RegularBits = 6;
  localparam int unsigned SplitBits = 30;
  localparam int unsigned IntraCbfBits = 36;
  localparam int unsigned ResExtraBits = 124;
  localparam int unsigned IntraBins = 10;
  localparam int unsigned IntraNxnBins = 28;

  typedef logic [BoundW-1:0] bound_t;
  typedef logic signed [RoomW-1:0] room_t;

  // Start pipeline
  logic [StartStages-1:0] start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else if (clear_i) begin
      start_q <= '0;
    end else begin
      start_q <= {start_q[StartStages-2:0], ctu_start_i};
    end
  end

  // Fixed terms of the CTU
  bound_t close_on_q;
  bound_t close_off_q;
  bound_t start_fixed_q;
  bound_t forced_ctu_q;
  bound_t cu_bits_q;

  always_ff @(posedge clk_i) begin
    if (ctu_start_i) begin
      close_on_q <= bound_t'(SplitBits) + bound_t'(terms_i.fixed) + bound_t'(terms_i.sao_max);
      close_off_q <= bound_t'(SplitBits) + bound_t'(terms_i.fixed) + bound_t'(terms_i.sao_off);
      forced_ctu_q <= bound_t'(terms_i.forced_ctu);
      cu_bits_q <= bound_t'(terms_i.forced_cu);
    end
    if (start_q[0]) begin
      start_fixed_q <= close_off_q + bound_t'(num_cu_i) * cu_bits_q;
    end
  end

  // Bounds of the three CTUs before this one, newest first
  logic [2:0][BoundW-1:0] history_q;
  bound_t pair_q;
  bound_t oldest_q;
  bound_t flight_q;
  bound_t used_q;
  logic forced_q;
  logic whole_q;
  bound_t ctu_bound;

  assign ctu_bound = whole_q ? forced_ctu_q : used_q + (forced_q ? close_off_q : close_on_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (clear_i || (ctu_start_i && frame_first_i)) begin
      history_q <= '0;
    end else if (ctu_end_i) begin
      history_q <= {history_q[1:0], ctu_bound};
    end
  end

  always_ff @(posedge clk_i) begin
    pair_q   <= history_q[0] + history_q[1];
    oldest_q <= history_q[2];
    flight_q <= pair_q + oldest_q;
  end

  // Start check, and what is left of the allowance for this CTU
  room_t  avail_q;
  bound_t start_need_q;
  logic   ready_q;

  always_ff @(posedge clk_i) begin
    if (start_q[2]) begin
      avail_q <= room_t'(allow_i) - room_t'(flight_q);
      start_need_q <= flight_q + start_fixed_q;
    end
    if (start_q[3]) begin
      avail_q <= avail_q - room_t'(close_on_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      whole_q <= 1'b0;
      ready_q <= 1'b0;
    end else if (clear_i || ctu_start_i || ctu_end_i) begin
      // Cleared at the end too, because the walk at the next CTU start reads whole_o
      whole_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      if (start_q[3]) begin
        whole_q <= (start_need_q > bound_t'(allow_i));
      end
      if (start_q[5]) begin
        ready_q <= 1'b1;
      end
    end
  end

  assign rewalk_o = start_q[4] && whole_q;
  assign ready_o  = ready_q;
  assign whole_o  = whole_q;

  // Room for the current CU and its TUs, less the later CUs at their forced charge
  room_t later_q;
  room_t base_q;
  room_t room_q;
  room_t left_q;

  always_ff @(posedge clk_i) begin
    later_q <= room_t'(cus_after_i) * room_t'(cu_bits_q);
    base_q  <= avail_q - later_q;
    room_q  <= base_q - room_t'(used_q);
    left_q  <= avail_q - room_t'(used_q);
  end

  // CU check of an inter-allowed CU, on the rate taken one cycle late, off the
  // path through the cost comparisons. The decision of the skip exits is
  // committed a cycle into the final pass for the same reason.
  logic [RateW-1:0] rate_q;
  logic intra_q;
  room_t cu_need;
  logic decided_q;
  logic decide_q;
  logic intra_cu_q;
  logic first_final;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_q  <= '0;
      intra_q <= 1'b0;
    end else begin
      rate_q  <= rate_i;
      intra_q <= intra_i;
    end
  end

  assign cu_need = (room_t'(rate_q) << 2) + (room_t'(rate_q) << 1) +
      (intra_q ? room_t'(IntraCbfBits) : '0);
  assign force_o = forced_q || (cu_need > room_q);
  assign first_final = final_i && !decided_q && !intra_cu_q;

  // Intra-only CUs are checked when they start, with a fixed bound
  bound_t intra_bits;
  room_t  intra_need;
  logic   intra_check;
  logic   intra_force;

  assign intra_bits = nxn_i ? bound_t'(RegularBits * IntraNxnBins) + bound_t'(IntraCbfBits) :
      bound_t'(RegularBits * IntraBins) + bound_t'(IntraCbfBits);
  assign intra_need = room_t'(intra_bits) + room_t'(cus_after_i) * room_t'(cu_bits_q);
  assign intra_check = cu_start_i && intra_only_i;
  assign intra_force = forced_q || (intra_need > left_q);

  // Transform block bound, formed in one register stage
  logic [10:0] num_nz;
  logic [19:0] abs_sum;
  bound_t nsb;
  bound_t coded_sb;
  bound_t processed_sb;
  bound_t greater1;
  bound_t strings;
  bound_t level_bits;
  bound_t regular;
  bound_t bypass;
  bound_t tu_bits;

  assign num_nz  = tu_stat_i.num_nz;
  assign abs_sum = tu_stat_i.abs_sum;

  always_comb begin
    logic [4:0] abs_width;
    bound_t above_one;
    bound_t past_eighth;
    bound_t spread;
    abs_width = '0;
    for (int b = 0; b < 20; b++) begin
      if (abs_sum[b]) begin
        abs_width = 5'(b + 1);
      end
    end
    nsb = bound_t'(1) << (2 * (tu_log2_i - 3'd2));
    coded_sb = (bound_t'(num_nz) < nsb) ? bound_t'(num_nz) : nsb;
    processed_sb = (bound_t'(num_nz) + bound_t'(1) < nsb) ? bound_t'(num_nz) + bound_t'(1) : nsb;
    greater1 = (bound_t'(num_nz) < (coded_sb << 3)) ? bound_t'(num_nz) : (coded_sb << 3);
    above_one = (bound_t'(abs_sum) > bound_t'(num_nz)) ? bound_t'(abs_sum) - bound_t'(num_nz) : '0;
    past_eighth = (num_nz > 11'd8) ? bound_t'(num_nz) - bound_t'(8) : '0;
    strings = (above_one + past_eighth < bound_t'(num_nz)) ? above_one + past_eighth :
        bound_t'(num_nz);
    spread = bound_t'(num_nz) * bound_t'(abs_width);
    level_bits = (bound_t'(abs_sum) < spread) ? bound_t'(abs_sum) : spread;

    // Last-position prefixes, coded sub-block flags, significance, greater-1, greater-2
    regular = bound_t'(4 * 32'(tu_log2_i) - 2) + ((nsb > bound_t'(2)) ? nsb - bound_t'(2) : '0) +
        (processed_sb << 4) + greater1 + coded_sb;

    // Last-position suffixes, signs and the coeff_abs_level_remaining strings
    bypass = ((bound_t'(tu_log2_i) - bound_t'(2)) << 1) + bound_t'(num_nz) + (strings << 3) +
        (level_bits << 1);

    tu_bits = (regular << 2) + (regular << 1) + bypass;
  end

  logic   stage1_q;
  logic   cbf_q;
  bound_t tu_need_q;
  bound_t tu_need_first_q;
  logic   res_first_q;
  logic   cu_forced_q;
  logic   tu_over;
  bound_t tu_need;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q <= 1'b0;
      cbf_q <= 1'b0;
      tu_need_q <= '0;
      tu_need_first_q <= '0;
    end else if (clear_i) begin
      stage1_q <= 1'b0;
    end else begin
      stage1_q <= tu_valid_i;
      if (tu_valid_i) begin
        cbf_q <= tu_stat_i.cbf;
        tu_need_q <= tu_bits;
        tu_need_first_q <= tu_bits + bound_t'(ResExtraBits);
      end
    end
  end

  // Checked against the allowance directly, since a keep in the cycle before
  // moves the used count that the registered room has not seen yet
  assign tu_need = res_first_q ? tu_need_first_q : tu_need_q;
  assign tu_over = forced_q || (room_t'(used_q) + room_t'(tu_need) > base_q);
  assign fit_o   = !cu_forced_q && !tu_over;

  // Used bound and flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      forced_q <= 1'b0;
      cu_forced_q <= 1'b0;
      intra_cu_q <= 1'b0;
      decided_q <= 1'b0;
      decide_q <= 1'b0;
      res_first_q <= 1'b0;
    end else if (clear_i || ctu_start_i) begin
      used_q <= '0;
      forced_q <= 1'b0;
      cu_forced_q <= 1'b0;
      intra_cu_q <= 1'b0;
      decided_q <= 1'b0;
      decide_q <= 1'b0;
      res_first_q <= 1'b0;
    end else begin
      decide_q <= first_final;
      if (first_final) begin
        decided_q <= 1'b1;
      end

      if (start_q[3] && (start_need_q > bound_t'(allow_i))) begin
        forced_q <= 1'b1;
      end

      if (cu_start_i) begin
        intra_cu_q  <= intra_only_i;
        decided_q   <= 1'b0;
        res_first_q <= 1'b1;
        cu_forced_q <= intra_check && intra_force;
        if (intra_check) begin
          forced_q <= intra_force;
          used_q   <= used_q + (intra_force ? cu_bits_q : intra_bits);
        end
      end

      if (decide_q) begin
        cu_forced_q <= force_o;
        forced_q    <= force_o;
        used_q      <= used_q + (force_o ? cu_bits_q : bound_t'(cu_need));
      end

      if (stage1_q && cbf_q && !cu_forced_q) begin
        if (tu_over) begin
          forced_q <= 1'b1;
        end else if (bin_fit_i) begin
          used_q <= used_q + tu_need;
          res_first_q <= 1'b0;
        end
      end
    end
  end

  assign cu_forced_o  = cu_forced_q;
  assign ctu_forced_o = forced_q;

  logic unused_stat;
  assign unused_stat = ^{tu_stat_i.distortion, tu_stat_i.pzb};

`ifndef SYNTHESIS
  // Start verdicts and bounds per CTU, for comparison with the model's log
  always_ff @(posedge clk_i) begin
    if (start_q[3] && $test$plusargs("alr_guard_log")) begin
      $display("alr_md_fguard: start flight %0d allow %0d need %0d", flight_q, allow_i,
               start_need_q);
    end
    if (ctu_end_i && $test$plusargs("alr_guard_log")) begin
      $display("alr_md_fguard: end bound %0d whole %0b forced %0b used %0d", ctu_bound, whole_q,
               forced_q, used_q);
    end
  end
`endif

  `ALR_ASSERT(fguard_no_tu_at_cu_start, !(cu_start_i && stage1_q))
  `ALR_ASSERT(fguard_no_tu_at_decision, !(decide_q && stage1_q))
  `ALR_ASSERT(fguard_no_cu_at_decision, !(decide_q && cu_start_i))
  `ALR_ASSERT(fguard_start_settled, cu_start_i || tu_valid_i || final_i |-> ready_q)
  `ALR_ASSERT(fguard_end_settled, ctu_end_i |-> ready_q && !stage1_q && !decide_q)
  // The registered rooms lag the used bound by one cycle and the count of later
  // CUs by three, so both must be settled when a decision reads them
  `ALR_ASSERT(fguard_room_settled, decide_q |-> $stable(used_q) && $past($stable(used_q))
                                   && $stable(cus_after_i) && $past($stable(cus_after_i)) && $past
                                   ($stable(cus_after_i), 2) && $past($stable(cus_after_i), 3))
  `ALR_ASSERT(fguard_intra_settled, intra_check |-> $stable(used_q))
  `ALR_ASSERT(fguard_tu_settled, stage1_q |-> $past(!cu_start_i) && $past(!cu_start_i, 2) && $past
                                 (!cu_start_i, 3))
  `ALR_ASSERT(fguard_forced_sticks, forced_q && !ctu_start_i && !clear_i |=> forced_q)
  `ALR_ASSERT(fguard_whole_forced, whole_q && ready_q |-> forced_q)
  `ALR_ASSERT(fguard_walk_unforced, ctu_start_i |-> !whole_q)

endmodule
