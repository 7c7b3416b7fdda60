// Rough intra search engine for one PU size. It predicts one 32-sample line
// per cycle, which is one line of 32/N PUs side by side, from unfiltered source
// neighbours, and keeps the three lowest-SAD modes of every PU. All PUs of the
// size see 11 coarse modes and then four fine modes around their own best
// coarse angle. A 32-cycle gap between the passes lets the coarse result of
// the last group settle before the fine pass reads it.
`include "alr_assert.svh"

module alr_intra_rough_engine
  import alr_pkg::*;
  import alr_intra_rough_pkg::*;
#(
    parameter int unsigned Log2Size = 3,
    parameter int unsigned Size = 1 << Log2Size,
    parameter int unsigned Slots = CtuSize / Size,
    parameter int unsigned NumPus = Slots * Slots
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           clear_i,
    input  logic                                           start_i,
    input  logic  [    CtuSize-1:0][CtuSize-1:0][PixW-1:0] src_i,
    input  logic  [SrcAboveLen-1:0][   PixW-1:0]           above_i,
    input  logic  [    CtuSize-1:0][   PixW-1:0]           left_i,
    input  logic                                           left_avail_i,
    input  logic                                           top_avail_i,
    input  logic  [            6:0]                        width_left_i,
    input  logic  [            5:0]                        height_left_i,
    input  logic  [       PixW-1:0]                        default_i,
    output logic                                           done_o,
    output cand_t [     NumPus-1:0][        2:0]           cand_o,
    output logic  [     NumPus-1:0]                        inside_o
);

  localparam int unsigned N = Size;
  localparam int unsigned RefLen = 3 * N + 1;
  localparam int unsigned RefIndexW = $clog2(RefLen);
  localparam int unsigned RefPad = 1 << RefIndexW;
  localparam int unsigned Off = N;
  localparam int unsigned GroupW = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned PuW = (NumPus > 1) ? $clog2(NumPus) : 1;
  localparam int unsigned DcParts = (2 * N + 7) / 8;
  localparam int unsigned Quads = CtuSize / 4;
  localparam int unsigned QuadsPerSlot = N / 4;

  typedef struct packed {
    logic                        last;
    logic                        coarse;
    logic [Slots-1:0]            valid;
    logic [Slots-1:0][ModeW-1:0] mode;
    logic [GroupW-1:0]           group;
    logic [4:0]                  line;
  } ctl_t;

  // PU geometry
  logic [NumPus-1:0] in_picture;

  always_comb begin
    for (int p = 0; p < NumPus; p++) begin
      in_picture[p] = (int'(width_left_i) >= (p % Slots) * N + N) &&
                  (int'(height_left_i) >= (p / Slots) * N + N);
    end
  end

  // Cycle counter over both passes
  logic [8:0] count_q;
  logic       running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      count_q   <= '0;
    end else if (clear_i) begin
      running_q <= 1'b0;
      count_q   <= '0;
    end else if (start_i) begin
      running_q <= 1'b1;
      count_q   <= '0;
    end else if (running_q) begin
      running_q <= (count_q != 9'(TotalCycles - 1));
      count_q   <= count_q + 9'd1;
    end
  end

  // Best coarse angular mode of every PU
  cand_t [NumPus-1:0] angular_q;

  // Modes of the current group
  ctl_t ctl0;

  always_comb begin
    logic in_coarse, in_fine;
    logic [3:0] slot;
    in_coarse = running_q && (count_q < 9'(NumCoarse * LineCycles));
    in_fine = running_q && (count_q >= 9'(FineStart));
    slot = in_fine ? 4'(NumCoarse) + 4'((count_q - 9'(FineStart)) >> 5) : 4'(count_q >> 5);
    ctl0.last = running_q && (count_q == 9'(TotalCycles - 1));
    ctl0.coarse = in_coarse;
    ctl0.group = GroupW'({1'b0, count_q[4:0]} >> Log2Size);
    ctl0.line = 5'(count_q[4:0] & 5'(N - 1));
    for (int j = 0; j < Slots; j++) begin
      logic [PuW-1:0] pu;
      logic signed [7:0] fine_mode;
      pu = (NumPus > 1) ? PuW'(int'(ctl0.group) * Slots + j) : '0;
      unique case (slot)
        4'd11:   fine_mode = $signed({2'b0, angular_q[pu].mode}) - 8'sd2;
        4'd12:   fine_mode = $signed({2'b0, angular_q[pu].mode}) - 8'sd1;
        4'd13:   fine_mode = $signed({2'b0, angular_q[pu].mode}) + 8'sd1;
        default: fine_mode = $signed({2'b0, angular_q[pu].mode}) + 8'sd2;
      endcase
      ctl0.mode[j] = in_fine ? 6'(fine_mode) : coarse_mode(slot);
      ctl0.valid[j] = in_picture[pu] && (in_coarse || (in_fine && fine_mode >= 8'sd2 &&
                                                    fine_mode <= 8'sd34));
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

  // Neighbours with substitution
  logic [Slots-1:0][2*N-1:0][PixW-1:0] top2_q;
  logic [Slots-1:0][N-1:0][PixW-1:0] left2_q;
  logic [Slots-1:0][PixW-1:0] below2_q;
  logic [Slots-1:0][PixW-1:0] corner2_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Slots; j++) begin
      int px, py, bound, count_tr;
      logic [4:0] row_above;
      logic avail_left, avail_top, none;
      logic [2*N-1:0][PixW-1:0] top_raw;
      logic [  N-1:0][PixW-1:0] left_raw;
      logic [PixW-1:0] corner_raw, last_tr;
      px = j * N;
      py = (Slots > 1) ? int'(ctl1_q.group) * N : 0;
      row_above = (py > 0) ? 5'(py - 1) : 5'd0;
      for (int i = 0; i < 2 * N; i++) begin
        if (py == 0) begin
          top_raw[i] = above_i[px+i+1];
        end else if (px + i < CtuSize) begin
          logic [4:0] column;
          column = 5'(px + i);
          top_raw[i] = src_i[row_above][column];
        end else begin
          top_raw[i] = '0;
        end
      end
      for (int i = 0; i < N; i++) begin
        left_raw[i] = (px == 0) ? left_i[py+i] : src_i[py+i][px-1];
      end
      if (py == 0) begin
        corner_raw = above_i[px];
      end else if (px == 0) begin
        corner_raw = left_i[row_above];
      end else begin
        corner_raw = src_i[row_above][px-1];
      end
      avail_left = (px > 0) || left_avail_i;
      avail_top = (py > 0) || top_avail_i;
      none = !avail_left && !avail_top;

      // Top-right samples available from the left, up to the CTU or picture edge
      bound = (py == 0) ? N : CtuSize - px - N;
      if (int'(width_left_i) - px - N < bound) begin
        bound = int'(width_left_i) - px - N;
      end
      count_tr = !avail_top ? 0 : (bound < 0) ? 0 : (bound > N) ? N : bound;

      for (int i = 0; i < N; i++) begin
        left2_q[j][i] <= none ? default_i : avail_left ? left_raw[i] : top_raw[0];
        top2_q[j][i]  <= none ? default_i : avail_top ? top_raw[i] : left_raw[0];
      end
      below2_q[j] <= none ? default_i : avail_left ? left_raw[N-1] : top_raw[0];
      corner2_q[j] <= none ? default_i : (avail_left && avail_top) ? corner_raw :
                      avail_left ? left_raw[0] : top_raw[0];
      last_tr = none ? default_i : !avail_top ? left_raw[0] : top_raw[N-1];
      for (int i = 0; i < N; i++) begin
        if (count_tr == i + 1) begin
          last_tr = top_raw[N+i];
        end
      end
      for (int i = 0; i < N; i++) begin
        top2_q[j][N+i] <= (i < count_tr) ? top_raw[N+i] : last_tr;
      end
    end
  end

  // Main reference per mode, index Off + x holding ref[x] for x = -N..2N. The
  // array is padded to a power of two with zeros so that no index can leave it.
  logic [Slots-1:0][RefPad-1:0][PixW-1:0] main3_q;
  logic [Slots-1:0][PixW-1:0] below3_q;
  logic [Slots-1:0][1:0] kind3_q;
  logic [Slots-1:0] horizontal3_q;
  logic [Slots-1:0][4:0] fraction3_q;
  logic [Slots-1:0][6:0] offset3_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Slots; j++) begin
      logic [ModeW-1:0] mode;
      logic horizontal, angular;
      logic signed [6:0] angle;
      logic signed [11:0] position;
      logic [2*N:0][PixW-1:0] side;
      mode = ctl2_q.mode[j];
      angular = (mode >= 6'd2);
      horizontal = angular && (mode < 6'd18);
      angle = pred_angle(mode);

      side[0] = corner2_q[j];
      for (int y = 1; y <= 2 * N; y++) begin
        if (horizontal) begin
          side[y] = top2_q[j][y-1];
        end else begin
          side[y] = (y <= N) ? left2_q[j][y-1] : below2_q[j];
        end
      end

      main3_q[j][RefPad-1:RefLen] <= '0;
      main3_q[j][Off] <= corner2_q[j];
      for (int x = 1; x <= 2 * N; x++) begin
        if (horizontal) begin
          main3_q[j][Off+x] <= (x <= N) ? left2_q[j][x-1] : below2_q[j];
        end else begin
          main3_q[j][Off+x] <= top2_q[j][x-1];
        end
      end

      // Negative side, projected for negative angles and the left column otherwise
      for (int x = 1; x <= N; x++) begin
        if (angular && angle < 0) begin
          logic [6:0] index;
          index = projected_index(x, mode);
          main3_q[j][Off-x] <= (int'(index) > 2 * N) ? side[2*N] : side[index];
        end else begin
          main3_q[j][Off-x] <= left2_q[j][x-1];
        end
      end

      position = 12'(signed'({1'b0, ctl2_q.line}) + 12'sd1) * 12'(angle);
      offset3_q[j] <= 7'(position >>> 5);
      fraction3_q[j] <= position[4:0];
      horizontal3_q[j] <= horizontal;
      kind3_q[j] <= (mode == 6'(ModePlanar)) ? KindPlanar : (mode == 6'(ModeDc)) ? KindDc :
                    KindAngular;
      below3_q[j] <= below2_q[j];
    end
  end

  // Lane operands
  logic [CtuSize-1:0][PixW-1:0] ang_a4_q, ang_b4_q, src4_q;
  logic [CtuSize-1:0][PixW+5:0] planar_h4_q, planar_v4_q;
  logic [Slots-1:0][DcParts-1:0][PixW+3:0] dc_part4_q;
  logic [Slots-1:0][1:0] kind4_q;
  logic [Slots-1:0][4:0] fraction4_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < CtuSize; l++) begin
      int j, i, k, index, row, col;
      logic [RefIndexW-1:0] index_a, index_b;
      j = l / N;
      i = l % N;
      k = int'(ctl3_q.line[Log2Size-1:0]);
      index = Off + i + 1 + int'($signed(offset3_q[j]));
      index = (index < 0) ? 0 : (index > 3 * N) ? 3 * N : index;
      index_a = RefIndexW'(index);
      index_b = RefIndexW'((index == 3 * N) ? index : index + 1);
      ang_a4_q[l] <= main3_q[j][index_a];
      ang_b4_q[l] <= main3_q[j][index_b];
      planar_h4_q[l] <= (PixW + 6)'((N - 1 - i) * int'(main3_q[j][Off-1-k]) +
                                    (i + 1) * int'(main3_q[j][Off+N+1]));
      planar_v4_q[l] <= (PixW + 6)'((N - 1 - k) * int'(main3_q[j][Off+1+i]) +
                                    (k + 1) * int'(below3_q[j]));
      row = ((Slots > 1) ? int'(ctl3_q.group) * N : 0) + (horizontal3_q[j] ? i : k);
      col = horizontal3_q[j] ? j * N + k : l;
      src4_q[l] <= src_i[row][col];
    end
    for (int j = 0; j < Slots; j++) begin
      for (int p = 0; p < DcParts; p++) begin
        logic [PixW+3:0] part;
        part = '0;
        for (int e = 8 * p; e < 8 * p + 8 && e < 2 * N; e++) begin
          part = part + (PixW + 4)'((e < N) ? main3_q[j][Off+1+e] : main3_q[j][Off-1-(e-N)]);
        end
        dc_part4_q[j][p] <= part;
      end
    end
    kind4_q <= kind3_q;
    fraction4_q <= fraction3_q;
  end

  // Predictions
  logic [CtuSize-1:0][PixW-1:0] angular5_q, planar5_q, src5_q;
  logic [Slots-1:0][PixW-1:0] dc5_q;
  logic [Slots-1:0][1:0] kind5_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < CtuSize; l++) begin
      int j;
      logic [PixW+6:0] blend;
      logic [PixW+7:0] plane;
      j = l / N;
      blend = (PixW + 7)'((32 - int'(fraction4_q[j])) * int'(ang_a4_q[l]) +
                          int'(fraction4_q[j]) * int'(ang_b4_q[l]) + 16);
      angular5_q[l] <= PixW'(blend >> 5);
      plane = (PixW + 8)'(planar_h4_q[l]) + (PixW + 8)'(planar_v4_q[l]) + (PixW + 8)'(N);
      planar5_q[l] <= PixW'(plane >> (Log2Size + 1));
    end
    for (int j = 0; j < Slots; j++) begin
      logic [PixW+6:0] total;
      total = (PixW + 7)'(N);
      for (int p = 0; p < DcParts; p++) begin
        total = total + (PixW + 7)'(dc_part4_q[j][p]);
      end
      dc5_q[j] <= PixW'(total >> (Log2Size + 1));
    end
    src5_q  <= src4_q;
    kind5_q <= kind4_q;
  end

  // Absolute differences
  logic [CtuSize-1:0][PixW-1:0] diff6_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < CtuSize; l++) begin
      logic [PixW-1:0] pred;
      unique case (kind5_q[l/N])
        KindPlanar: pred = planar5_q[l];
        KindDc: pred = dc5_q[l/N];
        default: pred = angular5_q[l];
      endcase
      diff6_q[l] <= (src5_q[l] > pred) ? src5_q[l] - pred : pred - src5_q[l];
    end
  end

  // Line SAD of every PU
  logic [Quads-1:0][PixW+1:0] quad7_q;
  logic [Slots-1:0][PixW+4:0] line8_q;

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < Quads; q++) begin
      quad7_q[q] <= (PixW + 2)'(diff6_q[4*q]) + (PixW + 2)'(diff6_q[4*q+1]) +
                    (PixW + 2)'(diff6_q[4*q+2]) + (PixW + 2)'(diff6_q[4*q+3]);
    end
    for (int j = 0; j < Slots; j++) begin
      logic [PixW+4:0] sum;
      sum = '0;
      for (int q = 0; q < QuadsPerSlot; q++) begin
        sum = sum + (PixW + 5)'(quad7_q[j*QuadsPerSlot+q]);
      end
      line8_q[j] <= sum;
    end
  end

  // PU SAD over its lines
  logic [Slots-1:0][SadW-1:0] acc_q;
  ctl_t ctl9_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Slots; j++) begin
      acc_q[j] <= ((ctl8_q.line == '0) ? '0 : acc_q[j]) + SadW'(line8_q[j]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl9_q <= '0;
    end else if (clear_i) begin
      ctl9_q <= '0;
    end else begin
      ctl9_q <= ctl8_q;
      ctl9_q.valid <= (ctl8_q.line == 5'(N - 1)) ? ctl8_q.valid : '0;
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
        if (ctl9_q.valid[j]) begin
          logic [PuW-1:0] pu;
          cand_t entry;
          pu = (NumPus > 1) ? PuW'(int'(ctl9_q.group) * Slots + j) : '0;
          entry.cost = acc_q[j];
          entry.mode = ctl9_q.mode[j];
          if (entry.cost < cand_q[pu][0].cost) begin
            cand_q[pu] <= {cand_q[pu][1], cand_q[pu][0], entry};
          end else if (entry.cost < cand_q[pu][1].cost) begin
            cand_q[pu][2:1] <= {cand_q[pu][1], entry};
          end else if (entry.cost < cand_q[pu][2].cost) begin
            cand_q[pu][2] <= entry;
          end
          if (ctl9_q.coarse && entry.mode >= 6'd2 && entry.cost < angular_q[pu].cost) begin
            angular_q[pu] <= entry;
          end
        end
      end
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

  assign done_o   = done_q;
  assign inside_o = in_picture;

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

  `ALR_ASSERT(engine_no_restart, start_i |-> !running_q && ctl9_q == '0)
  `ALR_ASSERT(engine_coarse_settled, running_q && count_q == 9'(FineStart) |-> ctl9_q.valid == '0)
  `ALR_ASSERT_KNOWN(engine_done_known, done_o)

endmodule
