// Work array of alr_lf: the CTU with six luma (four chroma) lines above and
// columns to the left, in flops so that a segment across any edge can be read
// and written back every cycle. Luma is indexed [row][column] from (-6, -6)
// and chroma from (-4, -4) relative to the CTU. The SAO statistics and the
// write-back read a row with the rows above and below it through one port.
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

    // Three rows around row_idx_i for the statistics and the write-back, and
    // words for the line buffer
    input  logic                                       row_chroma_i,
    input  logic [          5:0]                       row_idx_i,
    output pix_t [          2:0][   LumaSpan-1:0]      rows_luma_o,
    output pix_t [          2:0][ ChromaSpan-1:0]      rows_cb_o,
    output pix_t [          2:0][ ChromaSpan-1:0]      rows_cr_o,
    input  logic [          2:0]                       line_sel_i,
    output pix_t [LumaLines-1:0][            7:0]      line_luma_o,
    output pix_t [          1:0][ChromaLines-1:0][3:0] line_chroma_o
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
              luma_blk_o[l][k] = wy_q[8*e+k+2][4*g+l+2];
            end
          end
        end
        if (!luma_op_i.horizontal && int'(luma_op_i.edge_idx) == e && int'(luma_op_i.seg) == g &&
            g < 8) begin
          for (int l = 0; l < 4; l++) begin
            for (int k = 0; k < 8; k++) begin
              luma_blk_o[l][k] = wy_q[4*g+6+l][8*e+k+2];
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
                  chroma_blk_o[l][k] = wc_q[comp][8*e+k+2][2*g+l+2];
                end else if (g < 8) begin
                  chroma_blk_o[l][k] = wc_q[comp][2*g+4+l][8*e+k+2];
                end
              end
            end
          end
        end
      end
    end
  end

  // Writes: the left columns move in at the start of the load, then come the
  // reconstruction rows, the line-buffer words and the filtered segments. The
  // filter tags count rows and columns from (-4, -4), so rp and cp are shifted
  // by two.
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < LumaSpan; r++) begin
      for (int c = 0; c < LumaSpan; c++) begin
        int rp;
        int cp;
        rp = r - 2;
        cp = c - 2;
        if (load_start_i && c < LumaMargin) begin
          wy_q[r][c] <= wy_q[r][c+CtuSize];
        end
        if (rec_valid_i && rec_idx_i < 7'd32 && r >= LumaMargin && c >= LumaMargin &&
            int'(rec_idx_i) == r - LumaMargin) begin
          wy_q[r][c] <= rec_data_i[c-LumaMargin];
        end
        if (line_valid_i && r < LumaLines && c >= 2 && int'(line_word_idx_i) == cp / 8) begin
          wy_q[r][c] <= line_word_i.luma[r][cp%8];
        end
        if (luma_valid_i && !luma_out_op_i.horizontal && rp >= 4 && cp >= 0 &&
            int'(luma_out_op_i.seg) == (rp - 4) / 4 && int'(luma_out_op_i.edge_idx) == cp / 8 &&
            cp < 32) begin
          wy_q[r][c] <= luma_out_blk_i[(rp-4)%4][cp%8];
        end
        if (luma_valid_i && luma_out_op_i.horizontal && rp >= 0 && rp < 32 && cp >= 0 &&
            int'(luma_out_op_i.edge_idx) == rp / 8 && int'(luma_out_op_i.seg) == cp / 4) begin
          wy_q[r][c] <= luma_out_blk_i[cp%4][rp%8];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int comp = 0; comp < 2; comp++) begin
      for (int r = 0; r < ChromaSpan; r++) begin
        for (int c = 0; c < ChromaSpan; c++) begin
          int rp;
          int cp;
          rp = r - 2;
          cp = c - 2;
          if (load_start_i && c < ChromaMargin) begin
            wc_q[comp][r][c] <= wc_q[comp][r][c+CtuSize/2];
          end
          if (rec_valid_i && rec_idx_i >= 7'(32 + 16 * comp) && rec_idx_i < 7'(48 + 16 * comp) &&
              r >= ChromaMargin && c >= ChromaMargin && int'(rec_idx_i[3:0]) == r - ChromaMargin) begin
            wc_q[comp][r][c] <= rec_data_i[c-ChromaMargin];
          end
          if (line_valid_i && r < ChromaLines && c >= 2 && int'(line_word_idx_i) == cp / 4) begin
            wc_q[comp][r][c] <= line_word_i.chroma[comp][r][cp%4];
          end
          if (chroma_valid_i && int'(chroma_out_op_i.comp_cr) == comp && rp >= 0 && cp >= 0) begin
            if (!chroma_out_op_i.horizontal && rp >= 2 &&
                int'(chroma_out_op_i.seg) == (rp - 2) / 2 &&
                int'(chroma_out_op_i.edge_idx) == cp / 8 && cp < 16 && cp % 8 < 4) begin
              wc_q[comp][r][c] <= chroma_out_blk_i[(rp-2)%2][cp%8];
            end
            if (chroma_out_op_i.horizontal && rp < 16 && int'(chroma_out_op_i.edge_idx) == rp / 8 &&
                rp % 8 < 4 && int'(chroma_out_op_i.seg) == cp / 2) begin
              wc_q[comp][r][c] <= chroma_out_blk_i[cp%2][rp%8];
            end
          end
        end
      end
    end
  end

  // Rows around the selected one, zero past the bottom of the array
  always_comb begin
    rows_luma_o = '0;
    rows_cb_o   = '0;
    rows_cr_o   = '0;
    for (int i = 0; i < 3; i++) begin
      for (int r = 0; r < LumaSpan; r++) begin
        if (!row_chroma_i && int'(row_idx_i) + i - 1 == r) begin
          for (int c = 0; c < LumaSpan; c++) begin
            rows_luma_o[i][c] = wy_q[r][c];
          end
        end
      end
      for (int r = 0; r < ChromaSpan; r++) begin
        if (row_chroma_i && int'(row_idx_i) + i - 1 == r) begin
          for (int c = 0; c < ChromaSpan; c++) begin
            rows_cb_o[i][c] = wc_q[0][r][c];
            rows_cr_o[i][c] = wc_q[1][r][c];
          end
        end
      end
    end
  end

  // Line-buffer word: the bottom six luma and four chroma lines
  always_comb begin
    line_luma_o   = '0;
    line_chroma_o = '0;
    for (int k = 0; k < WordsPerCtu; k++) begin
      if (line_sel_i == 3'(k)) begin
        for (int l = 0; l < LumaLines; l++) begin
          for (int c = 0; c < 8; c++) begin
            if (8 * k + c + 2 < LumaSpan) begin
              line_luma_o[l][c] = wy_q[LumaSpan-LumaLines+l][8*k+c+2];
            end
          end
        end
        for (int comp = 0; comp < 2; comp++) begin
          for (int l = 0; l < ChromaLines; l++) begin
            for (int c = 0; c < 4; c++) begin
              if (4 * k + c + 2 < ChromaSpan) begin
                line_chroma_o[comp][l][c] = wc_q[comp][ChromaSpan-ChromaLines+l][4*k+c+2];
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
  assign unused_fields = ^{line_word_i.qp_left, line_word_i.qp_right, line_word_i.sao, luma_op_i.comp_cr,
                           luma_out_op_i.comp_cr};

  // The load and the filters never write in the same cycle
  `ALR_ASSERT(work_load_or_filter,
              !((load_start_i || rec_valid_i || line_valid_i) && (luma_valid_i || chroma_valid_i)))

endmodule
