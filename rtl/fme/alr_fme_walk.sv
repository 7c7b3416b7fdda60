// Block walker of alr_fme. It takes the commands of the four area slots in
// order and issues one 8x8 block per cycle to the filters: for every band of
// eight rows and every eight-column block, each point of the command in the
// window. The filters see sixteen area rows through two pair registers, so a
// band that follows the band above it in the same segment column costs one
// RAM read and no cycle. Any other band first reads its upper pair in a cycle
// of its own.
`include "alr_assert.svh"

module alr_fme_walk
  import alr_pkg::*;
  import alr_fme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic      [Slots-1:0]               slot_busy_i,
    input  cmd_desc_t [Slots-1:0]               desc_i,
    input  logic      [Slots-1:0][LoadCntW-1:0] loaded_i,
    output logic      [Slots-1:0]               slot_release_o,

    // Source copy in place, and prediction bands waiting for the output
    input  logic       src_ready_i,
    input  logic [1:0] bands_open_i,
    output logic       band_claim_o,

    output logic                 area_re_o,
    output logic [AreaAddrW-1:0] area_raddr_o,
    output logic                 pair_shift_o,

    output logic     blk_valid_o,
    output blk_tag_t blk_tag_o,
    output logic     busy_o
);

  logic [SlotW-1:0] slot_q;
  logic filled_q;
  logic first_q;
  logic plane_q;
  logic col_q;
  logic [1:0] by_q;
  logic [1:0] bx_q;
  logic [PointW-1:0] point_q;

  cmd_desc_t desc;
  logic active;
  logic unused_desc;

  assign desc = desc_i[slot_q];
  assign unused_desc = ^{desc.refine, desc.origin_x, desc.origin_y};
  assign active = slot_busy_i[slot_q];

  // Geometry of the command
  logic [2:0] bands;
  logic [2:0] blocks_x;
  logic [1:0] bx_first;
  logic [1:0] bx_last;
  logic band_major;

  always_comb begin
    bands = 3'((desc.height + 6'd7) >> 3);
    blocks_x = 3'((desc.width + 6'd7) >> 3);
    bx_first = desc.chroma ? 2'd0 : {col_q, 1'b0};
    if (desc.chroma || !desc.two_cols) begin
      bx_last = 2'(blocks_x - 3'd1);
    end else if (col_q) begin
      bx_last = 2'(blocks_x - 3'd1);
    end else begin
      bx_last = 2'd1;
    end
    // Prediction bands leave in raster order, so both columns of a band come
    // before the next band
    band_major = (desc.kind == KindPred);
  end

  // Points in the window, in index order
  function automatic logic [PointW-1:0] first_point(input logic [RefinePoints-1:0] mask);
    logic [PointW-1:0] p;
    p = '0;
    for (int k = RefinePoints - 1; k >= 0; k--) begin
      if (mask[k]) p = PointW'(k);
    end
    return p;
  endfunction

  logic [RefinePoints-1:0] later_points;
  logic last_point;
  logic [PointW-1:0] next_point;

  always_comb begin
    for (int k = 0; k < int'(RefinePoints); k++) begin
      later_points[k] = desc.in_mask[k] && (PointW'(k) > point_q);
    end
    last_point = (later_points == '0);
    next_point = first_point(later_points);
  end

  // The band after this one
  logic last_in_step;
  logic has_next;
  logic next_plane;
  logic next_col;
  logic [1:0] next_by;
  logic sliding;

  always_comb begin
    last_in_step = last_point && (bx_q == bx_last);
    has_next = 1'b1;
    next_plane = plane_q;
    next_col = col_q;
    next_by = by_q;
    if (band_major && desc.two_cols && !col_q) begin
      next_col = 1'b1;
    end else if (3'(by_q) + 3'd1 < bands) begin
      next_by  = by_q + 2'd1;
      next_col = band_major ? 1'b0 : col_q;
    end else if (!band_major && desc.two_cols && !col_q) begin
      next_col = 1'b1;
      next_by  = '0;
    end else if (desc.chroma && !plane_q) begin
      next_plane = 1'b1;
      next_by = '0;
    end else begin
      has_next = 1'b0;
    end
    sliding = has_next && (next_plane == plane_q) && (next_col == col_q) && (next_by == by_q + 2'd1);
  end

  // A pair of area rows is in once its last group is written. Luma areas are
  // written row group by row group across both columns, chroma areas plane
  // by plane.
  function automatic logic pair_loaded(input logic chroma, input logic two_cols,
                                       input logic [3:0] groups, input logic [LoadCntW-1:0] loaded,
                                       input logic plane, input logic [2:0] pair);
    logic [4:0] group;
    logic [LoadCntW-1:0] need;
    group = {1'b0, pair, 1'b1};
    if (group > 5'(groups) - 5'd1) begin
      group = 5'(groups) - 5'd1;
    end
    if (chroma) begin
      need = LoadCntW'(group) + (plane ? LoadCntW'(groups) : '0) + 1'b1;
    end else begin
      need = (LoadCntW'(group) + 1'b1) << two_cols;
    end
    return loaded >= need;
  endfunction

  logic src_ok;
  logic band_ok;
  logic fill;
  logic issue;
  logic null_cmd;
  logic cmd_end;

  assign null_cmd = active && (desc.kind == KindNull);
  assign src_ok = (desc.kind != KindSatd) || src_ready_i;
  assign band_ok = !(band_major && first_q && !col_q && bands_open_i == 2'd2);
  assign fill = active && !null_cmd && !filled_q && src_ok && pair_loaded(
      desc.chroma, desc.two_cols, desc.groups, loaded_i[slot_q], plane_q, {1'b0, by_q}
  );
  assign issue = active && !null_cmd && filled_q && src_ok && band_ok && (!first_q || pair_loaded(
      desc.chroma, desc.two_cols, desc.groups, loaded_i[slot_q], plane_q, 3'(by_q) + 3'd1
  ));
  assign cmd_end = null_cmd || (issue && last_in_step && !has_next);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q   <= '0;
      filled_q <= 1'b0;
      first_q  <= 1'b0;
      plane_q  <= 1'b0;
      col_q    <= 1'b0;
      by_q     <= '0;
      bx_q     <= '0;
      point_q  <= '0;
    end else if (clear_i) begin
      slot_q   <= '0;
      filled_q <= 1'b0;
      first_q  <= 1'b0;
      plane_q  <= 1'b0;
      col_q    <= 1'b0;
      by_q     <= '0;
      bx_q     <= '0;
      point_q  <= '0;
    end else if (cmd_end) begin
      slot_q   <= slot_q + 1'b1;
      filled_q <= 1'b0;
      plane_q  <= 1'b0;
      col_q    <= 1'b0;
      by_q     <= '0;
      bx_q     <= '0;
      point_q  <= '0;
    end else if (fill) begin
      filled_q <= 1'b1;
      first_q  <= 1'b1;
      bx_q     <= bx_first;
      point_q  <= first_point(desc.in_mask);
    end else if (issue) begin
      first_q <= 1'b0;
      if (!last_point) begin
        point_q <= next_point;
      end else if (bx_q != bx_last) begin
        bx_q    <= bx_q + 2'd1;
        point_q <= first_point(desc.in_mask);
      end else begin
        plane_q  <= next_plane;
        col_q    <= next_col;
        by_q     <= next_by;
        filled_q <= sliding;
        first_q  <= sliding;
        bx_q     <= desc.chroma ? 2'd0 : {next_col, 1'b0};
        point_q  <= first_point(desc.in_mask);
      end
    end
  end

  // A fill reads the band's upper pair; the first block of a band moves it
  // to the older pair and reads the lower one
  logic [2:0] read_pair;
  assign read_pair = fill ? {1'b0, by_q} : 3'(by_q) + 3'd1;
  assign area_re_o = fill || (issue && first_q);
  assign area_raddr_o = {slot_q, desc.chroma ? plane_q : col_q, PairW'(read_pair)};
  assign pair_shift_o = issue && first_q;

  assign band_claim_o = issue && first_q && band_major && !col_q;

  always_comb begin
    blk_valid_o = issue || null_cmd;
    blk_tag_o = '0;
    blk_tag_o.seq = desc.seq;
    blk_tag_o.kind = desc.kind;
    blk_tag_o.chroma = desc.chroma;
    blk_tag_o.point = point_q;
    for (int k = 0; k < int'(RefinePoints); k++) begin
      if (point_q == PointW'(k)) begin
        blk_tag_o.frac = desc.points[k];
      end
    end
    blk_tag_o.bit_depth = desc.bit_depth;
    blk_tag_o.bx = bx_q;
    blk_tag_o.by = by_q;
    blk_tag_o.blk_x = desc.blk_x;
    blk_tag_o.blk_y = desc.blk_y;
    blk_tag_o.width = desc.width;
    blk_tag_o.height = desc.height;
    blk_tag_o.area_w = desc.area_w;
    blk_tag_o.area_h = desc.area_h;
    blk_tag_o.tile8 = desc.tile8;
    blk_tag_o.last_of_band = last_in_step && (!desc.two_cols || col_q || !band_major);
    blk_tag_o.last_of_cmd = cmd_end;
  end

  always_comb begin
    slot_release_o = '0;
    slot_release_o[slot_q] = cmd_end;
  end

  assign busy_o = active;

  `ALR_ASSERT(walk_point_in_window, issue |-> desc.in_mask[point_q])
  `ALR_ASSERT(walk_block_in_plane, issue |-> (3'(bx_q) < blocks_x) && (3'(by_q) < bands))
  `ALR_ASSERT(walk_bands_bounded, bands_open_i <= 2'd2)
  `ALR_ASSERT_KNOWN(walk_valid_known, blk_valid_o)

endmodule
