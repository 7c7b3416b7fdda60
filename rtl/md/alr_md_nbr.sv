// Motion, mode and transform facts of every 4x4 block of the CTU, with the
// left CTU's last column and the row above, and the neighbour look-ups that
// the merge lists and the MPM lists need. A CU's facts are written when it
// is final; PU 0 of the CU being decided is seen through the override so
// that PU 1's lists use its final vector.
`include "alr_assert.svh"

module alr_md_nbr
  import alr_pkg::*;
  import alr_md_pkg::*;
  import alr_mrg_pkg::nbr_mv_t;
(
    input logic clk_i,
    input logic rst_ni,

    // CTU facts
    input logic                     ctu_start_i,
    input logic       [PicDimW-1:0] pic_x_i,
    input logic       [PicDimW-1:0] pic_y_i,
    input logic       [PicDimW-1:0] width_i,
    input logic       [PicDimW-1:0] height_i,
    input logic                     left_avail_i,
    input logic                     above_avail_i,
    input line_info_t [        9:0] above_i,

    // Current CU and the override of its PU 0
    input logic  [4:0]      cu_x_i,
    input logic  [4:0]      cu_y_i,
    input logic  [2:0]      cu_log2_i,
    input logic             pu0_valid_i,
    input rect_t            pu0_rect_i,
    input mv_t              pu0_mv_i,
    input logic  [3:0][5:0] cur_modes_i,

    // Merge neighbours of one PU (CTU-relative luma rectangle)
    input  rect_t         pu_rect_i,
    output nbr_mv_t [4:0] pu_nbr_o,

    // MPM neighbours A and B of an intra PU
    input  logic [4:0] ip_x_i,
    input  logic [4:0] ip_y_i,
    output logic [5:0] mode_a_o,
    output logic [5:0] mode_b_o,

    // Final facts of a CU
    input logic             wr_i,
    input blk_info_t [63:0] wr_info_i,
    input logic      [63:0] wr_mask_i,

    output blk_info_t  [63:0] info_o,
    output line_info_t [ 7:0] left_o
);

  blk_info_t [63:0] info_q;
  line_info_t [7:0] left_q;
  logic [7:0][5:0] left_mode_q;

  // The left column is taken before the new CTU writes its first CU
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
      left_mode_q <= '0;
    end else if (ctu_start_i) begin
      for (int r = 0; r < 8; r++) begin
        left_q[r] <= '{inter: info_q[r*8+7].inter, nz: info_q[r*8+7].nz, mv: info_q[r*8+7].mv};
        left_mode_q[r] <= info_q[r*8+7].inter ? ModeDc : info_q[r*8+7].mode;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_i) begin
      for (int b = 0; b < 64; b++) begin
        if (wr_mask_i[b]) begin
          info_q[b] <= wr_info_i[b];
        end
      end
    end
  end

  assign info_o = info_q;
  assign left_o = left_q;

  function automatic logic in_picture(input logic signed [7:0] lx, input logic signed [7:0] ly);
    logic [PicDimW:0] px;
    logic [PicDimW:0] py;
    px = (PicDimW + 1)'($signed({1'b0, pic_x_i}) + lx);
    py = (PicDimW + 1)'($signed({1'b0, pic_y_i}) + ly);
    return !px[PicDimW] && !py[PicDimW] && (px[PicDimW-1:0] < width_i) &&
        (py[PicDimW-1:0] < height_i);
  endfunction

  function automatic logic in_rect(input logic signed [7:0] lx, input logic signed [7:0] ly,
                                   input logic [5:0] x, input logic [5:0] y, input logic [5:0] w,
                                   input logic [5:0] h);
    return (lx >= $signed({2'b0, x})) && (lx < $signed({2'b0, x}) + $signed({2'b0, w})) &&
        (ly >= $signed({2'b0, y})) && (ly < $signed({2'b0, y}) + $signed({2'b0, h}));
  endfunction

  // Entry of the row-above line: 0 is the corner, 9 the above-right CTU
  function automatic logic [3:0] above_idx(input logic signed [7:0] lx);
    logic [5:0] entry;
    entry = 6'(8'(lx + 8'sd4) >> 2);
    return (entry > 6'd9) ? 4'd9 : 4'(entry);
  endfunction

  // Motion of the block covering luma sample (lx, ly) of the CTU
  function automatic nbr_mv_t motion_at(input logic signed [7:0] lx, input logic signed [7:0] ly);
    nbr_mv_t n;
    logic [5:0] cu_size;
    logic [2:0] bx;
    logic [2:0] by;
    cu_size = 6'd1 << cu_log2_i;
    bx = lx[4:2];
    by = ly[4:2];
    n = '0;
    if (!in_picture(lx, ly)) begin
      n = '0;
    end else if (in_rect(lx, ly, 6'(cu_x_i), 6'(cu_y_i), cu_size, cu_size)) begin
      if (pu0_valid_i && in_rect(
              lx, ly, 6'(pu0_rect_i.x), 6'(pu0_rect_i.y), pu0_rect_i.w, pu0_rect_i.h
          )) begin
        n.avail = 1'b1;
        n.mv = pu0_mv_i;
      end
    end else if (ly < 0) begin
      if (above_avail_i && (lx >= 0 || left_avail_i)) begin
        n.avail = above_i[above_idx(lx)].inter;
        n.mv = above_i[above_idx(lx)].mv;
      end
    end else if (lx < 0) begin
      if (left_avail_i && ly < 8'sd32) begin
        n.avail = left_q[by].inter;
        n.mv = left_q[by].mv;
      end
    end else if (lx < 8'sd32 && ly < 8'sd32) begin
      if (zaddr(bx, by) < zaddr(cu_x_i[4:2], cu_y_i[4:2])) begin
        n.avail = info_q[{by, bx}].inter;
        n.mv = info_q[{by, bx}].mv;
      end
    end
    return n;
  endfunction

  always_comb begin
    logic signed [7:0] x0;
    logic signed [7:0] y0;
    logic signed [7:0] x1;
    logic signed [7:0] y1;
    x0 = $signed({3'b0, pu_rect_i.x});
    y0 = $signed({3'b0, pu_rect_i.y});
    x1 = x0 + $signed({2'b0, pu_rect_i.w});
    y1 = y0 + $signed({2'b0, pu_rect_i.h});
    pu_nbr_o[0] = motion_at(x0 - 8'sd1, y1);
    pu_nbr_o[1] = motion_at(x0 - 8'sd1, y1 - 8'sd1);
    pu_nbr_o[2] = motion_at(x1, y0 - 8'sd1);
    pu_nbr_o[3] = motion_at(x1 - 8'sd1, y0 - 8'sd1);
    pu_nbr_o[4] = motion_at(x0 - 8'sd1, y0 - 8'sd1);
  end

  // Intra mode at a neighbour, DC where HEVC takes DC
  function automatic logic [5:0] mode_at(input logic signed [7:0] lx, input logic signed [7:0] ly);
    logic [2:0] bx;
    logic [2:0] by;
    logic [5:0] cu_size;
    bx = lx[4:2];
    by = ly[4:2];
    cu_size = 6'd1 << cu_log2_i;
    if (!in_picture(lx, ly) || ly < 0) begin
      return ModeDc;
    end else if (lx < 0) begin
      return left_avail_i ? left_mode_q[by] : ModeDc;
    end else if (in_rect(lx, ly, 6'(cu_x_i), 6'(cu_y_i), cu_size, cu_size)) begin
      return cur_modes_i[{by[0], bx[0]}];
    end else if (zaddr(bx, by) < zaddr(cu_x_i[4:2], cu_y_i[4:2])) begin
      return info_q[{by, bx}].inter ? ModeDc : info_q[{by, bx}].mode;
    end
    return ModeDc;
  endfunction

  always_comb begin
    mode_a_o = mode_at($signed({3'b0, ip_x_i}) - 8'sd1, $signed({3'b0, ip_y_i}));
    mode_b_o = mode_at($signed({3'b0, ip_x_i}), $signed({3'b0, ip_y_i}) - 8'sd1);
  end

  `ALR_ASSERT_KNOWN(nbr_wr_known, wr_i)

endmodule
