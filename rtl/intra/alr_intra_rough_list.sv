// Three best modes and the best coarse angular mode of every PU of one size
`include "alr_assert.svh"

module alr_intra_rough_list
  import alr_pkg::*;
  import alr_intra_rough_pkg::*;
#(
    parameter int unsigned Log2Size = 2,
    parameter int unsigned NumPus   = (CtuSize >> Log2Size) * (CtuSize >> Log2Size)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic                            start_i,
    input  logic  [         6:0]            width_left_i,
    input  logic  [         5:0]            height_left_i,
    input  logic  [   StepW-1:0]            look_step_i,
    output logic  [MaxSlots-1:0][ModeW-1:0] look_mode_o,
    output logic  [MaxSlots-1:0]            look_inside_o,
    input  logic  [MaxSlots-1:0]            valid_i,
    input  logic                            coarse_i,
    input  logic  [   StepW-1:0]            step_i,
    input  logic  [MaxSlots-1:0][ModeW-1:0] mode_i,
    input  logic  [MaxSlots-1:0][ SadW-1:0] cost_i,
    output cand_t [  NumPus-1:0][      2:0] cand_o
);

  localparam int unsigned N = 1 << Log2Size;
  localparam int unsigned Slots = CtuSize / N;
  localparam int unsigned PuW = (NumPus > 1) ? $clog2(NumPus) : 1;
  localparam logic [MaxSlots-1:0] RowSlots = MaxSlots'((1 << Slots) - 1);

  // PU geometry
  logic [NumPus-1:0] in_picture;

  always_comb begin
    for (int p = 0; p < NumPus; p++) begin
      in_picture[p] = (int'(width_left_i) >= (p % Slots) * N + N) &&
                  (int'(height_left_i) >= (p / Slots) * N + N);
    end
  end

  // Best coarse angular mode of the PUs in the looked-up row
  cand_t [NumPus-1:0] angular_q;

  always_comb begin
    look_mode_o   = '0;
    look_inside_o = '0;
    for (int j = 0; j < Slots; j++) begin
      logic [PuW-1:0] pu;
      pu = (NumPus > 1) ? PuW'((int'(look_step_i) >> Log2Size) * Slots + j) : '0;
      look_mode_o[j] = angular_q[pu].mode;
      look_inside_o[j] = in_picture[pu];
    end
  end

  // Candidate lists, strict compare so the earlier mode ranks first on a tie
  cand_t [NumPus-1:0][2:0] cand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q <= '1;
      angular_q <= '1;
    end else if (clear_i || start_i) begin
      cand_q <= '1;
      angular_q <= '1;
    end else begin
      for (int j = 0; j < Slots; j++) begin
        if (valid_i[j]) begin
          logic [PuW-1:0] pu;
          cand_t entry;
          pu = (NumPus > 1) ? PuW'((int'(step_i) >> Log2Size) * Slots + j) : '0;
          entry.cost = cost_i[j];
          entry.mode = mode_i[j];
          if (entry.cost < cand_q[pu][0].cost) begin
            cand_q[pu] <= {cand_q[pu][1], cand_q[pu][0], entry};
          end else if (entry.cost < cand_q[pu][1].cost) begin
            cand_q[pu][2:1] <= {cand_q[pu][1], entry};
          end else if (entry.cost < cand_q[pu][2].cost) begin
            cand_q[pu][2] <= entry;
          end
          if (coarse_i && entry.mode >= 6'd2 && entry.cost < angular_q[pu].cost) begin
            angular_q[pu] <= entry;
          end
        end
      end
    end
  end

  // PUs outside the picture get planar, DC and vertical
  always_comb begin
    for (int p = 0; p < NumPus; p++) begin
      if (in_picture[p]) begin
        cand_o[p] = cand_q[p];
      end else begin
        cand_o[p][0] = '{cost: '1, mode: 6'd0};
        cand_o[p][1] = '{cost: '1, mode: 6'd1};
        cand_o[p][2] = '{cost: '1, mode: 6'd26};
      end
    end
  end

  `ALR_ASSERT(list_valid_in_row, (valid_i & ~RowSlots) == '0)

endmodule
