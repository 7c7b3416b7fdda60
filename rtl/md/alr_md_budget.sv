// Cycle budget of the S2 sequencer. The cycle guard gives each CU its drop
// level, and we turn the level into the evaluations the CU leaves out. In
// simulation we also count the cycles of the CTU, and of every CU from the
// end of the CU before it to its own end, against what the guard charged.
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
    input  logic                         eval_end_i,
    input  logic                         cu_done_i,
    input  logic      [             3:0] done_idx_i,
    input  logic                         cu_azb_i,
    input  pred_e                        choice_i,
    input  logic      [     CtuIdxW-1:0] ctu_idx_i,
    input  logic                         done_i,
    input  logic                         port_wait_i,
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
      .cu_end_i     (eval_end_i),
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
  logic [15:0] port_cycles_q;
  logic        port_wait;

  // AXI4 bounds no ready latency, so the cycles in which the end of the CTU
  // waits only for the write port to take the motion field are left out.
  assign port_wait = port_wait_i && (state_i == SCtuWait);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q <= '0;
      port_cycles_q <= '0;
    end else if (!clear_i) begin
      if (ctu_start_i) begin
        cycles_q <= '0;
        port_cycles_q <= '0;
      end else if (port_wait) begin
        port_cycles_q <= port_cycles_q + 16'd1;
      end else begin
        cycles_q <= cycles_q + 16'd1;
      end
    end
  end

  // Charge of each CU, in used the cycle after its evaluation ends
  logic                  eval_end_q;
  logic     [       3:0] eval_idx_q;
  logic     [CycleW-1:0] used_before_q;
  logic     [      15:0] charge_q      [MaxCusPerCtu];
  cu_desc_t              desc_q        [MaxCusPerCtu];
  pred_e                 choice_q      [MaxCusPerCtu];
  logic     [       2:0] level_q       [MaxCusPerCtu];

  always_ff @(posedge clk_i) begin
    eval_end_q <= eval_end_i && rst_ni && !clear_i;
    if (eval_end_i) begin
      eval_idx_q <= cu_idx_i;
      desc_q[cu_idx_i] <= cu_o;
      choice_q[cu_idx_i] <= choice_i;
      level_q[cu_idx_i] <= level;
    end
    if (eval_end_q && rst_ni) begin
      charge_q[eval_idx_q] <= 16'(used - used_before_q);
      used_before_q <= used;
    end
    if (state_i == SWalk) begin
      used_before_q <= used;
    end
  end

  // A CU counts from the end of the one before it, or from the walk for the
  // first, since the next CU may start while a CU's transforms run. The
  // check comes two cycles after the end, once the charge is in the table.
  logic [15:0] last_end_q;
  logic [ 1:0] cu_done_q;
  logic [ 3:0] done_idx_q;
  logic [15:0] cu_cycles_q;

  // A CU that ends in the cycle of the clear belongs to the abandoned CTU, whose charges the
  // clear has dropped, so neither it nor one still in the pipe is checked.
  always_ff @(posedge clk_i) begin
    cu_done_q <= {cu_done_q[0], cu_done_i} & {2{rst_ni && !clear_i}};
    if (state_i == SWalk) begin
      last_end_q <= cycles_q;
    end
    if (cu_done_i) begin
      done_idx_q  <= done_idx_i;
      cu_cycles_q <= cycles_q - last_end_q;
      last_end_q  <= cycles_q;
    end
    if (cu_done_q[1] && rst_ni && $test$plusargs("md_cycles")) begin
      $display(
          "md_cu ctu %0d cu %0d size %0d part %0d intra %0d nxn %0d choice %0d level %0d cycles %0d charged %0d",
          ctu_idx_i, done_idx_q, desc_q[done_idx_q].log2_size, desc_q[done_idx_q].part,
          desc_q[done_idx_q].intra_only, desc_q[done_idx_q].nxn, choice_q[done_idx_q],
          level_q[done_idx_q], cu_cycles_q, charge_q[done_idx_q]);
    end
    if (done_i && $test$plusargs("md_cycles")) begin
      $display("md_cycles ctu %0d cycles %0d charged %0d port_wait %0d", ctu_idx_i, cycles_q, used,
               port_cycles_q);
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
  `ALR_ASSERT(seq_cu_within_charge, cu_done_q[1] |-> 32'(cu_cycles_q) <= 32'(charge_q[done_idx_q]))
  `ALR_ASSERT(seq_cycles_within_charge, done_i |-> 32'(cycles_q) <= 32'(used))
`else
  logic unused_report;
  assign unused_report = ^{ctu_start_i, choice_i, ctu_idx_i, done_i, cu_done_i, done_idx_i,
                           port_wait_i};
`endif

endmodule
