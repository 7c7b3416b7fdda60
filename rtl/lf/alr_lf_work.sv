// Work store of alr_lf: the CTU with six luma (four chroma) lines above and
// columns to the left. Luma sits in 16 register-file banks of four-sample
// words, so that a segment across any edge is eight words in eight different
// banks, read in one cycle and written back whole; chroma sits in two flop
// planes. Every luma reader gets its words one cycle after the request, and
// the columns kept from the left CTU stay in place because the column origin
// moves by eight groups per CTU.
`include "alr_assert.svh"

module alr_lf_work
  import alr_pkg::*;
  import alr_lf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Load
    input logic             load_start_i,
    input logic             rec_luma_valid_i,
    input logic       [4:0] rec_luma_row_i,
    input logic       [1:0] rec_luma_pair_i,
    input pix_t       [7:0] rec_luma_data_i,
    input logic             rec_valid_i,
    input logic       [6:0] rec_idx_i,
    input pix_row_t         rec_data_i,
    input logic             line_valid_i,
    input logic       [2:0] line_word_idx_i,
    input line_word_t       line_word_i,

    // Segments into the filters: luma words come a cycle after the request,
    // chroma samples in the same cycle
    input  logic        luma_rd_i,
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

    // Two luma words of a row, a cycle after the request
    input  logic       row_rd_i,
    input  logic [5:0] row_rd_row_i,
    input  logic [2:0] row_rd_pair_i,
    output pix_t [7:0] row_rd_data_o,

    // Chroma rows around row_idx_i
    input  logic                       row_chroma_i,
    input  logic [5:0]                 row_idx_i,
    output pix_t [2:0][ChromaSpan-1:0] rows_cb_o,
    output pix_t [2:0][ChromaSpan-1:0] rows_cr_o,

    // Line-buffer word, a cycle after the request
    input  logic                                       line_rd_i,
    input  logic [          2:0]                       line_sel_i,
    output pix_t [LumaLines-1:0][            7:0]      line_luma_o,
    output pix_t [          1:0][ChromaLines-1:0][3:0] line_chroma_o
);

  localparam int unsigned SegWords = 8;
  localparam int unsigned StoreLineWords = 2 * LumaLines;

  // Column origin, an even number of groups
  logic [LumaGroupW-1:0] base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
    end else if (load_start_i) begin
      base_q <= (base_q >= LumaGroupW'(2)) ? base_q - LumaGroupW'(2) : LumaGroupW'(LumaGroups - 2);
    end
  end

  // Word of a segment lane: a vertical segment takes two groups of four
  // rows, a horizontal one a group of eight rows. Rows count from -6 and
  // groups from column -8.
  function automatic logic [5:0] seg_row(input logic horizontal, input logic [1:0] edge_idx,
                                         input logic [2:0] seg, input int lane);
    if (horizontal) begin
      return 6'({edge_idx, 3'd0}) + 6'(lane) + 6'd2;
    end
    return 6'({seg, 2'd0}) + 6'(lane / 2) + 6'(LumaMargin);
  endfunction

  function automatic logic [LumaGroupW-1:0] seg_group(
      input logic horizontal, input logic [1:0] edge_idx, input logic [3:0] seg, input int lane);
    if (horizontal) begin
      return LumaGroupW'(seg) + LumaGroupW'(1);
    end
    return LumaGroupW'({edge_idx, 1'b0}) + LumaGroupW'(1) + LumaGroupW'(lane % 2);
  endfunction

  // Requests of every port as words
  logic       [      SegWords-1:0][           5:0] filt_rd_row;
  logic       [      SegWords-1:0][LumaGroupW-1:0] filt_rd_group;
  logic       [      SegWords-1:0][           5:0] filt_wr_row;
  logic       [      SegWords-1:0][LumaGroupW-1:0] filt_wr_group;
  luma_word_t [      SegWords-1:0]                 filt_wr_word;
  logic       [               1:0][LumaGroupW-1:0] row_group;
  logic       [               1:0][LumaGroupW-1:0] rec_group;
  logic       [               5:0]                 rec_row;
  logic       [StoreLineWords-1:0][           5:0] line_wr_row;
  logic       [StoreLineWords-1:0][LumaGroupW-1:0] line_wr_group;
  logic       [StoreLineWords-1:0]                 line_wr_on;
  luma_word_t [StoreLineWords-1:0]                 line_wr_word;
  logic       [StoreLineWords-1:0][           5:0] line_rd_row;
  logic       [StoreLineWords-1:0][LumaGroupW-1:0] line_rd_group;

  always_comb begin
    for (int j = 0; j < SegWords; j++) begin
      filt_rd_row[j] = seg_row(luma_op_i.horizontal, luma_op_i.edge_idx, luma_op_i.seg[2:0], j);
      filt_rd_group[j] = seg_group(luma_op_i.horizontal, luma_op_i.edge_idx, luma_op_i.seg, j);
      filt_wr_row[j] =
          seg_row(luma_out_op_i.horizontal, luma_out_op_i.edge_idx, luma_out_op_i.seg[2:0], j);
      filt_wr_group[j] =
          seg_group(luma_out_op_i.horizontal, luma_out_op_i.edge_idx, luma_out_op_i.seg, j);
      for (int i = 0; i < 4; i++) begin
        if (luma_out_op_i.horizontal) begin
          filt_wr_word[j][i] = luma_out_blk_i[i][j];
        end else begin
          filt_wr_word[j][i] = luma_out_blk_i[j/2][4*(j%2)+i];
        end
      end
    end
    rec_row = 6'(rec_luma_row_i) + 6'(LumaMargin);
    for (int h = 0; h < 2; h++) begin
      row_group[h] = LumaGroupW'({row_rd_pair_i, 1'b0}) + LumaGroupW'(h);
      rec_group[h] = LumaGroupW'({rec_luma_pair_i, 1'b0}) + LumaGroupW'(2 + h);
    end
    for (int l = 0; l < LumaLines; l++) begin
      for (int h = 0; h < 2; h++) begin
        line_wr_row[2*l+h] = 6'(l);
        line_wr_group[2*l+h] = LumaGroupW'({line_word_idx_i, 1'b0}) + LumaGroupW'(1 + h);
        line_wr_on[2*l+h] = (line_wr_group[2*l+h] < LumaGroupW'(LumaGroups));
        for (int i = 0; i < 4; i++) begin
          line_wr_word[2*l+h][i] = line_word_i.luma[l][4*h+i];
        end
        line_rd_row[2*l+h]   = 6'(LumaSpan - LumaLines + l);
        line_rd_group[2*l+h] = LumaGroupW'({line_sel_i, 1'b0}) + LumaGroupW'(1 + h);
      end
    end
  end

  // Bank ports: every word request drives the port of its bank, and the
  // assertions below check that no two requests meet on one port
  logic       [LumaBanks-1:0]                    bank_we;
  logic       [LumaBanks-1:0][LumaBankAddrW-1:0] bank_waddr;
  luma_word_t [LumaBanks-1:0]                    bank_wdata;
  logic       [LumaBanks-1:0]                    bank_re;
  logic       [LumaBanks-1:0][LumaBankAddrW-1:0] bank_raddr;
  luma_word_t [LumaBanks-1:0]                    bank_rdata;
  logic       [LumaBanks-1:0][              2:0] bank_writers;
  logic       [LumaBanks-1:0][              2:0] bank_readers;

  always_comb begin
    bank_we      = '0;
    bank_waddr   = '0;
    bank_wdata   = '0;
    bank_re      = '0;
    bank_raddr   = '0;
    bank_writers = '0;
    bank_readers = '0;
    for (int b = 0; b < LumaBanks; b++) begin
      // Writes
      for (int j = 0; j < SegWords; j++) begin
        if (luma_valid_i && luma_bank(filt_wr_row[j][2:0], filt_wr_group[j][0]) == 4'(b)) begin
          bank_we[b] = 1'b1;
          bank_waddr[b] |= luma_addr(filt_wr_row[j][5:3], filt_wr_group[j], base_q);
          bank_wdata[b] |= filt_wr_word[j];
          bank_writers[b] += 3'd1;
        end
      end
      for (int h = 0; h < 2; h++) begin
        if (rec_luma_valid_i && luma_bank(rec_row[2:0], rec_group[h][0]) == 4'(b)) begin
          bank_we[b] = 1'b1;
          bank_waddr[b] |= luma_addr(rec_row[5:3], rec_group[h], base_q);
          bank_wdata[b] |= {
            rec_luma_data_i[4*h+3],
            rec_luma_data_i[4*h+2],
            rec_luma_data_i[4*h+1],
            rec_luma_data_i[4*h]
          };
          bank_writers[b] += 3'd1;
        end
      end
      for (int w = 0; w < StoreLineWords; w++) begin
        if (line_valid_i && line_wr_on[w] && luma_bank(
                line_wr_row[w][2:0], line_wr_group[w][0]
            ) == 4'(b)) begin
          bank_we[b] = 1'b1;
          bank_waddr[b] |= luma_addr(line_wr_row[w][5:3], line_wr_group[w], base_q);
          bank_wdata[b] |= line_wr_word[w];
          bank_writers[b] += 3'd1;
        end
      end

      // Reads
      for (int j = 0; j < SegWords; j++) begin
        if (luma_rd_i && luma_bank(filt_rd_row[j][2:0], filt_rd_group[j][0]) == 4'(b)) begin
          bank_re[b] = 1'b1;
          bank_raddr[b] |= luma_addr(filt_rd_row[j][5:3], filt_rd_group[j], base_q);
          bank_readers[b] += 3'd1;
        end
      end
      for (int h = 0; h < 2; h++) begin
        if (row_rd_i && luma_bank(row_rd_row_i[2:0], row_group[h][0]) == 4'(b)) begin
          bank_re[b] = 1'b1;
          bank_raddr[b] |= luma_addr(row_rd_row_i[5:3], row_group[h], base_q);
          bank_readers[b] += 3'd1;
        end
      end
      for (int w = 0; w < StoreLineWords; w++) begin
        if (line_rd_i && line_rd_group[w] < LumaGroupW'(LumaGroups) && luma_bank(
                line_rd_row[w][2:0], line_rd_group[w][0]
            ) == 4'(b)) begin
          bank_re[b] = 1'b1;
          bank_raddr[b] |= luma_addr(line_rd_row[w][5:3], line_rd_group[w], base_q);
          bank_readers[b] += 3'd1;
        end
      end
    end
  end

  for (genvar b = 0; b < LumaBanks; b++) begin : g_bank
    alr_ram_1r1w #(
        .Width($bits(luma_word_t)),
        .Depth(LumaBankDepth)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (bank_we[b]),
        .waddr_i(bank_waddr[b]),
        .wdata_i(bank_wdata[b]),
        .re_i   (bank_re[b]),
        .raddr_i(bank_raddr[b]),
        .rdata_o(bank_rdata[b])
    );

    `ALR_ASSERT(work_one_writer, bank_writers[b] <= 3'd1)
    `ALR_ASSERT(work_one_reader, bank_readers[b] <= 3'd1)
  end

  // Banks of the words in flight, for the data a cycle later
  logic                           luma_horizontal_q;
  logic [      SegWords-1:0][3:0] filt_bank_q;
  logic [               1:0][3:0] row_bank_q;
  logic [StoreLineWords-1:0][3:0] line_bank_q;
  logic [StoreLineWords-1:0]      line_on_q;

  always_ff @(posedge clk_i) begin
    luma_horizontal_q <= luma_op_i.horizontal;
    for (int j = 0; j < SegWords; j++) begin
      filt_bank_q[j] <= luma_bank(filt_rd_row[j][2:0], filt_rd_group[j][0]);
    end
    for (int h = 0; h < 2; h++) begin
      row_bank_q[h] <= luma_bank(row_rd_row_i[2:0], row_group[h][0]);
    end
    for (int w = 0; w < StoreLineWords; w++) begin
      line_bank_q[w] <= luma_bank(line_rd_row[w][2:0], line_rd_group[w][0]);
      line_on_q[w]   <= (line_rd_group[w] < LumaGroupW'(LumaGroups));
    end
  end

  always_comb begin
    luma_blk_o    = '0;
    row_rd_data_o = '0;
    line_luma_o   = '0;
    for (int j = 0; j < SegWords; j++) begin
      for (int i = 0; i < 4; i++) begin
        if (luma_horizontal_q) begin
          luma_blk_o[i][j] = bank_rdata[filt_bank_q[j]][i];
        end else begin
          luma_blk_o[j/2][4*(j%2)+i] = bank_rdata[filt_bank_q[j]][i];
        end
      end
    end
    for (int h = 0; h < 2; h++) begin
      for (int i = 0; i < 4; i++) begin
        row_rd_data_o[4*h+i] = bank_rdata[row_bank_q[h]][i];
      end
    end
    for (int l = 0; l < LumaLines; l++) begin
      for (int h = 0; h < 2; h++) begin
        for (int i = 0; i < 4; i++) begin
          line_luma_o[l][4*h+i] = line_on_q[2*l+h] ? bank_rdata[line_bank_q[2*l+h]][i] : '0;
        end
      end
    end
  end

  // Chroma planes, whose line words follow the luma words by a cycle
  logic [2:0] line_sel_q;

  always_ff @(posedge clk_i) begin
    line_sel_q <= line_sel_i;
  end

  for (genvar comp = 0; comp < 2; comp++) begin : g_chroma
    chroma_blk_t                       comp_blk;
    pix_t        [2:0][ChromaSpan-1:0] comp_rows;

    alr_lf_work_chroma #(
        .Cr(comp == 1)
    ) u_plane (
        .clk_i          (clk_i),
        .load_start_i   (load_start_i),
        .rec_valid_i    (rec_valid_i && rec_idx_i[6:4] == 3'(2 + comp)),
        .rec_row_i      (rec_idx_i[3:0]),
        .rec_data_i     (rec_data_i[CtuSize/2-1:0]),
        .line_valid_i   (line_valid_i),
        .line_word_idx_i(line_word_idx_i),
        .line_word_i    (line_word_i.chroma[comp]),
        .op_i           (chroma_op_i),
        .blk_o          (comp_blk),
        .out_valid_i    (chroma_valid_i),
        .out_op_i       (chroma_out_op_i),
        .out_blk_i      (chroma_out_blk_i),
        .row_chroma_i   (row_chroma_i),
        .row_idx_i      (row_idx_i),
        .rows_o         (comp_rows),
        .line_sel_i     (line_sel_q),
        .line_o         (line_chroma_o[comp])
    );
  end

  assign chroma_blk_o = chroma_op_i.comp_cr ? g_chroma[1].comp_blk : g_chroma[0].comp_blk;
  assign rows_cb_o = g_chroma[0].comp_rows;
  assign rows_cr_o = g_chroma[1].comp_rows;

  // The QpY and SAO fields of a line-buffer word are used elsewhere, as is the
  // upper half of a chroma reconstruction row
  logic unused_fields;
  assign unused_fields = ^{line_word_i.qp_left, line_word_i.qp_right, line_word_i.sao,
                           luma_op_i.comp_cr, luma_out_op_i.comp_cr, rec_data_i[CtuSize-1:CtuSize/2]};

  // The load and the filters never write in the same cycle
  `ALR_ASSERT(
      work_load_or_filter,
      !((load_start_i || rec_valid_i || rec_luma_valid_i || line_valid_i) && (luma_valid_i || chroma_valid_i)))
  `ALR_ASSERT(work_base_even, base_q[0] == 1'b0 && base_q < LumaGroupW'(LumaGroups))
  `ALR_ASSERT(work_row_in_range, row_rd_i |-> row_rd_row_i < 6'(LumaSpan))

endmodule
