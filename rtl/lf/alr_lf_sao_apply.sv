// SAO application on one work-array row on its way to memory. The row and the
// rows above and below it are registered when the write-back selects them,
// and the next cycle gives the row with its offsets added. Columns left of the
// CTU take the left CTU's parameters, and rows above it those of the CTUs
// above, so four parameter sets come in.
module alr_lf_sao_apply
  import alr_pkg::*;
  import alr_lf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Row selection
    input logic                       capture_i,
    input logic                       row_chroma_i,
    input logic [5:0]                 row_idx_i,
    input pix_t [2:0][  LumaSpan-1:0] rows_luma_i,
    input pix_t [2:0][ChromaSpan-1:0] rows_cb_i,
    input pix_t [2:0][ChromaSpan-1:0] rows_cr_i,

    // Parameters and picture geometry
    input sao_comp_t [        2:0] own_i,
    input sao_comp_t [        2:0] left_i,
    input sao_comp_t [        2:0] up_i,
    input sao_comp_t [        2:0] up_left_i,
    input logic      [       12:0] ctu_px_i,
    input logic      [       12:0] ctu_py_i,
    input logic      [PicDimW-1:0] width_i,
    input logic      [PicDimW-1:0] height_i,
    input logic                    ten_bit_i,

    // Row after SAO
    output pix_t [  LumaSpan-1:0] row_luma_o,
    output pix_t [ChromaSpan-1:0] row_cb_o,
    output pix_t [ChromaSpan-1:0] row_cr_o
);

  // Luma rows use all LumaSpan lanes, chroma rows put Cb in lanes 0 to
  // ChromaSpan - 1 and Cr above them
  localparam int unsigned Lanes = 2 * ChromaSpan;

  pix_t [2:0][Lanes-1:0] rows_q;
  logic                  chroma_q;
  logic [5:0]            row_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chroma_q  <= 1'b0;
      row_idx_q <= '0;
    end else if (capture_i) begin
      chroma_q  <= row_chroma_i;
      row_idx_q <= row_idx_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < Lanes; j++) begin
          if (!row_chroma_i) begin
            rows_q[i][j] <= (j < LumaSpan) ? rows_luma_i[i][j] : '0;
          end else if (j < ChromaSpan) begin
            rows_q[i][j] <= rows_cb_i[i][j];
          end else begin
            rows_q[i][j] <= rows_cr_i[i][j-ChromaSpan];
          end
        end
      end
    end
  end

  // Row position in the picture and the parameters of both halves
  logic signed [13:0] pic_y;
  logic [12:0] plane_w;
  logic [12:0] plane_h;
  logic [12:0] base_x;
  sao_comp_t [2:0] left_param;
  sao_comp_t [2:0] right_param;
  logic above_ctu;

  always_comb begin
    if (chroma_q) begin
      pic_y = $signed({1'b0, ctu_py_i >> 1}) + $signed(14'(row_idx_q)) - 14'sd4;
      plane_w = 13'(width_i >> 1);
      plane_h = 13'(height_i >> 1);
      base_x = ctu_px_i >> 1;
      above_ctu = (row_idx_q < 6'(ChromaMargin));
    end else begin
      pic_y = $signed({1'b0, ctu_py_i}) + $signed(14'(row_idx_q)) - 14'sd6;
      plane_w = 13'(width_i);
      plane_h = 13'(height_i);
      base_x = ctu_px_i;
      above_ctu = (row_idx_q < 6'(LumaMargin));
    end
    left_param  = above_ctu ? up_left_i : left_i;
    right_param = above_ctu ? up_i : own_i;
  end

  // Offset of one sample from its deblocked value and neighbours
  function automatic logic signed [6:0] sample_offset(
      input sao_comp_t param, input pix_t value, input pix_t [3:0][1:0] nbr,
      input logic [3:0] nbr_ok, input logic ten_bit);
    logic [4:0] slot;
    logic [2:0] category;
    logic [1:0] e;
    logic signed [6:0] offset;
    offset = '0;
    slot = sao_band(value, ten_bit) - param.band_pos;
    e = param.eo_class;
    category = edge_category(value, nbr[e][0], nbr[e][1]);
    if (param.type_idx == SaoBand && slot < 5'd4) begin
      offset = {param.offset[slot[1:0]][5], param.offset[slot[1:0]]};
    end else if (param.type_idx == SaoEdge && nbr_ok[e] && category != '0) begin
      offset = {param.offset[2'(category-3'd1)][5], param.offset[2'(category-3'd1)]};
    end
    return offset;
  endfunction

  pix_t [Lanes-1:0] out;

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      int lane;
      int first;
      int span;
      int margin;
      int comp;
      logic signed [13:0] rel_x;
      logic signed [13:0] pic_x;
      logic left_ok;
      logic right_ok;
      logic up_ok;
      logic down_ok;
      pix_t [2:0][2:0] win;
      pix_t [3:0][1:0] nbr;
      logic [3:0] nbr_ok;
      sao_comp_t [2:0] param;
      logic signed [11:0] result;
      logic signed [6:0] offset_ext;
      logic signed [11:0] max_value;

      if (chroma_q) begin
        first  = (j < ChromaSpan) ? 0 : ChromaSpan;
        span   = ChromaSpan;
        margin = ChromaMargin;
        comp   = (j < ChromaSpan) ? 1 : 2;
      end else begin
        first  = 0;
        span   = LumaSpan;
        margin = LumaMargin;
        comp   = 0;
      end
      lane  = j - first;
      rel_x = 14'(lane - margin);
      pic_x = $signed({1'b0, base_x}) + rel_x;

      // 3x3 window, lanes past either end of the component read zero
      for (int dy = 0; dy < 3; dy++) begin
        for (int dx = 0; dx < 3; dx++) begin
          if (lane + dx - 1 >= 0 && lane + dx - 1 < span) begin
            win[dy][dx] = rows_q[dy][first+lane+dx-1];
          end else begin
            win[dy][dx] = '0;
          end
        end
      end

      left_ok = (pic_x > 14'sd0);
      right_ok = (pic_x + 14'sd1 < $signed({1'b0, plane_w}));
      up_ok = (pic_y > 14'sd0);
      down_ok = (pic_y + 14'sd1 < $signed({1'b0, plane_h}));

      nbr[0][0] = win[1][0];
      nbr[0][1] = win[1][2];
      nbr[1][0] = win[0][1];
      nbr[1][1] = win[2][1];
      nbr[2][0] = win[0][0];
      nbr[2][1] = win[2][2];
      nbr[3][0] = win[0][2];
      nbr[3][1] = win[2][0];
      nbr_ok[0] = left_ok && right_ok;
      nbr_ok[1] = up_ok && down_ok;
      nbr_ok[2] = left_ok && right_ok && up_ok && down_ok;
      nbr_ok[3] = nbr_ok[2];

      param = (rel_x < 14'sd0) ? left_param : right_param;
      max_value = ten_bit_i ? 12'sd1023 : 12'sd255;
      // Sign extended by hand, because a size cast of the signed offset was
      // seen to zero-extend in one of the two simulators
      offset_ext = sample_offset(param[comp], win[1][1], nbr, nbr_ok, ten_bit_i);
      result = $signed({2'b0, win[1][1]}) + $signed({{5{offset_ext[6]}}, offset_ext});
      if (result < 12'sd0) begin
        out[j] = '0;
      end else if (result > max_value) begin
        out[j] = pix_t'(max_value);
      end else begin
        out[j] = pix_t'(result);
      end
    end
  end

  always_comb begin
    for (int j = 0; j < LumaSpan; j++) begin
      row_luma_o[j] = out[j];
    end
    for (int j = 0; j < ChromaSpan; j++) begin
      row_cb_o[j] = out[j];
      row_cr_o[j] = out[j+ChromaSpan];
    end
  end

endmodule
