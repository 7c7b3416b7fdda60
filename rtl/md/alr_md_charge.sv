// Block charge of the bin guard, counted from the levels of every final block
// as alr_tq returns them. We sum per 4x4 sub-block the counts that the charge
// needs, beat by beat, and turn each sub-block into its share of the charge
// once its last row is in. The last sub-block in the block's scan and the last
// position inside it are tracked along, so the charge of a block leaves seven
// cycles after its last level beat, one stage per step below.
`include "alr_assert.svh"

module alr_md_charge
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic             beat_valid_i,
    input coef_beat_t       beat_i,
    input logic             beat_last_i,
    input logic       [2:0] log2_i,
    input scan_e            scan_i,

    output logic               charge_valid_o,
    output logic [ChargeW-1:0] charge_o,
    output logic [       10:0] num_nz_o,
    output logic [        2:0] log2_o
);

  localparam int unsigned Lanes = CtuSize;
  localparam int unsigned Slots = 8;
  localparam int unsigned RowSumW = 11;
  localparam int unsigned LastW = 7;

  // Facts of one level
  typedef struct packed {
    logic       nonzero;
    logic       above_one;
    logic       above_24;
    logic       two_to_four;
    logic [3:0] strings;
  } lane_t;

  // Counts of one sub-block, or of the part of it that a beat holds
  typedef struct packed {
    logic [4:0]  count;
    logic        above_one;
    logic        above_24;
    logic [4:0]  two_to_four;
    logic [7:0]  strings;
    logic [15:0] mask;
  } sub_t;

  // Stage control: block size and scan, beat in the block (the sub-block row
  // from stage 4 on) and block end
  typedef struct packed {
    logic [2:0] log2;
    scan_e      scan;
    logic [4:0] index;
    logic       last;
  } ctl_t;

  function automatic logic at_least(input logic signed [CoefW-1:0] level, input int threshold);
    return level[CoefW-1] ? (32'(level) <= -threshold) : (32'(level) >= threshold);
  endfunction

  // A level's facts, with the commands of its remaining-level string at most
  function automatic lane_t lane_facts(input logic signed [CoefW-1:0] level);
    lane_t lane;
    logic [7:0] steps;
    steps = {
      at_least(level, 8195),
      at_least(level, 2051),
      at_least(level, 515),
      at_least(level, 131),
      at_least(level, 35),
      at_least(level, 11),
      at_least(level, 5),
      at_least(level, 2)
    };
    lane.nonzero = (level != '0);
    lane.above_one = steps[0];
    lane.above_24 = at_least(level, 25);
    lane.two_to_four = steps[0] && !steps[1];
    lane.strings = '0;
    for (int t = 0; t < 8; t++) begin
      if (steps[t]) begin
        lane.strings = 4'(t + 1);
      end
    end
    return lane;
  endfunction

  function automatic sub_t segment_counts(input lane_t [3:0] lanes);
    sub_t sub;
    sub = '0;
    for (int i = 0; i < 4; i++) begin
      sub.count = sub.count + 5'(lanes[i].nonzero);
      sub.above_one = sub.above_one || lanes[i].above_one;
      sub.above_24 = sub.above_24 || lanes[i].above_24;
      sub.two_to_four = sub.two_to_four + 5'(lanes[i].two_to_four);
      sub.strings = sub.strings + 8'(lanes[i].strings);
      sub.mask[i] = lanes[i].nonzero;
    end
    return sub;
  endfunction

  // A segment's four positions go to one row of its sub-block
  function automatic sub_t place_row(input sub_t segment, input logic [1:0] row);
    sub_t placed;
    placed = segment;
    placed.mask = 16'(segment.mask[3:0]) << {row, 2'b00};
    return placed;
  endfunction

  function automatic sub_t add_sub(input sub_t a, input sub_t b);
    sub_t sum;
    sum.count = a.count + b.count;
    sum.above_one = a.above_one || b.above_one;
    sum.above_24 = a.above_24 || b.above_24;
    sum.two_to_four = a.two_to_four + b.two_to_four;
    sum.strings = a.strings + b.strings;
    sum.mask = a.mask | b.mask;
    return sum;
  endfunction

  // Bins of a last-position prefix
  function automatic logic [3:0] prefix_bins(input logic [4:0] value, input logic [2:0] log2);
    logic [3:0] group;
    group = LastGroup[value];
    return group + 4'(group < 4'({log2, 1'b0} - 4'd1));
  endfunction

  function automatic logic [2:0] suffix_bins(input logic [4:0] value);
    logic [3:0] group;
    group = LastGroup[value];
    return (group > 4'd3) ? 3'((group >> 1) - 4'd1) : 3'd0;
  endfunction

  // Highest set bit, as a tree of halves. The lowest bit never changes the
  // index, so it is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [3:0] highest16(input logic [15:0] bits);
    logic [7:0] half;
    logic [3:0] quarter;
    logic [3:0] index;
    index[3] = (bits[15:8] != '0);
    half = index[3] ? bits[15:8] : bits[7:0];
    index[2] = (half[7:4] != '0);
    quarter = index[2] ? half[7:4] : half[3:0];
    index[1] = (quarter[3:2] != '0);
    index[0] = index[1] ? quarter[3] : quarter[1];
    return index;
  endfunction

  function automatic logic [2:0] highest8(input logic [7:0] bits);
    logic [3:0] half;
    logic [2:0] index;
    index[2] = (bits[7:4] != '0);
    half = index[2] ? bits[7:4] : bits[3:0];
    index[1] = (half[3:2] != '0);
    index[0] = index[1] ? half[3] : half[1];
    return index;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Raster position 4y + x of each position of the vertical scan
  function automatic logic [3:0] vertical_raster(input logic [3:0] position);
    return {position[1:0], position[3:2]};
  endfunction

  // Stage 1: facts of every level
  logic  [      4:0] in_beat_q;
  logic              lanes_valid_q;
  ctl_t              lanes_ctl_q;
  lane_t [Lanes-1:0] lanes_q;
  lane_t [Lanes-1:0] lanes_d;

  always_comb begin
    coef_beat_t levels;
    levels = beat_i;

    // A 4x4 block's rows take the lanes of an 8x8 block's left sub-block
    if (log2_i == 3'd2) begin
      levels = '0;
      for (int r = 0; r < 4; r++) begin
        levels[8*r+:4] = beat_i[4*r+:4];
      end
    end
    for (int i = 0; i < Lanes; i++) begin
      lanes_d[i] = lane_facts(levels[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_beat_q <= '0;
      lanes_valid_q <= 1'b0;
    end else if (clear_i) begin
      in_beat_q <= '0;
      lanes_valid_q <= 1'b0;
    end else begin
      lanes_valid_q <= beat_valid_i;
      if (beat_valid_i) begin
        in_beat_q <= beat_last_i ? '0 : in_beat_q + 5'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      lanes_q <= lanes_d;
      lanes_ctl_q <= '{log2: log2_i, scan: scan_i, index: in_beat_q, last: beat_last_i};
    end
  end

  // Stage 2: counts of each sub-block in the beat
  sub_t [Slots-1:0] segments;
  sub_t [Slots-1:0] beat_sums;
  logic             beat_valid_q;
  ctl_t             beat_ctl_q;
  sub_t [Slots-1:0] beat_sums_q;

  // Slot s takes segment s alone in a 32x32 block, s and s + 4 in a 16x16
  // block, and s, s + 2, s + 4 and s + 6 in the smaller ones
  always_comb begin
    logic [1:0] beat;
    beat = lanes_ctl_q.index[1:0];
    for (int j = 0; j < Slots; j++) begin
      segments[j] = segment_counts(lanes_q[4*j+:4]);
    end
    for (int s = 0; s < Slots; s++) begin
      sub_t own;
      sub_t across;
      sub_t below;
      own = '0;
      across = '0;
      below = '0;
      unique case (lanes_ctl_q.log2)
        3'd5: own = place_row(segments[s], beat[1:0]);
        3'd4: begin
          if (s < 4) begin
            own = place_row(segments[s], {beat[0], 1'b0});
            across = place_row(segments[s+4], {beat[0], 1'b1});
          end
        end
        default: begin
          if (s < 2) begin
            own = place_row(segments[s], 2'd0);
            across = place_row(segments[s+4], 2'd2);
            below = add_sub(place_row(segments[s+2], 2'd1), place_row(segments[s+6], 2'd3));
          end
        end
      endcase
      beat_sums[s] = add_sub(add_sub(own, across), below);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else if (clear_i) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= lanes_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lanes_valid_q) begin
      beat_sums_q <= beat_sums;
      beat_ctl_q  <= lanes_ctl_q;
    end
  end

  // Stage 3: whole sub-blocks, one row of them at a time
  logic             row_first;
  logic             row_done;
  logic [      2:0] row_index;
  sub_t [Slots-1:0] row_acc_q;
  sub_t [Slots-1:0] row_sums;
  logic             rows_valid_q;
  ctl_t             rows_ctl_q;
  sub_t [Slots-1:0] rows_q;

  always_comb begin
    unique case (beat_ctl_q.log2)
      3'd5: begin
        row_first = (beat_ctl_q.index[1:0] == 2'd0);
        row_done  = (beat_ctl_q.index[1:0] == 2'd3);
        row_index = beat_ctl_q.index[4:2];
      end
      3'd4: begin
        row_first = !beat_ctl_q.index[0];
        row_done  = beat_ctl_q.index[0];
        row_index = {1'b0, beat_ctl_q.index[2:1]};
      end
      default: begin
        row_first = 1'b1;
        row_done  = 1'b1;
        row_index = {2'b00, beat_ctl_q.index[0]};
      end
    endcase
    for (int s = 0; s < Slots; s++) begin
      row_sums[s] = row_first ? beat_sums_q[s] : add_sub(row_acc_q[s], beat_sums_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_valid_q <= 1'b0;
    end else if (clear_i) begin
      rows_valid_q <= 1'b0;
    end else begin
      rows_valid_q <= beat_valid_q && row_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q) begin
      row_acc_q <= row_sums;
    end
    if (beat_valid_q && row_done) begin
      rows_q <= row_sums;
      rows_ctl_q <= '{
          log2: beat_ctl_q.log2,
          scan: beat_ctl_q.scan,
          index: 5'(row_index),
          last: beat_ctl_q.last
      };
    end
  end

  // Stage 4: share of each sub-block and its last position in the scan
  logic [Slots-1:0]      coded;
  logic [Slots-1:0][7:0] shares;
  logic [Slots-1:0][3:0] last_scan;
  logic [Slots-1:0][3:0] last_raster;
  logic [Slots-1:0][5:0] sub_index;
  logic                  terms_valid_q;
  ctl_t                  terms_ctl_q;
  logic [Slots-1:0]      coded_q;
  logic [Slots-1:0][7:0] shares_q;
  logic [Slots-1:0][3:0] last_scan_q;
  logic [Slots-1:0][3:0] last_raster_q;
  logic [Slots-1:0][5:0] sub_index_q;
  logic [Slots-1:0][4:0] counts_q;

  always_comb begin
    logic [2:0] row;
    row = rows_ctl_q.index[2:0];
    for (int s = 0; s < Slots; s++) begin
      sub_t        sub;
      logic [ 4:0] past_eighth;
      logic [ 5:0] flags;
      logic [ 4:0] groups;
      logic [ 5:0] rice_four;
      logic [15:0] scan_mask;
      sub = rows_q[s];
      coded[s] = (sub.count != '0);
      past_eighth = (sub.count > 5'd8) ? sub.count - 5'd8 : '0;

      // Greater-1 and greater-2 flags and the significance flags of a
      // sub-block other than sub-block 0, 15 when only position 0 holds a level
      flags = 6'((sub.count > 5'd8) ? 5'd8 : sub.count) + 6'(sub.above_one);
      if (s != 0 || row != '0) begin
        flags = flags + (((sub.count == 5'd1) && sub.mask[0]) ? 6'd15 : 6'd16);
      end

      // Sign groups past the first and remaining-level strings
      groups = 5'((sub.count - 5'd1) >> 2) + past_eighth;
      rice_four = sub.above_24 ? 6'(sub.two_to_four) + 6'(past_eighth) : '0;
      shares[s] = coded[s] ? (sub.strings + 8'(flags)) + (8'(groups) + 8'(rice_four)) : '0;

      // Last position of the sub-block in the scan
      for (int k = 0; k < 16; k++) begin
        unique case (rows_ctl_q.scan)
          ScanHor: scan_mask[k] = sub.mask[k];
          ScanVer: scan_mask[k] = sub.mask[vertical_raster(4'(k))];
          default: scan_mask[k] = sub.mask[DiagRaster4[k]];
        endcase
      end
      last_scan[s] = highest16(scan_mask);
      unique case (rows_ctl_q.scan)
        ScanHor: last_raster[s] = last_scan[s];
        ScanVer: last_raster[s] = vertical_raster(last_scan[s]);
        default: last_raster[s] = DiagRaster4[last_scan[s]];
      endcase

      // Index of the sub-block in the block's scan
      unique case (rows_ctl_q.log2)
        3'd5: sub_index[s] = DiagIndex8[{row, 3'(s)}];
        3'd4: sub_index[s] = 6'(DiagIndex4[{row[1:0], 2'(s)}]);
        3'd3: begin
          sub_index[s] = (rows_ctl_q.scan == ScanHor) ? 6'({row[0], 1'(s)}) : 6'({1'(s), row[0]});
        end
        default: sub_index[s] = '0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      terms_valid_q <= 1'b0;
    end else if (clear_i) begin
      terms_valid_q <= 1'b0;
    end else begin
      terms_valid_q <= rows_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rows_valid_q) begin
      terms_ctl_q <= rows_ctl_q;
      coded_q <= coded;
      shares_q <= shares;
      last_scan_q <= last_scan;
      last_raster_q <= last_raster;
      sub_index_q <= sub_index;
      for (int s = 0; s < Slots; s++) begin
        counts_q[s] <= rows_q[s].count;
      end
    end
  end

  // Stage 5: sum of the row and its last coded sub-block. Along a row of
  // sub-blocks every scan runs left to right, so the rightmost coded one is
  // the row's last.
  logic [RowSumW-1:0] row_share;
  logic [        3:0] row_coded;
  logic [        7:0] row_nz;
  logic               row_any;
  logic [        2:0] row_last_slot;
  logic               sum_valid_q;
  ctl_t               sum_ctl_q;
  logic [RowSumW-1:0] row_share_q;
  logic [        3:0] row_coded_q;
  logic [        7:0] row_nz_q;
  logic               row_any_q;
  logic               first_coded_q;
  logic [        2:0] row_last_slot_q;
  logic [        5:0] row_last_index_q;
  logic [        3:0] row_last_scan_q;
  logic [        3:0] row_last_raster_q;

  always_comb begin
    logic [RowSumW-1:0] pair_sums[4];
    logic [RowSumW-1:0] quad_sums[2];
    for (int p = 0; p < 4; p++) begin
      pair_sums[p] = RowSumW'(shares_q[2*p]) + RowSumW'(shares_q[2*p+1]);
    end
    for (int q = 0; q < 2; q++) begin
      quad_sums[q] = pair_sums[2*q] + pair_sums[2*q+1];
    end
    row_share = quad_sums[0] + quad_sums[1];
    row_coded = '0;
    for (int s = 0; s < Slots; s++) begin
      row_coded = row_coded + 4'(coded_q[s]);
    end
    row_nz = ((8'(counts_q[0]) + 8'(counts_q[1])) + (8'(counts_q[2]) + 8'(counts_q[3]))) +
        ((8'(counts_q[4]) + 8'(counts_q[5])) + (8'(counts_q[6]) + 8'(counts_q[7])));
    row_any = (coded_q != '0);
    row_last_slot = highest8(coded_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else if (clear_i) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= terms_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (terms_valid_q) begin
      sum_ctl_q <= terms_ctl_q;
      row_share_q <= row_share;
      row_coded_q <= row_coded;
      row_nz_q <= row_nz;
      row_any_q <= row_any;
      first_coded_q <= coded_q[0];
      row_last_slot_q <= row_last_slot;
      row_last_index_q <= sub_index_q[row_last_slot];
      row_last_scan_q <= last_scan_q[row_last_slot];
      row_last_raster_q <= last_raster_q[row_last_slot];
    end
  end

  // Stage 6: sums of the block, and the last position's part of the charge
  logic [        4:0] last_x;
  logic [        4:0] last_y;
  logic [        3:0] suffixes;
  logic [  LastW-1:0] row_last_term;
  logic               later_row;
  logic [ChargeW-1:0] block_share_d;
  logic [        6:0] block_coded_d;
  logic [       10:0] block_nz_d;
  logic               block_first_d;
  logic               block_any_d;
  logic [        5:0] block_last_index_d;
  logic [  LastW-1:0] block_last_term_d;
  logic [ChargeW-1:0] block_share_q;
  logic [        6:0] block_coded_q;
  logic [       10:0] block_nz_q;
  logic               block_first_q;
  logic               block_any_q;
  logic [        5:0] block_last_index_q;
  logic [  LastW-1:0] block_last_term_q;
  logic               block_valid_q;
  logic [        2:0] block_log2_q;

  // lastX and lastY come out swapped in the vertical scan, which leaves
  // their bins as they are
  assign last_x   = {row_last_slot_q, row_last_raster_q[1:0]};
  assign last_y   = {sum_ctl_q.index[2:0], row_last_raster_q[3:2]};
  assign suffixes = 4'(suffix_bins(last_x)) + 4'(suffix_bins(last_y));

  // Prefixes, the suffix past the first group, the coded sub-block flags
  // before the last, its significance flags and the inferred one at position 0
  always_comb begin
    row_last_term = LastW'(prefix_bins(last_x, sum_ctl_q.log2)) + LastW
        '(prefix_bins(last_y, sum_ctl_q.log2)) + LastW'(suffixes > 4'd4) + LastW'(row_last_scan_q);
    if (row_last_index_q != '0) begin
      row_last_term = row_last_term + LastW'(row_last_index_q - 6'd1) +
          LastW'(row_last_scan_q == '0);
    end
  end

  always_comb begin
    logic first_row;
    first_row = (sum_ctl_q.index[2:0] == '0);
    later_row = row_any_q && (!block_any_q || (row_last_index_q > block_last_index_q));
    block_share_d = first_row ? ChargeW'(row_share_q) : block_share_q + ChargeW'(row_share_q);
    block_coded_d = first_row ? 7'(row_coded_q) : block_coded_q + 7'(row_coded_q);
    block_nz_d = first_row ? 11'(row_nz_q) : block_nz_q + 11'(row_nz_q);
    block_first_d = first_row ? first_coded_q : block_first_q;
    block_any_d = first_row ? row_any_q : block_any_q || row_any_q;
    block_last_index_d = block_last_index_q;
    block_last_term_d = block_last_term_q;
    if (first_row || later_row) begin
      block_last_index_d = row_last_index_q;
      block_last_term_d  = row_last_term;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_valid_q <= 1'b0;
    end else if (clear_i) begin
      block_valid_q <= 1'b0;
    end else begin
      block_valid_q <= sum_valid_q && sum_ctl_q.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      block_share_q <= block_share_d;
      block_coded_q <= block_coded_d;
      block_nz_q <= block_nz_d;
      block_first_q <= block_first_d;
      block_any_q <= block_any_d;
      block_last_index_q <= block_last_index_d;
      block_last_term_q <= block_last_term_d;
      block_log2_q <= sum_ctl_q.log2;
    end
  end

  // Stage 7: idle cycles and the charge of the block
  logic [7:0] processed;
  logic [6:0] idle_base;

  assign processed = 8'(block_coded_q) + 8'(!block_first_q);
  assign idle_base = (block_log2_q == 3'd2) ? 7'd6 : 7'd9 + (7'd1 << {block_log2_q - 3'd2, 1'b0});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_valid_o <= 1'b0;
    end else if (clear_i) begin
      charge_valid_o <= 1'b0;
    end else begin
      charge_valid_o <= block_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (block_valid_q) begin
      charge_o <= block_share_q + ChargeW'(block_last_term_q) + ChargeW'(idle_base) +
          ChargeW'({processed, 1'b0});
      num_nz_o <= block_nz_q;
      log2_o <= block_log2_q;
    end
  end

  logic unused_ctl;
  assign unused_ctl = ^{terms_ctl_q.index[4:3], sum_ctl_q.index[4:3], sum_ctl_q.scan};

  `ALR_ASSERT(charge_beat_in_block, beat_valid_i |-> (log2_i >= 3'd2) && (log2_i <= 3'd5))
  // The last beat of a block is the one its size implies
  `ALR_ASSERT(
      charge_last_beat,
      beat_valid_i |-> beat_last_i == (in_beat_q == ((log2_i <= 3'd3) ? ((log2_i == 3'd3) ? 5'd1 : 5'd0) : 5'((1 << (2 * log2_i - 3'd5)) - 1))))
  `ALR_ASSERT(charge_row_ends_block, beat_valid_q && beat_ctl_q.last |-> row_done)
  `ALR_ASSERT(charge_block_has_last, block_valid_q && block_coded_q != '0 |-> block_any_q)

endmodule
