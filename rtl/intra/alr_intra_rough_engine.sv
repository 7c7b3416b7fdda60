// Rough intra search engine for every PU size. It predicts one 32-sample line
// per cycle, which is one line of 32/N PUs side by side, from unfiltered source
// neighbours, and keeps the three lowest-SAD modes of every PU. The size is
// chosen per pass: the coarse passes of 32x32, 16x16, 8x8 and 4x4 run first,
// then the fine passes in the same order, so the fine pass of a size reads
// coarse results that were settled three passes earlier.
`include "alr_assert.svh"

module alr_intra_rough_engine
  import alr_pkg::*;
  import alr_intra_rough_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              clear_i,
    input  logic                                              start_i,
    input  logic  [NumNbrRowSlots-1:0][CtuSize-1:0][PixW-1:0] rows_i,
    input  logic  [ NumNbrColumns-1:0][CtuSize-1:0][PixW-1:0] columns_i,
    output logic                                              src_read_o,
    output logic  [         StepW-1:0]                        src_row_o,
    input  logic  [       CtuSize-1:0][   PixW-1:0]           src_data_i,
    input  logic  [   SrcAboveLen-1:0][   PixW-1:0]           above_i,
    input  logic  [       CtuSize-1:0][   PixW-1:0]           left_i,
    input  logic                                              left_avail_i,
    input  logic                                              top_avail_i,
    input  logic  [               6:0]                        width_left_i,
    input  logic  [               5:0]                        height_left_i,
    input  logic  [          PixW-1:0]                        default_i,
    output logic                                              done_o,
    output cand_t [               0:0][        2:0]           cand32_o,
    output cand_t [               3:0][        2:0]           cand16_o,
    output cand_t [              15:0][        2:0]           cand8_o,
    output cand_t [              63:0][        2:0]           cand4_o
);

  // Pass, mode slot and step counters
  logic             running_q;
  logic [PassW-1:0] pass_q;
  logic [SlotW-1:0] slot_q;
  logic [StepW-1:0] step_q;
  logic             pass_coarse;
  logic             last_slot;
  logic             last_step;

  assign pass_coarse = !pass_q[PassW-1];
  assign last_slot   = (slot_q == (pass_coarse ? SlotW'(NumCoarse - 1) : SlotW'(NumFine - 1)));
  assign last_step   = (step_q == StepW'(Lanes - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      pass_q <= '0;
      slot_q <= '0;
      step_q <= '0;
    end else if (clear_i) begin
      running_q <= 1'b0;
      pass_q <= '0;
      slot_q <= '0;
      step_q <= '0;
    end else if (start_i) begin
      running_q <= 1'b1;
      pass_q <= '0;
      slot_q <= '0;
      step_q <= '0;
    end else if (running_q) begin
      step_q <= step_q + StepW'(1);
      if (last_step) begin
        slot_q <= last_slot ? '0 : slot_q + SlotW'(1);
        if (last_slot) begin
          pass_q <= pass_q + PassW'(1);
          running_q <= (pass_q != PassW'(NumPasses - 1));
        end
      end
    end
  end

  // Best coarse angle and picture flag of the PUs in the current row, by size
  logic [MaxSlots-1:0][ModeW-1:0] look_mode[NumSizes];
  logic [MaxSlots-1:0] look_inside[NumSizes];

  // Modes of the current row of PUs
  ctl_t ctl0;

  always_comb begin
    logic [SizeW-1:0] size;
    size = pass_size(pass_q[SizeW-1:0]);
    ctl0 = '0;
    ctl0.active = 1'b1;
    ctl0.last = last_step && last_slot && (pass_q == PassW'(NumPasses - 1));
    ctl0.coarse = pass_coarse;
    ctl0.size = size;
    ctl0.step = step_q;
    for (int j = 0; j < MaxSlots; j++) begin
      logic signed [7:0] fine_mode;
      unique case (slot_q[1:0])
        2'd0: fine_mode = $signed({2'b0, look_mode[size][j]}) - 8'sd2;
        2'd1: fine_mode = $signed({2'b0, look_mode[size][j]}) - 8'sd1;
        2'd2: fine_mode = $signed({2'b0, look_mode[size][j]}) + 8'sd1;
        default: fine_mode = $signed({2'b0, look_mode[size][j]}) + 8'sd2;
      endcase
      ctl0.mode[j] = pass_coarse ? coarse_mode(slot_q) : 6'(fine_mode);
      ctl0.valid[j] = look_inside[size][j] && (pass_coarse || (fine_mode >= 8'sd2 &&
                                                               fine_mode <= 8'sd34));
    end
    if (!running_q) begin
      ctl0 = '0;
    end
  end

  ctl_t ctl1_q, ctl2_q, ctl3_q, ctl4_q, ctl5_q, ctl6_q, ctl7_q, ctl8_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      {ctl1_q, ctl2_q, ctl3_q, ctl4_q, ctl5_q, ctl6_q, ctl7_q, ctl8_q} <= '0;
    end else if (clear_i) begin
      {ctl1_q, ctl2_q, ctl3_q, ctl4_q, ctl5_q, ctl6_q, ctl7_q, ctl8_q} <= '0;
    end else begin
      {ctl1_q, ctl2_q, ctl3_q, ctl4_q, ctl5_q, ctl6_q, ctl7_q, ctl8_q} <= {
        ctl0, ctl1_q, ctl2_q, ctl3_q, ctl4_q, ctl5_q, ctl6_q, ctl7_q
      };
    end
  end

  // Per-size neighbour, reference and operand logic, one copy per size
  logic [TopLen-1:0][PixW-1:0] gather_top[NumSizes];
  logic [Lanes-1:0][PixW-1:0] gather_left[NumSizes];
  logic [MaxSlots-1:0][PixW-1:0] gather_below[NumSizes];
  logic [MaxSlots-1:0][PixW-1:0] gather_corner[NumSizes];
  logic [MainLen-1:0][PixW-1:0] project_main[NumSizes];
  logic [Lanes-1:0][MainIndexW-1:0] project_index_a[NumSizes];
  logic [Lanes-1:0][MainIndexW-1:0] project_index_b[NumSizes];
  logic [Lanes-1:0][4:0] project_fraction[NumSizes];
  logic [MaxSlots-1:0][1:0] project_kind[NumSizes];
  logic [Lanes-1:0][PixW-1:0] project_plane_top[NumSizes];
  logic [MaxSlots-1:0][PixW-1:0] project_plane_left[NumSizes];
  logic [MaxSlots-1:0][PixW-1:0] project_plane_right[NumSizes];
  logic [MaxSlots-1:0][PixW-1:0] project_plane_below[NumSizes];
  logic [MaxSlots-1:0][PixW+3:0] project_dc_part[NumSizes];
  logic [MaxSlots-1:0][PixW-1:0] dc_value[NumSizes];
  logic [MaxSlots-1:0][PixW+4:0] line_sad[NumSizes];

  // Neighbours with substitution
  logic [TopLen-1:0][PixW-1:0] top2_q;
  logic [Lanes-1:0][PixW-1:0] left2_q;
  logic [MaxSlots-1:0][PixW-1:0] below2_q;
  logic [MaxSlots-1:0][PixW-1:0] corner2_q;

  always_ff @(posedge clk_i) begin
    top2_q <= gather_top[ctl1_q.size];
    left2_q <= gather_left[ctl1_q.size];
    below2_q <= gather_below[ctl1_q.size];
    corner2_q <= gather_corner[ctl1_q.size];
  end

  // Main reference per mode and lane operands
  logic [MainLen-1:0][PixW-1:0] main3_q;
  logic [Lanes-1:0][MainIndexW-1:0] index_a3_q, index_b3_q;
  logic [Lanes-1:0][4:0] fraction3_q;
  logic [MaxSlots-1:0][1:0] kind3_q;
  logic [Lanes-1:0][PixW-1:0] plane_top3_q;
  logic [MaxSlots-1:0][PixW-1:0] plane_left3_q, plane_right3_q, plane_below3_q;
  logic [MaxSlots-1:0][PixW+3:0] dc_part3_q;

  always_ff @(posedge clk_i) begin
    main3_q <= project_main[ctl2_q.size];
    index_a3_q <= project_index_a[ctl2_q.size];
    index_b3_q <= project_index_b[ctl2_q.size];
    fraction3_q <= project_fraction[ctl2_q.size];
    kind3_q <= project_kind[ctl2_q.size];
    plane_top3_q <= project_plane_top[ctl2_q.size];
    plane_left3_q <= project_plane_left[ctl2_q.size];
    plane_right3_q <= project_plane_right[ctl2_q.size];
    plane_below3_q <= project_plane_below[ctl2_q.size];
    dc_part3_q <= project_dc_part[ctl2_q.size];
  end

  // PU SAD and the stage that updates the lists
  logic [MaxSlots-1:0][SadW-1:0] acc_q;
  ctl_t ctl9_q;
  logic [NumSizes-1:0][MaxSlots-1:0] list_valid;

  // Lanes N*j to N*j + N - 1 belong to slot j
  localparam int unsigned Quads = Lanes / 4;
  logic [Quads-1:0][PixW+1:0] quad7_q;

  for (genvar s = 0; s < NumSizes; s++) begin : g_size
    localparam int unsigned Log2Size = s + 2;
    localparam int unsigned N = 1 << Log2Size;
    localparam int unsigned Slots = CtuSize / N;
    localparam int unsigned DcParts = N / 4;
    localparam int unsigned QuadsPerSlot = N / 4;

    alr_intra_rough_gather #(
        .Log2Size(Log2Size)
    ) u_gather (
        .rows_i      (rows_i),
        .columns_i   (columns_i),
        .above_i     (above_i),
        .left_i      (left_i),
        .left_avail_i(left_avail_i),
        .top_avail_i (top_avail_i),
        .width_left_i(width_left_i),
        .default_i   (default_i),
        .step_i      (ctl1_q.step),
        .top_o       (gather_top[s]),
        .left_o      (gather_left[s]),
        .below_o     (gather_below[s]),
        .corner_o    (gather_corner[s])
    );

    alr_intra_rough_project #(
        .Log2Size(Log2Size)
    ) u_project (
        .top_i        (top2_q),
        .left_i       (left2_q),
        .below_i      (below2_q),
        .corner_i     (corner2_q),
        .mode_i       (ctl2_q.mode),
        .line_i       (ctl2_q.step[Log2Size-1:0]),
        .main_o       (project_main[s]),
        .index_a_o    (project_index_a[s]),
        .index_b_o    (project_index_b[s]),
        .fraction_o   (project_fraction[s]),
        .kind_o       (project_kind[s]),
        .plane_top_o  (project_plane_top[s]),
        .plane_left_o (project_plane_left[s]),
        .plane_right_o(project_plane_right[s]),
        .plane_below_o(project_plane_below[s]),
        .dc_part_o    (project_dc_part[s])
    );

    // DC value of each slot
    logic [MaxSlots-1:0][PixW-1:0] dc;

    always_comb begin
      dc = '0;
      for (int j = 0; j < Slots; j++) begin
        logic [PixW+6:0] total;
        total = (PixW + 7)'(N);
        for (int p = 0; p < DcParts; p++) begin
          total = total + (PixW + 7)'(dc_part3_q[DcParts*j+p]);
        end
        dc[j] = PixW'(total >> (Log2Size + 1));
      end
    end

    assign dc_value[s] = dc;

    // Line SAD of each slot
    logic [MaxSlots-1:0][PixW+4:0] slot_sad;

    always_comb begin
      slot_sad = '0;
      for (int j = 0; j < Slots; j++) begin
        logic [PixW+4:0] sum;
        sum = '0;
        for (int q = 0; q < QuadsPerSlot; q++) begin
          sum = sum + (PixW + 5)'(quad7_q[j*QuadsPerSlot+q]);
        end
        slot_sad[j] = sum;
      end
    end

    assign line_sad[s] = slot_sad;

    // Candidate lists
    localparam int unsigned NumPus = Slots * Slots;
    cand_t [NumPus-1:0][2:0] cand;

    alr_intra_rough_list #(
        .Log2Size(Log2Size)
    ) u_list (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .clear_i      (clear_i),
        .start_i      (start_i),
        .width_left_i (width_left_i),
        .height_left_i(height_left_i),
        .look_step_i  (step_q),
        .look_mode_o  (look_mode[s]),
        .look_inside_o(look_inside[s]),
        .valid_i      (list_valid[s]),
        .coarse_i     (ctl9_q.coarse),
        .step_i       (ctl9_q.step),
        .mode_i       (ctl9_q.mode),
        .cost_i       (acc_q),
        .cand_o       (cand)
    );

    if (Log2Size == 2) begin : g_out4
      assign cand4_o = cand;
    end else if (Log2Size == 3) begin : g_out8
      assign cand8_o = cand;
    end else if (Log2Size == 4) begin : g_out16
      assign cand16_o = cand;
    end else begin : g_out32
      assign cand32_o = cand;
    end
  end

  // Lane operands, with the source row read beside them
  assign src_read_o = ctl3_q.active;
  assign src_row_o  = ctl3_q.step;

  logic [Lanes-1:0][PixW-1:0] ang_a4_q, ang_b4_q;
  logic [Lanes-1:0][PixW+5:0] planar_h4_q, planar_v4_q;
  logic [Lanes-1:0][4:0] fraction4_q;
  logic [MaxSlots-1:0][1:0] kind4_q;
  logic [MaxSlots-1:0][PixW-1:0] dc4_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      logic [StepW-1:0] lane, mask, k;
      logic [2:0] j;
      logic [5:0] left_weight, right_weight, top_weight, below_weight;
      lane = StepW'(l);
      mask = size_mask(ctl3_q.size);
      k = line_of(ctl3_q.step, ctl3_q.size);
      j = 3'(lane >> log2_size(ctl3_q.size));
      left_weight = {1'b0, mask - (lane & mask)};
      right_weight = {1'b0, lane & mask} + 6'd1;
      top_weight = {1'b0, mask - k};
      below_weight = {1'b0, k} + 6'd1;
      ang_a4_q[l] <= main3_q[index_a3_q[l]];
      ang_b4_q[l] <= main3_q[index_b3_q[l]];
      planar_h4_q[l] <= (PixW + 6)'(left_weight) * (PixW + 6)'(plane_left3_q[j]) +
                        (PixW + 6)'(right_weight) * (PixW + 6)'(plane_right3_q[j]);
      planar_v4_q[l] <= (PixW + 6)'(top_weight) * (PixW + 6)'(plane_top3_q[l]) +
                        (PixW + 6)'(below_weight) * (PixW + 6)'(plane_below3_q[j]);
    end
    fraction4_q <= fraction3_q;
    kind4_q <= kind3_q;
    dc4_q <= dc_value[ctl3_q.size];
  end

  // Predictions
  logic [Lanes-1:0][PixW-1:0] angular5_q, planar5_q, src5_q;
  logic [MaxSlots-1:0][PixW-1:0] dc5_q;
  logic [MaxSlots-1:0][1:0] kind5_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      logic [PixW+6:0] blend;
      logic [PixW+7:0] plane;
      blend = (PixW + 7)'((32 - int'(fraction4_q[l])) * int'(ang_a4_q[l]) +
                          int'(fraction4_q[l]) * int'(ang_b4_q[l]) + 16);
      angular5_q[l] <= PixW'(blend >> 5);
      plane = (PixW + 8)'(planar_h4_q[l]) + (PixW + 8)'(planar_v4_q[l]) +
          (PixW + 8)'(size_mask(ctl4_q.size)) + (PixW + 8)'(1);
      planar5_q[l] <= PixW'(plane >> (log2_size(ctl4_q.size) + 3'd1));
    end
    dc5_q   <= dc4_q;
    src5_q  <= src_data_i;
    kind5_q <= kind4_q;
  end

  // Absolute differences
  logic [Lanes-1:0][PixW-1:0] diff6_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      logic [ PixW-1:0] pred;
      logic [StepW-1:0] lane;
      lane = StepW'(l);
      unique case (kind5_q[l/4])
        KindPlanar: pred = planar5_q[l];
        KindDc: pred = dc5_q[3'(lane>>log2_size(ctl5_q.size))];
        default: pred = angular5_q[l];
      endcase
      diff6_q[l] <= (src5_q[l] > pred) ? src5_q[l] - pred : pred - src5_q[l];
    end
  end

  // Line SAD of every PU
  logic [MaxSlots-1:0][PixW+4:0] line8_q;

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < Quads; q++) begin
      quad7_q[q] <= (PixW + 2)'(diff6_q[4*q]) + (PixW + 2)'(diff6_q[4*q+1]) +
                    (PixW + 2)'(diff6_q[4*q+2]) + (PixW + 2)'(diff6_q[4*q+3]);
    end
    line8_q <= line_sad[ctl7_q.size];
  end

  // PU SAD over its lines
  logic first_line8, last_line8;

  assign first_line8 = (line_of(ctl8_q.step, ctl8_q.size) == '0);
  assign last_line8  = (line_of(ctl8_q.step, ctl8_q.size) == size_mask(ctl8_q.size));

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < MaxSlots; j++) begin
      acc_q[j] <= (first_line8 ? '0 : acc_q[j]) + SadW'(line8_q[j]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl9_q <= '0;
    end else if (clear_i) begin
      ctl9_q <= '0;
    end else begin
      ctl9_q <= ctl8_q;
      ctl9_q.valid <= last_line8 ? ctl8_q.valid : '0;
    end
  end

  // Only the lists of the size in flight are updated
  always_comb begin
    for (int s = 0; s < NumSizes; s++) begin
      list_valid[s] = (ctl9_q.size == SizeW'(s)) ? ctl9_q.valid : '0;
    end
  end

  // Results
  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= !clear_i && ctl9_q.last;
    end
  end

  assign done_o = done_q;

  `ALR_ASSERT(engine_no_restart, start_i |-> !running_q && ctl9_q == '0)
  `ALR_ASSERT(
      engine_coarse_settled,
      running_q && !ctl0.coarse && ctl9_q.coarse && ctl9_q.size == ctl0.size |-> ctl9_q.valid == '0)
  `ALR_ASSERT_KNOWN(engine_done_known, done_o)

endmodule
