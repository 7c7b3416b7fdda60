// Boundary strengths of the CTU's 8x8 grid edges from the final modes,
// vectors and luma cbfs, taken once the last CU of the CTU is reconstructed
`include "alr_assert.svh"

module alr_md_bs
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    strobe_i,
    input  blk_info_t   [63:0]      info_i,
    input  line_info_t  [ 7:0]      left_i,
    input  line_info_t  [ 7:0]      above_i,
    input  logic                    pic_left_edge_i,
    input  logic                    pic_top_edge_i,
    input  logic        [ 3:0]      rows_in_pic_i,
    input  logic        [ 3:0]      cols_in_pic_i,
    input  logic signed [15:0][6:0] qp_y_i,
    output dbk_edge_t               edge_o,
    output logic                    edge_valid_o
);

  function automatic logic mv_far(input mv_t a, input mv_t b);
    logic signed [16:0] dx;
    logic signed [16:0] dy;
    dx = 17'(a.x) - 17'(b.x);
    dy = 17'(a.y) - 17'(b.y);
    return (dx >= 17'sd4) || (dx <= -17'sd4) || (dy >= 17'sd4) || (dy <= -17'sd4);
  endfunction

  function automatic logic [1:0] strength(input logic p_inter, input logic p_nz, input mv_t p_mv,
                                          input logic q_inter, input logic q_nz, input mv_t q_mv,
                                          input logic tu_edge, input logic pu_edge);
    if (!tu_edge && !pu_edge) begin
      return 2'd0;
    end else if (!p_inter || !q_inter) begin
      return 2'd2;
    end else if (tu_edge && (p_nz || q_nz)) begin
      return 2'd1;
    end else if (mv_far(p_mv, q_mv)) begin
      return 2'd1;
    end
    return 2'd0;
  endfunction

  dbk_edge_t edge_d;

  always_comb begin
    edge_d = '0;
    edge_d.qp_y = qp_y_i;
    for (int e = 0; e < 4; e++) begin
      for (int s = 0; s < 8; s++) begin
        // The mode field of q is not needed here
        /* verilator lint_off UNUSEDSIGNAL */
        blk_info_t q;
        /* verilator lint_on UNUSEDSIGNAL */
        logic      p_inter;
        logic      p_nz;
        mv_t       p_mv;
        logic      tu_edge;
        logic      pu_edge;

        // Vertical edge x = 8e, rows 4s..4s+3
        q = info_i[s*8+2*e];
        if (e == 0) begin
          p_inter = left_i[s].inter;
          p_nz = left_i[s].nz;
          p_mv = left_i[s].mv;
          tu_edge = 1'b1;
          pu_edge = 1'b1;
        end else begin
          p_inter = info_i[s*8+2*e-1].inter;
          p_nz = info_i[s*8+2*e-1].nz;
          p_mv = info_i[s*8+2*e-1].mv;
          tu_edge = info_i[s*8+2*e-1].tu_id != q.tu_id;
          pu_edge = info_i[s*8+2*e-1].pu_id != q.pu_id;
        end
        if (!(e == 0 && pic_left_edge_i) && (4'(s) < rows_in_pic_i) &&
            (4'(2 * e) < cols_in_pic_i)) begin
          edge_d.bs_v[e][s] = strength(p_inter, p_nz, p_mv, q.inter, q.nz, q.mv, tu_edge, pu_edge);
        end

        // Horizontal edge y = 8e, columns 4s..4s+3
        q = info_i[2*e*8+s];
        if (e == 0) begin
          p_inter = above_i[s].inter;
          p_nz = above_i[s].nz;
          p_mv = above_i[s].mv;
          tu_edge = 1'b1;
          pu_edge = 1'b1;
        end else begin
          p_inter = info_i[(2*e-1)*8+s].inter;
          p_nz = info_i[(2*e-1)*8+s].nz;
          p_mv = info_i[(2*e-1)*8+s].mv;
          tu_edge = info_i[(2*e-1)*8+s].tu_id != q.tu_id;
          pu_edge = info_i[(2*e-1)*8+s].pu_id != q.pu_id;
        end
        if (!(e == 0 && pic_top_edge_i) && (4'(s) < cols_in_pic_i) &&
            (4'(2 * e) < rows_in_pic_i)) begin
          edge_d.bs_h[e][s] = strength(p_inter, p_nz, p_mv, q.inter, q.nz, q.mv, tu_edge, pu_edge);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_valid_o <= 1'b0;
    end else begin
      edge_valid_o <= strobe_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (strobe_i) begin
      edge_o <= edge_d;
    end
  end

  logic unused_modes;
  always_comb begin
    unused_modes = 1'b0;
    for (int b = 0; b < 64; b++) begin
      unused_modes = unused_modes ^ (^info_i[b].mode);
    end
  end

  `ALR_ASSERT_KNOWN(bs_strobe_known, strobe_i)

endmodule
