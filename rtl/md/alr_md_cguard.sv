// S2 cycle guard. While the CTU's source loads, it adds up the floor charge
// of every CU (all optional evaluations dropped). Before each CU it gives the
// CU the lowest drop level whose worst charge still leaves the floor of the
// later CUs inside the 2,850-cycle allowance, and when the CU ends it charges
// what that level allows. Charges are fixed table values, never measured cycles.
`include "alr_assert.svh"

module alr_md_cguard
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic                        start_i,
    input  cu_desc_t [MaxCusPerCtu-1:0] cu_list_i,
    input  logic     [             4:0] num_cu_i,
    input  logic                        cu_start_i,
    input  logic     [             3:0] cu_idx_i,
    input  logic                        cu_end_i,
    input  logic                        cu_azb_i,
    output logic                        ready_o,
    output logic                        level_valid_o,
    output logic     [             2:0] level_o,
    output logic     [      CycleW-1:0] used_o
);
  typedef logic [CycleW-1:0] cycles_t;

  // Blocks of the nine points, then the row groups that each segment column
  // loads before the first block and the column's walker cycle
  function automatic cycles_t refine_charge(input logic [5:0] w, input logic [5:0] h);
    cycles_t tiles;
    cycles_t columns;
    cycles_t groups;
    tiles   = ((cycles_t'(w) + cycles_t'(7)) >> 3) * ((cycles_t'(h) + cycles_t'(7)) >> 3);
    columns = (w > 6'd16) ? cycles_t'(2) : cycles_t'(1);
    groups  = (h == 6'd4) ? cycles_t'(3) : cycles_t'(4);
    return (tiles << 3) + tiles + columns * (groups + cycles_t'(1)) + cycles_t'(ChargeRefineBase);
  endfunction

  // Parts of the charge of one CU that do not depend on the level
  typedef struct packed {
    logic    intra_only;
    logic    nxn;
    cycles_t fixed;
    cycles_t merge_res;
    cycles_t cand3;
    cycles_t cand1;
    cycles_t intra_res;
    cycles_t refine;
    cycles_t snap;
    cycles_t azb;
  } cu_charge_t;

  function automatic cu_charge_t cu_charge(input logic [2:0] log2_size, input part_mode_e part,
                                           input logic intra_only, input logic nxn);
    cu_charge_t       c;
    logic       [1:0] s;
    logic             two;
    // Only the sizes of the PUs matter here
    /* verilator lint_off UNUSEDSIGNAL */
    rect_t            pu0;
    rect_t            pu1;
    /* verilator lint_on UNUSEDSIGNAL */
    s = (log2_size <= 3'd3) ? 2'd0 : (log2_size == 3'd4) ? 2'd1 : 2'd2;
    two = (part != Part2Nx2N);
    pu0 = pu_rect(part, 6'd1 << log2_size, 1'b0);
    pu1 = pu_rect(part, 6'd1 << log2_size, 1'b1);
    c.intra_only = intra_only;
    c.nxn = intra_only && nxn;
    c.cand3 = cycles_t'(ChargeCand3[s]);
    c.azb = cycles_t'(ChargeCuBase) + cycles_t'(ChargeSkip[s]) + cycles_t'(ChargeFinalSkip[s]);
    c.merge_res = '0;
    c.cand1 = '0;
    c.intra_res = '0;
    c.refine = '0;
    c.snap = '0;
    if (intra_only) begin
      c.fixed = cycles_t'(ChargeCuBase) + cycles_t'(ChargeFinal[s]);
    end else begin
      c.fixed = cycles_t'(ChargeCuBase) + cycles_t'(ChargeSkip[s]) + cycles_t'(ChargeFinal[s]) +
          (two ? cycles_t'(2 * ChargeLists) : cycles_t'(ChargeLists));
      c.merge_res = cycles_t'(ChargeMergeRes[s]) + cycles_t'(ChargeInterRes[s]);
      c.cand1 = cycles_t'(ChargeCand1[s]);
      c.intra_res = cycles_t'(ChargeIntraRes[s]);
      c.refine = refine_charge(pu0.w, pu0.h) + (two ? refine_charge(pu1.w, pu1.h) : '0);
      c.snap = two ? cycles_t'(2 * ChargeSnap) : cycles_t'(ChargeSnap);
    end
    return c;
  endfunction

  // Charge of a CU at every level; the AZB charge and the kind are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CycleLevels-1:0][CycleW-1:0] level_charges(input cu_charge_t c);
    logic [CycleLevels-1:0][CycleW-1:0] charge;
    for (int l = 0; l < CycleLevels; l++) begin
      charge[l] = c.fixed;
      if (l < LevelNoMergeRes) begin
        charge[l] = charge[l] + c.merge_res;
      end
      if (l < LevelNoIntraCheck) begin
        charge[l] = charge[l] + c.intra_res + ((l < LevelOneCand) ? c.cand3 : c.cand1);
      end else if (l < LevelOneCand) begin
        charge[l] = charge[l] + c.cand3;
      end
      if (l < LevelNoHalf) begin
        charge[l] = charge[l] + c.refine;
      end
      if (l < LevelNoQuarter) begin
        charge[l] = charge[l] + c.refine;
      end
      if (l >= LevelNoHalf) begin
        charge[l] = charge[l] + c.snap;
      end
    end
    if (c.nxn) begin
      charge[0] = cycles_t'(ChargeCuBase + 4 * ChargeLoop4 + ChargeFinalNxN);
    end
    return charge;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Floor of every CU, one CU a cycle while the source loads
  cu_charge_t       floor_part;
  logic             sum_q;
  logic             summed_q;
  logic       [3:0] sum_idx_q;
  cycles_t          floor_left_q;

  assign floor_part = cu_charge(
      cu_list_i[sum_idx_q].log2_size,
      cu_list_i[sum_idx_q].part,
      cu_list_i[sum_idx_q].intra_only,
      cu_list_i[sum_idx_q].nxn
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= 1'b0;
      sum_idx_q <= '0;
      summed_q <= 1'b0;
    end else if (clear_i || start_i) begin
      sum_q <= start_i;
      sum_idx_q <= '0;
      summed_q <= 1'b0;
    end else if (sum_q) begin
      sum_idx_q <= sum_idx_q + 4'd1;
      if (sum_idx_q == 4'(MaxCusPerCtu - 1)) begin
        sum_q    <= 1'b0;
        summed_q <= 1'b1;
      end
    end
  end

  // Charges of the next CU are worked out ahead, one stage for its parts and
  // one for its charge per level, so that its level is known the cycle after
  // it starts
  logic       [            3:0] next_idx_q;
  logic                         next_go_q;
  cu_charge_t                   next_part;
  cu_charge_t                   part_next_q;
  logic                         part_next_valid_q;
  cycles_t    [CycleLevels-1:0] charge_next_q;
  logic                         charge_next_valid_q;
  cu_charge_t                   part_q;
  cycles_t    [CycleLevels-1:0] charge_q;
  cycles_t                      floor_after;
  logic       [CycleLevels-1:0] fits;
  logic       [            2:0] level_d;

  assign next_part = cu_charge(
      cu_list_i[next_idx_q].log2_size,
      cu_list_i[next_idx_q].part,
      cu_list_i[next_idx_q].intra_only,
      cu_list_i[next_idx_q].nxn
  );

  assign ready_o = summed_q && charge_next_valid_q;

  // Level of the starting CU against the floor of the CUs after it
  assign floor_after = floor_left_q - charge_next_q[CycleLevels-1];

  always_comb begin
    for (int l = 0; l < CycleLevels; l++) begin
      fits[l] = (32'(used_o) + 32'(charge_next_q[l]) + 32'(floor_after)) <= 32'(CycleBudget);
    end
    level_d = 3'(CycleLevels - 1);
    for (int l = CycleLevels - 1; l >= 0; l--) begin
      if (fits[l]) begin
        level_d = 3'(l);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_left_q <= '0;
      used_o <= '0;
      next_idx_q <= '0;
      next_go_q <= 1'b0;
      part_next_q <= '0;
      part_next_valid_q <= 1'b0;
      charge_next_q <= '0;
      charge_next_valid_q <= 1'b0;
      part_q <= '0;
      charge_q <= '0;
      level_valid_o <= 1'b0;
      level_o <= '0;
    end else if (clear_i) begin
      next_go_q <= 1'b0;
      part_next_valid_q <= 1'b0;
      charge_next_valid_q <= 1'b0;
      level_valid_o <= 1'b0;
    end else begin
      if (start_i) begin
        floor_left_q <= '0;
        used_o <= cycles_t'(ChargeCtu);
        next_idx_q <= '0;
        level_valid_o <= 1'b0;
      end else if (sum_q && 5'(sum_idx_q) < num_cu_i) begin
        floor_left_q <= floor_left_q + floor_part.fixed + floor_part.snap;
      end

      next_go_q <= (sum_q && sum_idx_q == 4'(MaxCusPerCtu - 1)) || cu_start_i;
      part_next_valid_q <= next_go_q;
      if (next_go_q) begin
        part_next_q <= next_part;
      end
      if (part_next_valid_q) begin
        charge_next_valid_q <= 1'b1;
        charge_next_q <= level_charges(part_next_q);
      end

      if (cu_start_i) begin
        next_idx_q <= cu_idx_i + 4'd1;
        charge_next_valid_q <= 1'b0;
        part_q <= part_next_q;
        charge_q <= charge_next_q;
        floor_left_q <= floor_after;
        level_valid_o <= 1'b1;
        level_o <= level_d;
      end
      if (cu_end_i) begin
        used_o <= used_o + (cu_azb_i ? part_q.azb : charge_q[level_o]);
      end

      // Charges worked out for the last CTU must not reach the first CU of this one
      if (start_i) begin
        next_go_q <= 1'b0;
        part_next_valid_q <= 1'b0;
        charge_next_valid_q <= 1'b0;
      end
    end
  end

  logic unused_fields;
  assign unused_fields = ^{floor_part, part_q.intra_only, part_q.nxn, part_q.fixed,
                           part_q.merge_res, part_q.cand3, part_q.cand1, part_q.intra_res,
                           part_q.refine, part_q.snap};

  `ALR_ASSERT(cguard_floor_fits, cu_start_i |-> fits[CycleLevels-1])
  `ALR_ASSERT(cguard_charge_ahead, cu_start_i |-> charge_next_valid_q)
  `ALR_ASSERT(cguard_cu_after_sum, cu_start_i |-> summed_q)
  `ALR_ASSERT(cguard_end_after_level, cu_end_i |-> level_valid_o)
  `ALR_ASSERT(cguard_level_range, level_o < 3'(CycleLevels))

endmodule
