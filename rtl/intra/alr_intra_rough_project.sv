// Main reference and lane operands of one row of PUs of one size
module alr_intra_rough_project
  import alr_pkg::*;
  import alr_intra_rough_pkg::*;
#(
    parameter int unsigned Log2Size = 2
) (
    input  logic [  TopLen-1:0][      PixW-1:0] top_i,
    input  logic [   Lanes-1:0][      PixW-1:0] left_i,
    input  logic [MaxSlots-1:0][      PixW-1:0] below_i,
    input  logic [MaxSlots-1:0][      PixW-1:0] corner_i,
    input  logic [MaxSlots-1:0][     ModeW-1:0] mode_i,
    input  logic [Log2Size-1:0]                 line_i,
    output logic [ MainLen-1:0][      PixW-1:0] main_o,
    output logic [   Lanes-1:0][MainIndexW-1:0] index_a_o,
    output logic [   Lanes-1:0][MainIndexW-1:0] index_b_o,
    output logic [   Lanes-1:0][           4:0] fraction_o,
    output logic [MaxSlots-1:0][           1:0] kind_o,
    output logic [   Lanes-1:0][      PixW-1:0] plane_top_o,
    output logic [MaxSlots-1:0][      PixW-1:0] plane_left_o,
    output logic [MaxSlots-1:0][      PixW-1:0] plane_right_o,
    output logic [MaxSlots-1:0][      PixW-1:0] plane_below_o,
    output logic [MaxSlots-1:0][      PixW+3:0] dc_part_o
);

  localparam int unsigned N = 1 << Log2Size;
  localparam int unsigned Slots = CtuSize / N;
  localparam int unsigned Off = N;
  localparam int unsigned DcParts = 2 * N / 8;

  // Slot j owns main[4N*j + Off + x] for x = -N..2N, the rest of its 4N
  // entries stay zero so that no lane index can leave the slot
  always_comb begin
    int base, index, along;
    logic [ModeW-1:0] mode;
    logic horizontal, angular;
    logic signed [6:0] angle, offset;
    logic signed [11:0] position;
    logic [1:0] kind;
    logic [2*N:0][PixW-1:0] side;
    logic [6:0] projected;
    logic [PixW+3:0] part;
    main_o = '0;
    index_a_o = '0;
    index_b_o = '0;
    fraction_o = '0;
    kind_o = '0;
    plane_top_o = '0;
    plane_left_o = '0;
    plane_right_o = '0;
    plane_below_o = '0;
    dc_part_o = '0;
    base = 0;
    index = 0;
    along = 0;
    mode = '0;
    horizontal = 1'b0;
    angular = 1'b0;
    angle = '0;
    offset = '0;
    position = '0;
    kind = '0;
    side = '0;
    projected = '0;
    part = '0;
    for (int j = 0; j < Slots; j++) begin
      base = 4 * N * j;
      mode = mode_i[j];
      angular = (mode >= 6'd2);
      horizontal = angular && (mode < 6'd18);
      angle = pred_angle(mode);
      kind = (mode == 6'(ModePlanar)) ? KindPlanar : (mode == 6'(ModeDc)) ? KindDc : KindAngular;

      side[0] = corner_i[j];
      for (int y = 1; y <= 2 * N; y++) begin
        if (horizontal) begin
          side[y] = top_i[2*N*j+y-1];
        end else begin
          side[y] = (y <= N) ? left_i[N*j+y-1] : below_i[j];
        end
      end

      main_o[base+Off] = corner_i[j];
      for (int x = 1; x <= 2 * N; x++) begin
        if (horizontal) begin
          main_o[base+Off+x] = (x <= N) ? left_i[N*j+x-1] : below_i[j];
        end else begin
          main_o[base+Off+x] = top_i[2*N*j+x-1];
        end
      end

      // Negative side, projected for negative angles and the left column otherwise
      for (int x = 1; x <= N; x++) begin
        if (angular && angle < 0) begin
          projected = projected_index(x, mode);
          main_o[base+Off-x] = (int'(projected) > 2 * N) ? side[2*N] : side[projected];
        end else begin
          main_o[base+Off-x] = left_i[N*j+x-1];
        end
      end

      // Lane indices into the main reference. Every mode is predicted row by
      // row, so a horizontal mode takes its position from the lane and its
      // reference sample from the row.
      for (int i = 0; i < N; i++) begin
        if (horizontal) begin
          position = 12'(i + 1) * 12'(angle);
          along = int'(line_i);
        end else begin
          position = 12'(signed'({1'b0, line_i}) + 12'sd1) * 12'(angle);
          along = i;
        end
        offset = 7'(position >>> 5);
        index = Off + along + 1 + int'(offset);
        index = (index < 0) ? 0 : (index > 3 * N) ? 3 * N : index;
        index_a_o[N*j+i] = MainIndexW'(base + index);
        index_b_o[N*j+i] = MainIndexW'(base + ((index == 3 * N) ? index : index + 1));
        fraction_o[N*j+i] = position[4:0];
        plane_top_o[N*j+i] = top_i[2*N*j+i];
      end

      // Every lane of a slot predicts with the slot's mode: one kind per group of four lanes
      for (int q = 0; q < N / 4; q++) begin
        kind_o[N/4*j+q] = kind;
      end

      // Planar and DC operands
      plane_left_o[j]  = left_i[N*j+int'(line_i)];
      plane_right_o[j] = top_i[2*N*j+N];
      plane_below_o[j] = below_i[j];
      for (int p = 0; p < DcParts; p++) begin
        part = '0;
        for (int e = 8 * p; e < 8 * p + 8; e++) begin
          part = part + (PixW + 4)'((e < N) ? top_i[2*N*j+e] : left_i[N*j+e-N]);
        end
        dc_part_o[DcParts*j+p] = part;
      end
    end
  end

endmodule
