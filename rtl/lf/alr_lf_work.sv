// Work array of alr_lf: the CTU with four luma (two chroma) lines above and
// columns to the left, in flops so that a segment across any edge can be read
// and written back every cycle. Luma is indexed [row][column] from (-4, -4)
// and chroma from (-2, -2) relative to the CTU.
`include "alr_assert.svh"

module alr_lf_work
  import alr_pkg::*;
  import alr_lf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Load
    input logic             load_start_i,
    input logic             rec_valid_i,
    input logic       [6:0] rec_idx_i,
    input pix_row_t         rec_data_i,
    input logic             line_valid_i,
    input logic       [2:0] line_word_idx_i,
    input line_word_t       line_word_i,

    // Segments into the filters
    input  edge_op_t    luma_op_i,
    output luma_blk_t   luma_blk_o,
    input  edge_op_t    chroma_op_i,
    output chroma_blk_t chroma_blk_o,

    // Filtered segments
    input logic        luma_valid_i,
    input edge_op_t    luma_out_op_i,
    input luma_blk_t   luma_out_blk_i,
    input logic        chroma_valid_i,
    input edge_op_t    chroma_out_op_i,
    input chroma_blk_t chroma_out_blk_i,

    // Rows for the write-back and words for the line buffer
    input  logic                            row_chroma_i,
    input  logic [           5:0]           row_idx_i,
    output pix_t [  LumaSpan-1:0]           row_luma_o,
    output pix_t [ChromaSpan-1:0]           row_cb_o,
    output pix_t [ChromaSpan-1:0]           row_cr_o,
    input  logic [           2:0]           line_sel_i,
    output pix_t [           3:0][7:0]      line_luma_o,
    output pix_t [           1:0][1:0][3:0] line_chroma_o
);

  pix_t wy_q[LumaSpan][LumaSpan];
  pix_t wc_q[2][ChromaSpan][ChromaSpan];

  // Gather the samples across the edge
  always_comb begin
    luma_blk_o = '0;
    for (int e = 0; e < 4; e++) begin
      for (int g = 0; g < 9; g++) begin
        if (luma_op_i.horizontal && int'(luma_op_i.edge_idx) == e && int'(luma_op_i.seg) == g) begin
          for (int l = 0; l < 4; l++) begin
            for (int k = 0; k < 8; k++) begin
              luma_blk_o[l][k] = wy_q[8*e+k][4*g+l];
            end
          end
        end
        if (!luma_op_i.horizontal && int'(luma_op_i.edge_idx) == e && int'(luma_op_i.seg) == g &&
            g < 8) begin
          for (int l = 0; l < 4; l++) begin
            for (int k = 0; k < 8; k++) begin
              luma_blk_o[l][k] = wy_q[4*g+4+l][8*e+k];
            end
          end
        end
      end
    end
  end

  always_comb begin
    chroma_blk_o = '0;
    for (int comp = 0; comp < 2; comp++) begin
      for (int e = 0; e < 2; e++) begin
        for (int g = 0; g < 9; g++) begin
          if (int'(chroma_op_i.comp_cr) == comp && int'(chroma_op_i.edge_idx) == e &&
              int'(chroma_op_i.seg) == g) begin
            for (int l = 0; l < 2; l++) begin
              for (int k = 0; k < 4; k++) begin
                if (chroma_op_i.horizontal) begin
                  chroma_blk_o[l][k] = wc_q[comp][8*e+k][2*g+l];
                end else if (g < 8) begin
                  chroma_blk_o[l][k] = wc_q[comp][2*g+2+l][8*e+k];
                end
              end
            end
          end
        end
      end
    end
  end

  // Writes: the left columns move in at the start of the load, then come the
  // reconstruction rows, the line-buffer words and the filtered segments
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < LumaSpan; r++) begin
      for (int c = 0; c < LumaSpan; c++) begin
        if (load_start_i && r >= 4 && c < 4) begin
          wy_q[r][c] <= wy_q[r][c+32];
        end
        if (rec_valid_i && rec_idx_i < 7'd32 && r >= 4 && c >= 4 && int'(rec_idx_i) == r - 4) begin
          wy_q[r][c] <= rec_data_i[c-4];
        end
        if (line_valid_i && r < 4 && int'(line_word_idx_i) == c / 8) begin
          wy_q[r][c] <= line_word_i.luma[r][c%8];
        end
        if (luma_valid_i && !luma_out_op_i.horizontal && r >= 4 &&
            int'(luma_out_op_i.seg) == (r - 4) / 4 && int'(luma_out_op_i.edge_idx) == c / 8 &&
            c < 32) begin
          wy_q[r][c] <= luma_out_blk_i[(r-4)%4][c%8];
        end
        if (luma_valid_i && luma_out_op_i.horizontal && r < 32 &&
            int'(luma_out_op_i.edge_idx) == r / 8 && int'(luma_out_op_i.seg) == c / 4) begin
          wy_q[r][c] <= luma_out_blk_i[c%4][r%8];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int comp = 0; comp < 2; comp++) begin
      for (int r = 0; r < ChromaSpan; r++) begin
        for (int c = 0; c < ChromaSpan; c++) begin
          if (load_start_i && r >= 2 && c < 2) begin
            wc_q[comp][r][c] <= wc_q[comp][r][c+16];
          end
          if (rec_valid_i && rec_idx_i >= 7'(32 + 16 * comp) && rec_idx_i < 7'(48 + 16 * comp) &&
              r >= 2 && c >= 2 && int'(rec_idx_i[3:0]) == r - 2) begin
            wc_q[comp][r][c] <= rec_data_i[c-2];
          end
          if (line_valid_i && r < 2 && int'(line_word_idx_i) == c / 4) begin
            wc_q[comp][r][c] <= line_word_i.chroma[comp][r][c%4];
          end
          if (chroma_valid_i && int'(chroma_out_op_i.comp_cr) == comp) begin
            if (!chroma_out_op_i.horizontal && r >= 2 &&
                int'(chroma_out_op_i.seg) == (r - 2) / 2 &&
                int'(chroma_out_op_i.edge_idx) == c / 8 && c < 16 && c % 8 < 4) begin
              wc_q[comp][r][c] <= chroma_out_blk_i[(r-2)%2][c%8];
            end
            if (chroma_out_op_i.horizontal && r < 16 && int'(chroma_out_op_i.edge_idx) == r / 8 &&
                r % 8 < 4 && int'(chroma_out_op_i.seg) == c / 2) begin
              wc_q[comp][r][c] <= chroma_out_blk_i[c%2][r%8];
            end
          end
        end
      end
    end
  end

  // Row for the write-back
  always_comb begin
    row_luma_o = '0;
    row_cb_o   = '0;
    row_cr_o   = '0;
    for (int r = 0; r < LumaSpan; r++) begin
      if (!row_chroma_i && int'(row_idx_i) == r) begin
        for (int c = 0; c < LumaSpan; c++) begin
          row_luma_o[c] = wy_q[r][c];
        end
      end
    end
    for (int r = 0; r < ChromaSpan; r++) begin
      if (row_chroma_i && int'(row_idx_i) == r) begin
        for (int c = 0; c < ChromaSpan; c++) begin
          row_cb_o[c] = wc_q[0][r][c];
          row_cr_o[c] = wc_q[1][r][c];
        end
      end
    end
  end

  // Line-buffer word: the bottom four luma and two chroma lines
  always_comb begin
    line_luma_o   = '0;
    line_chroma_o = '0;
    for (int k = 0; k < WordsPerCtu; k++) begin
      if (line_sel_i == 3'(k)) begin
        for (int l = 0; l < 4; l++) begin
          for (int c = 0; c < 8; c++) begin
            if (8 * k + c < LumaSpan) begin
              line_luma_o[l][c] = wy_q[32+l][8*k+c];
            end
          end
        end
        for (int comp = 0; comp < 2; comp++) begin
          for (int l = 0; l < 2; l++) begin
            for (int c = 0; c < 4; c++) begin
              if (4 * k + c < ChromaSpan) begin
                line_chroma_o[comp][l][c] = wc_q[comp][16+l][4*k+c];
              end
            end
          end
        end
      end
    end
  end

  // The QpY of a line-buffer word and the chroma flag of a luma tag are used
  // elsewhere
  logic unused_fields;
  assign unused_fields = ^{line_word_i.qp_left, line_word_i.qp_right, luma_op_i.comp_cr,
                           luma_out_op_i.comp_cr};

  // The load and the filters never write in the same cycle
  `ALR_ASSERT(work_load_or_filter,
              !((load_start_i || rec_valid_i || line_valid_i) && (luma_valid_i || chroma_valid_i)))

endmodule
