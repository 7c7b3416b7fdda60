// Edge operations of alr_lf. The sequencer's counts name one luma and one
// chroma segment per cycle, and this block gives the tags of both segments
// with their bS and the QpY on each side. bS is forced to 0 at the left and
// top picture edges, for edges and segments outside the picture and with
// deblocking off.
module alr_lf_edge
  import alr_pkg::*;
  import alr_lf_pkg::*;
(
    // Picture and CTU
    input logic                    dbk_en_i,
    input logic      [PicDimW-1:0] width_i,
    input logic      [PicDimW-1:0] height_i,
    input logic      [CtuColW-1:0] ctu_x_i,
    input logic      [CtuRowW-1:0] ctu_y_i,
    input logic                    row_last_i,
    input dbk_edge_t               edge_data_i,

    // Left CTU and row above
    input logic [3:0][1:0] prev_bs_h7_i,
    input logic [1:0][1:0] prev_bs_h6_i,
    input qp_t  [3:0]      prev_qp_i,
    input qp_t  [7:0][1:0] above_qp_i,

    // Operation counts
    input logic       horizontal_i,
    input logic [4:0] op_cnt_i,
    input logic [1:0] hgrp_i,
    input logic [3:0] hseg_i,

    // Segments
    output edge_op_t       luma_op_o,
    output logic     [1:0] luma_bs_o,
    output qp_t            luma_qp_p_o,
    output qp_t            luma_qp_q_o,
    output edge_op_t       chroma_op_o,
    output logic     [1:0] chroma_bs_o,
    output qp_t            chroma_qp_p_o,
    output qp_t            chroma_qp_q_o
);

  // Operation order: vertical luma (seg, edge) and chroma (comp, edge, pair) from
  // the count, horizontal luma (edge, seg + 1) and chroma (comp, edge, pair + 1)
  // from a group and segment count
  always_comb begin
    luma_op_o   = '0;
    chroma_op_o = '0;
    if (horizontal_i) begin
      luma_op_o.horizontal = 1'b1;
      luma_op_o.edge_idx = hgrp_i;
      luma_op_o.seg = hseg_i;
      chroma_op_o.horizontal = 1'b1;
      chroma_op_o.comp_cr = hgrp_i[1];
      chroma_op_o.edge_idx = {1'b0, hgrp_i[0]};
      chroma_op_o.seg = hseg_i;
    end else begin
      luma_op_o.edge_idx = op_cnt_i[1:0];
      luma_op_o.seg = {1'b0, op_cnt_i[4:2]};
      chroma_op_o.comp_cr = op_cnt_i[4];
      chroma_op_o.edge_idx = {1'b0, op_cnt_i[3]};
      chroma_op_o.seg = {1'b0, op_cnt_i[2:0]};
    end
  end

  logic [12:0] ctu_px;
  logic [12:0] ctu_py;

  assign ctu_px = 13'({ctu_x_i, 5'd0});
  assign ctu_py = 13'({ctu_y_i, 5'd0});

  // Horizontal operations number their segment from 0, the lagging columns of
  // the left CTU, so segment t of this CTU is col - 1
  always_comb begin
    logic       on;
    logic [1:0] e;
    logic [1:0] e_up;
    logic [2:0] sg;
    logic [3:0] col;
    logic [2:0] t;
    e = luma_op_o.edge_idx;
    e_up = e - 1'b1;
    sg = luma_op_o.seg[2:0];
    col = luma_op_o.seg;
    t = 3'(col - 1'b1);
    on = 1'b0;
    luma_bs_o = 2'd0;
    luma_qp_p_o = '0;
    luma_qp_q_o = '0;
    if (!luma_op_o.horizontal) begin
      on = dbk_en_i && (e != '0 || ctu_x_i != '0) &&
           (ctu_px + 13'({e, 3'd0}) < 13'(width_i)) &&
           (ctu_py + 13'({sg, 2'd0}) < 13'(height_i));
      luma_bs_o = on ? edge_data_i.bs_v[e][sg] : 2'd0;
      luma_qp_q_o = qp_at(edge_data_i.qp_y, sg[2:1], e);
      luma_qp_p_o = (e == '0) ? prev_qp_i[sg[2:1]] : qp_at(edge_data_i.qp_y, sg[2:1], e_up);
    end else begin
      on = dbk_en_i && (e != '0 || ctu_y_i != '0) &&
           (col != '0 || ctu_x_i != '0) && (col != 4'd8 || row_last_i) &&
           (ctu_py + 13'({e, 3'd0}) < 13'(height_i)) &&
           (col == '0 || ctu_px + 13'({t, 2'd0}) < 13'(width_i));
      if (col == '0) begin
        luma_bs_o   = on ? prev_bs_h7_i[e] : 2'd0;
        luma_qp_q_o = prev_qp_i[e];
        luma_qp_p_o = (e == '0) ? above_qp_i[0][0] : prev_qp_i[e_up];
      end else begin
        luma_bs_o = on ? edge_data_i.bs_h[e][t] : 2'd0;
        luma_qp_q_o = qp_at(edge_data_i.qp_y, e, t[2:1]);
        luma_qp_p_o = (e == '0) ? above_qp_i[col[3:1]][col[0]] :
            qp_at(edge_data_i.qp_y, e_up, t[2:1]);
      end
    end
  end

  // Chroma edges sit on luma edges 0 and 2, and a chroma segment takes the
  // bS of the even luma segment at twice its position
  always_comb begin
    logic       on;
    logic       e;
    logic [2:0] pair;
    logic [3:0] col;
    logic [2:0] t;
    e = chroma_op_o.edge_idx[0];
    pair = chroma_op_o.seg[2:0];
    col = chroma_op_o.seg;
    t = 3'(col - 1'b1);
    on = 1'b0;
    chroma_bs_o = 2'd0;
    chroma_qp_p_o = '0;
    chroma_qp_q_o = '0;
    if (!chroma_op_o.horizontal) begin
      on = dbk_en_i && (e || ctu_x_i != '0) &&
           (ctu_px + 13'({e, 4'd0}) < 13'(width_i)) &&
           (ctu_py + 13'({pair, 2'd0}) < 13'(height_i));
      chroma_bs_o = on ? edge_data_i.bs_v[{e, 1'b0}][{pair[2:1], 1'b0}] : 2'd0;
      chroma_qp_q_o = qp_at(edge_data_i.qp_y, pair[2:1], {e, 1'b0});
      chroma_qp_p_o = e ? qp_at(edge_data_i.qp_y, pair[2:1], 2'd1) : prev_qp_i[pair[2:1]];
    end else begin
      on = dbk_en_i && (e || ctu_y_i != '0) &&
           (col != '0 || ctu_x_i != '0) && (col != 4'd8 || row_last_i) &&
           (ctu_py + 13'({e, 4'd0}) < 13'(height_i)) &&
           (col == '0 || ctu_px + 13'({t, 2'd0}) < 13'(width_i));
      if (col == '0) begin
        chroma_bs_o   = on ? prev_bs_h6_i[e] : 2'd0;
        chroma_qp_q_o = prev_qp_i[{e, 1'b0}];
        chroma_qp_p_o = e ? prev_qp_i[1] : above_qp_i[0][0];
      end else begin
        chroma_bs_o   = on ? edge_data_i.bs_h[{e, 1'b0}][{t[2:1], 1'b0}] : 2'd0;
        chroma_qp_q_o = qp_at(edge_data_i.qp_y, {e, 1'b0}, t[2:1]);
        chroma_qp_p_o = e ? qp_at(edge_data_i.qp_y, 2'd1, t[2:1]) : above_qp_i[col[3:1]][col[0]];
      end
    end
  end

  // The SAO flag of the edge data is used by the SAO choice
  logic unused_fields;
  assign unused_fields = edge_data_i.sao_off;

endmodule
