// One chroma plane of the work store, 20x20 samples in flops
module alr_lf_work_chroma
  import alr_pkg::*;
  import alr_lf_pkg::*;
#(
    parameter logic Cr = 1'b0
) (
    input logic clk_i,

    // Load
    input logic                        load_start_i,
    input logic                        rec_valid_i,
    input logic [            3:0]      rec_row_i,
    input pix_t [  CtuSize/2-1:0]      rec_data_i,
    input logic                        line_valid_i,
    input logic [            2:0]      line_word_idx_i,
    input pix_t [ChromaLines-1:0][3:0] line_word_i,

    // Segments into and out of the filter
    input  edge_op_t    op_i,
    output chroma_blk_t blk_o,
    input  logic        out_valid_i,
    input  edge_op_t    out_op_i,
    input  chroma_blk_t out_blk_i,

    // Rows for the statistics and the write-back, and line-buffer words
    input  logic                                   row_chroma_i,
    input  logic [            5:0]                 row_idx_i,
    output pix_t [            2:0][ChromaSpan-1:0] rows_o,
    input  logic [            2:0]                 line_sel_i,
    output pix_t [ChromaLines-1:0][           3:0] line_o
);

  pix_t plane_q[ChromaSpan][ChromaSpan];

  // Gather the samples across the edge
  always_comb begin
    blk_o = '0;
    for (int e = 0; e < 2; e++) begin
      for (int g = 0; g < 9; g++) begin
        if (op_i.comp_cr == Cr && int'(op_i.edge_idx) == e && int'(op_i.seg) == g) begin
          for (int l = 0; l < 2; l++) begin
            for (int k = 0; k < 4; k++) begin
              if (op_i.horizontal) begin
                blk_o[l][k] = plane_q[8*e+k+2][2*g+l+2];
              end else if (g < 8) begin
                blk_o[l][k] = plane_q[2*g+4+l][8*e+k+2];
              end
            end
          end
        end
      end
    end
  end

  // The left columns move in at the start of the load, then come the
  // reconstruction rows, the line-buffer words and the filtered segments.
  // Filter tags count rows and columns from (-2, -2), so rp and cp are
  // shifted by two.
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < ChromaSpan; r++) begin
      for (int c = 0; c < ChromaSpan; c++) begin
        int rp;
        int cp;
        rp = r - 2;
        cp = c - 2;
        if (load_start_i && c < ChromaMargin) begin
          plane_q[r][c] <= plane_q[r][c+CtuSize/2];
        end
        if (rec_valid_i && r >= ChromaMargin && c >= ChromaMargin &&
            int'(rec_row_i) == r - ChromaMargin) begin
          plane_q[r][c] <= rec_data_i[c-ChromaMargin];
        end
        if (line_valid_i && r < ChromaLines && c >= 2 && int'(line_word_idx_i) == cp / 4) begin
          plane_q[r][c] <= line_word_i[r][cp%4];
        end
        if (out_valid_i && out_op_i.comp_cr == Cr && rp >= 0 && cp >= 0) begin
          if (!out_op_i.horizontal && rp >= 2 && int'(out_op_i.seg) == (rp - 2) / 2 &&
              int'(out_op_i.edge_idx) == cp / 8 && cp < 16 && cp % 8 < 4) begin
            plane_q[r][c] <= out_blk_i[(rp-2)%2][cp%8];
          end
          if (out_op_i.horizontal && rp < 16 && int'(out_op_i.edge_idx) == rp / 8 && rp % 8 < 4 &&
              int'(out_op_i.seg) == cp / 2) begin
            plane_q[r][c] <= out_blk_i[cp%2][rp%8];
          end
        end
      end
    end
  end

  // Rows around the selected one, zero past the bottom of the plane
  always_comb begin
    rows_o = '0;
    for (int i = 0; i < 3; i++) begin
      for (int r = 0; r < ChromaSpan; r++) begin
        if (row_chroma_i && int'(row_idx_i) + i - 1 == r) begin
          for (int c = 0; c < ChromaSpan; c++) begin
            rows_o[i][c] = plane_q[r][c];
          end
        end
      end
    end
  end

  // Bottom four lines for the line buffer
  always_comb begin
    line_o = '0;
    for (int k = 0; k < WordsPerCtu; k++) begin
      if (line_sel_i == 3'(k)) begin
        for (int l = 0; l < ChromaLines; l++) begin
          for (int c = 0; c < 4; c++) begin
            if (4 * k + c + 2 < ChromaSpan) begin
              line_o[l][c] = plane_q[ChromaSpan-ChromaLines+l][4*k+c+2];
            end
          end
        end
      end
    end
  end

endmodule
