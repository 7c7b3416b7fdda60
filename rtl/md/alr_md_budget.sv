// Cycle budget of the S2 sequencer. The cycle guard gives each CU its drop
// level, and we turn the level into the evaluations the CU leaves out. In
// simulation we also count the cycles of every CU and of the CTU against
// what the guard charged for them.
`include "alr_assert.svh"

module alr_md_budget
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic                         walk_start_i,
    input  cu_desc_t  [MaxCusPerCtu-1:0] cu_list_i,
    input  logic      [             4:0] num_cu_i,
    input  md_state_e                    state_i,
    input  logic                         ctu_start_i,
    input  logic      [             3:0] cu_idx_i,
    input  logic                         cu_done_i,
    input  logic                         cu_azb_i,
    input  pred_e                        choice_i,
    input  logic      [     CtuIdxW-1:0] ctu_idx_i,
    input  logic                         done_i,
    output cu_desc_t                     cu_o,
    output logic                         ready_o,
    output logic                         level_valid_o,
    output logic      [             2:0] level_o,
    output logic                         one_cand_o,
    output logic                         no_intra_check_o,
    output logic                         no_merge_res_o,
    output logic                         ref_half_en_o,
    output logic                         ref_quarter_en_o
);
  cu_desc_t cu_walk;
  logic [2:0] level;
  logic [CycleW-1:0] used;

  assign cu_walk = cu_list_i[cu_idx_i];

  alr_md_cguard u_cguard (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .start_i      (walk_start_i),
      .cu_list_i    (cu_list_i),
      .num_cu_i     (num_cu_i),
      .cu_start_i   (state_i == SCuStart),
      .cu_idx_i     (cu_idx_i),
      .cu_end_i     (cu_done_i),
      .cu_azb_i     (cu_azb_i),
      .ready_o      (ready_o),
      .level_valid_o(level_valid_o),
      .level_o      (level),
      .used_o       (used)
  );

  // The level drops N×N, two intra candidates, the refinement steps, the
  // intra check and the merge residual, in that order
  always_comb begin
    cu_o = cu_walk;
    cu_o.nxn = cu_walk.nxn && (level < 3'(LevelNoNxN));
  end

  assign one_cand_o = (level >= 3'(LevelOneCand));
  assign no_intra_check_o = !cu_walk.intra_only && (level >= 3'(LevelNoIntraCheck));
  assign no_merge_res_o = (level >= 3'(LevelNoMergeRes));
  assign ref_half_en_o = (level < 3'(LevelNoHalf));
  assign ref_quarter_en_o = (level < 3'(LevelNoQuarter));
  assign level_o = level;

  // Cycles of every CU and of the CTU in S2 against their charges
`ifndef SYNTHESIS
  logic [15:0] cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q <= '0;
    end else if (!clear_i) begin
      cycles_q <= ctu_start_i ? '0 : cycles_q + 16'd1;
    end
  end

  logic [15:0] cu_begin_q;
  logic [CycleW-1:0] cu_used_q;
  logic cu_done_q;
  logic [3:0] cu_done_idx_q;
  logic [15:0] cu_cycles_q;
  logic [2:0] cu_done_log2_q;
  part_mode_e cu_done_part_q;
  logic cu_done_intra_q;
  logic cu_done_nxn_q;
  pred_e cu_done_choice_q;

  always_ff @(posedge clk_i) begin
    cu_done_q <= cu_done_i && rst_ni;
    if (state_i == SCuStart) begin
      cu_begin_q <= cycles_q;
    end
    if (cu_done_i) begin
      cu_done_idx_q <= cu_idx_i;
      cu_done_log2_q <= cu_o.log2_size;
      cu_done_part_q <= cu_o.part;
      cu_done_intra_q <= cu_o.intra_only;
      cu_done_nxn_q <= cu_o.nxn;
      cu_done_choice_q <= choice_i;
      cu_cycles_q <= cycles_q - cu_begin_q + 16'd1;
    end
    // The charge of a CU is in used the cycle after it ends
    if (cu_done_q && rst_ni) begin
      if ($test$plusargs("md_cycles")) begin
        $display(
            "md_cu ctu %0d cu %0d size %0d part %0d intra %0d nxn %0d choice %0d level %0d cycles %0d charged %0d",
            ctu_idx_i, cu_done_idx_q, cu_done_log2_q, cu_done_part_q, cu_done_intra_q,
            cu_done_nxn_q, cu_done_choice_q, level, cu_cycles_q, used - cu_used_q);
      end
      cu_used_q <= used;
    end
    if (state_i == SWalk) begin
      cu_used_q <= used;
    end
    if (done_i && $test$plusargs("md_cycles")) begin
      $display("md_cycles ctu %0d cycles %0d charged %0d", ctu_idx_i, cycles_q, used);
    end
  end

  // Cycles spent in each sequencer state over the CTU
  localparam int unsigned NumStates = 64;
  int unsigned state_cycles_q[NumStates];

  function automatic string state_name(input logic [5:0] state);
    md_state_e named;
    named = md_state_e'(state);
    return named.name();
  endfunction

  always_ff @(posedge clk_i) begin
    for (int state = 0; state < NumStates; state++) begin
      if (state_i == SPrep) begin
        state_cycles_q[state] <= 0;
      end else if (state == int'(state_i)) begin
        state_cycles_q[state] <= state_cycles_q[state] + 1;
      end
    end
    if (done_i && $test$plusargs("md_states")) begin
      for (int state = 0; state < NumStates; state++) begin
        if (state_cycles_q[state] != 0) begin
          $display("md_states ctu %0d %s %0d", ctu_idx_i, state_name(6'(state)),
                   state_cycles_q[state]);
        end
      end
    end
  end

  // Each CU within its own charge, and the CTU within its final U
  `ALR_ASSERT(seq_cu_within_charge, cu_done_q |-> 32'(cu_cycles_q) <= 32'(used - cu_used_q))
  `ALR_ASSERT(seq_cycles_within_charge, done_i |-> 32'(cycles_q) <= 32'(used))
`else
  logic unused_report;
  assign unused_report = ^{ctu_start_i, choice_i, ctu_idx_i, done_i};
`endif

endmodule
