// Work store of alr_lf: the CTU with six luma (four chroma) lines above and
// columns to the left, in register-file banks. A luma word holds four samples
// of one row and a chroma word two Cb and two Cr samples at one place, so that
// a segment across any edge is a set of words in different banks, read in one
// cycle and written back whole. Every reader gets its words one cycle after
// the request, and the columns kept from the left CTU stay in place because
// the column origin moves by eight words per CTU.
`include "alr_assert.svh"

module alr_lf_work
  import alr_pkg::*;
  import alr_lf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Load: two words of a reconstruction row (luma), or of a Cb row and the
    // Cr row of the same line (chroma, Cb in samples 0 to 3)
    input logic             load_start_i,
    input logic             rec_valid_i,
    input logic             rec_chroma_i,
    input logic       [4:0] rec_row_i,
    input logic       [1:0] rec_pair_i,
    input pix_t       [7:0] rec_data_i,
    input logic             line_valid_i,
    input logic       [2:0] line_word_idx_i,
    input line_word_t       line_word_i,

    // Segments into the filters, words a cycle after the request
    input  logic        seg_rd_i,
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

    // Two words of a row, a cycle after the request
    input  logic       row_rd_i,
    input  logic       row_chroma_i,
    input  logic [5:0] row_rd_row_i,
    input  logic [2:0] row_rd_pair_i,
    output pix_t [7:0] row_rd_data_o,

    // Line-buffer word, a cycle after the request
    input  logic                                       line_rd_i,
    input  logic [          2:0]                       line_sel_i,
    output pix_t [LumaLines-1:0][            7:0]      line_luma_o,
    output pix_t [          1:0][ChromaLines-1:0][3:0] line_chroma_o
);

  localparam int unsigned LumaSegWords = 8;
  localparam int unsigned ChromaSegWords = 4;
  localparam int unsigned LumaLineWords = 2 * LumaLines;
  localparam int unsigned ChromaLineWords = 2 * ChromaLines;
  // The chroma filter returns a segment four cycles after its words arrive
  localparam int unsigned ChromaDelay = 4;

  // Column origin, an even number of words
  logic [WordIdxW-1:0] base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
    end else if (load_start_i) begin
      base_q <= (base_q >= WordIdxW'(2)) ? base_q - WordIdxW'(2) : WordIdxW'(RowWords - 2);
    end
  end

  // Word of a segment lane. Luma rows count from -6 and words from column -8,
  // chroma rows from -4 and words from column -4.
  function automatic logic [5:0] luma_seg_row(input logic horizontal, input logic [1:0] edge_idx,
                                              input logic [2:0] seg, input int lane);
    if (horizontal) begin
      return 6'({edge_idx, 3'd0}) + 6'(lane) + 6'd2;
    end
    return 6'({seg, 2'd0}) + 6'(lane / 2) + 6'(LumaMargin);
  endfunction

  function automatic logic [WordIdxW-1:0] luma_seg_word(
      input logic horizontal, input logic [1:0] edge_idx, input logic [3:0] seg, input int lane);
    if (horizontal) begin
      return WordIdxW'(seg) + WordIdxW'(1);
    end
    return WordIdxW'({edge_idx, 1'b0}) + WordIdxW'(1) + WordIdxW'(lane % 2);
  endfunction

  function automatic logic [5:0] chroma_seg_row(input logic horizontal, input logic edge_idx,
                                                input logic [2:0] seg, input int lane);
    if (horizontal) begin
      return 6'({edge_idx, 3'd0}) + 6'(lane) + 6'd2;
    end
    return 6'({seg, 1'b0}) + 6'(lane / 2) + 6'(ChromaMargin);
  endfunction

  function automatic logic [WordIdxW-1:0] chroma_seg_word(
      input logic horizontal, input logic edge_idx, input logic [3:0] seg, input int lane);
    if (horizontal) begin
      return WordIdxW'(seg) + WordIdxW'(1);
    end
    return WordIdxW'({edge_idx, 2'd0}) + WordIdxW'(1) + WordIdxW'(lane % 2);
  endfunction

  // Word requests of every port
  logic        [   LumaSegWords-1:0][               5:0]      ly_rd_row;
  logic        [   LumaSegWords-1:0][      WordIdxW-1:0]      ly_rd_word;
  logic        [   LumaSegWords-1:0][               5:0]      ly_wr_row;
  logic        [   LumaSegWords-1:0][      WordIdxW-1:0]      ly_wr_word;
  store_word_t [   LumaSegWords-1:0]                          ly_wr_data;
  logic        [ ChromaSegWords-1:0][               5:0]      lc_rd_row;
  logic        [ ChromaSegWords-1:0][      WordIdxW-1:0]      lc_rd_word;
  logic        [ ChromaSegWords-1:0][               5:0]      lc_wr_row;
  logic        [ ChromaSegWords-1:0][      WordIdxW-1:0]      lc_wr_word;
  store_word_t [ ChromaSegWords-1:0]                          lc_wr_data;
  logic        [                1:0][      WordIdxW-1:0]      pair_word;
  logic        [                1:0][      WordIdxW-1:0]      rec_word;
  logic        [                5:0]                          rec_row;
  store_word_t [                1:0]                          rec_data;
  logic        [  LumaLineWords-1:0][               5:0]      ll_row;
  logic        [  LumaLineWords-1:0][      WordIdxW-1:0]      ll_word;
  store_word_t [  LumaLineWords-1:0]                          ll_data;
  logic        [ChromaLineWords-1:0][               5:0]      cl_row;
  logic        [ChromaLineWords-1:0][      WordIdxW-1:0]      cl_word;
  store_word_t [ChromaLineWords-1:0]                          cl_data;
  logic        [                2:0]                          line_word_base;
  logic        [                2:0]                          line_sel_base;

  // Other component's samples of the chroma words in the filter
  pix_t        [    ChromaDelay-1:0][ChromaSegWords-1:0][1:0] other_q;

  always_comb begin
    for (int j = 0; j < LumaSegWords; j++) begin
      ly_rd_row[j] = luma_seg_row(luma_op_i.horizontal, luma_op_i.edge_idx, luma_op_i.seg[2:0], j);
      ly_rd_word[j] = luma_seg_word(luma_op_i.horizontal, luma_op_i.edge_idx, luma_op_i.seg, j);
      ly_wr_row[j] =
          luma_seg_row(luma_out_op_i.horizontal, luma_out_op_i.edge_idx, luma_out_op_i.seg[2:0], j);
      ly_wr_word[j] =
          luma_seg_word(luma_out_op_i.horizontal, luma_out_op_i.edge_idx, luma_out_op_i.seg, j);
      for (int i = 0; i < 4; i++) begin
        if (luma_out_op_i.horizontal) begin
          ly_wr_data[j][i] = luma_out_blk_i[i][j];
        end else begin
          ly_wr_data[j][i] = luma_out_blk_i[j/2][4*(j%2)+i];
        end
      end
    end

    for (int j = 0; j < ChromaSegWords; j++) begin
      lc_rd_row[j] =
          chroma_seg_row(chroma_op_i.horizontal, chroma_op_i.edge_idx[0], chroma_op_i.seg[2:0], j);
      lc_rd_word[j] =
          chroma_seg_word(chroma_op_i.horizontal, chroma_op_i.edge_idx[0], chroma_op_i.seg, j);
      lc_wr_row[j] = chroma_seg_row(chroma_out_op_i.horizontal, chroma_out_op_i.edge_idx[0],
                                    chroma_out_op_i.seg[2:0], j);
      lc_wr_word[j] = chroma_seg_word(chroma_out_op_i.horizontal, chroma_out_op_i.edge_idx[0],
                                      chroma_out_op_i.seg, j);
      for (int s = 0; s < 2; s++) begin
        pix_t value;
        if (chroma_out_op_i.horizontal) begin
          value = chroma_out_blk_i[s][j];
        end else begin
          value = chroma_out_blk_i[j/2][2*(j%2)+s];
        end
        lc_wr_data[j][2*int'(chroma_out_op_i.comp_cr)+s]  = value;
        lc_wr_data[j][2*int'(!chroma_out_op_i.comp_cr)+s] = other_q[ChromaDelay-1][j][s];
      end
    end

    for (int h = 0; h < 2; h++) begin
      pair_word[h] = WordIdxW'({row_rd_pair_i, 1'b0}) + WordIdxW'(h);
      rec_word[h]  = WordIdxW'({rec_pair_i, 1'b0}) + WordIdxW'(2 + h);
      for (int i = 0; i < 4; i++) begin
        if (rec_chroma_i) begin
          rec_data[h][i] = rec_data_i[4*(i/2)+2*h+i%2];
        end else begin
          rec_data[h][i] = rec_data_i[4*h+i];
        end
      end
    end
    rec_row = 6'(rec_row_i) + (rec_chroma_i ? 6'(ChromaMargin) : 6'(LumaMargin));

    line_word_base = line_word_idx_i;
    line_sel_base = line_sel_i;
    for (int l = 0; l < LumaLines; l++) begin
      for (int h = 0; h < 2; h++) begin
        ll_row[2*l+h]  = 6'(l);
        ll_word[2*l+h] = WordIdxW'({line_word_base, 1'b0}) + WordIdxW'(1 + h);
        for (int i = 0; i < 4; i++) begin
          ll_data[2*l+h][i] = line_word_i.luma[l][4*h+i];
        end
      end
    end
    for (int l = 0; l < ChromaLines; l++) begin
      for (int h = 0; h < 2; h++) begin
        cl_row[2*l+h]  = 6'(l);
        cl_word[2*l+h] = WordIdxW'({line_word_base, 1'b0}) + WordIdxW'(1 + h);
        for (int i = 0; i < 4; i++) begin
          cl_data[2*l+h][i] = line_word_i.chroma[i/2][l][2*h+i%2];
        end
      end
    end
  end

  // Bank ports: every word request drives the port of its bank, and the
  // assertions below check that no two requests meet on one port
  localparam int unsigned Banks = LumaBanks + ChromaBanks;

  logic        [Banks-1:0]                 bank_we;
  logic        [Banks-1:0][StoreAddrW-1:0] bank_waddr;
  store_word_t [Banks-1:0]                 bank_wdata;
  logic        [Banks-1:0]                 bank_re;
  logic        [Banks-1:0][StoreAddrW-1:0] bank_raddr;
  store_word_t [Banks-1:0]                 bank_rdata;
  logic        [Banks-1:0][           2:0] bank_writers;
  logic        [Banks-1:0][           2:0] bank_readers;

  // Bank and address of a word. A row and word index is passed whole, and
  // each function reads the bits it needs.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [4:0] luma_bank(input logic [5:0] row, input logic [WordIdxW-1:0] word);
    return {1'b0, row[2:0], word[0]};
  endfunction

  function automatic logic [4:0] chroma_bank(input logic [5:0] row,
                                             input logic [WordIdxW-1:0] word);
    return 5'(LumaBanks) + {2'b00, row[1:0], word[0]};
  endfunction

  function automatic logic [StoreAddrW-1:0] luma_word_addr(
      input logic [5:0] row, input logic [WordIdxW-1:0] word, input logic [WordIdxW-1:0] base);
    return word_addr(row[5:3], word, base);
  endfunction

  function automatic logic [StoreAddrW-1:0] chroma_word_addr(
      input logic [5:0] row, input logic [WordIdxW-1:0] word, input logic [WordIdxW-1:0] base);
    return word_addr(row[4:2], word, base);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    bank_we      = '0;
    bank_waddr   = '0;
    bank_wdata   = '0;
    bank_re      = '0;
    bank_raddr   = '0;
    bank_writers = '0;
    bank_readers = '0;
    for (int b = 0; b < Banks; b++) begin
      // Writes
      for (int j = 0; j < LumaSegWords; j++) begin
        if (luma_valid_i && luma_bank(ly_wr_row[j], ly_wr_word[j]) == 5'(b)) begin
          bank_we[b] = 1'b1;
          bank_waddr[b] |= luma_word_addr(ly_wr_row[j], ly_wr_word[j], base_q);
          bank_wdata[b] |= ly_wr_data[j];
          bank_writers[b] += 3'd1;
        end
      end
      for (int j = 0; j < ChromaSegWords; j++) begin
        if (chroma_valid_i && chroma_bank(lc_wr_row[j], lc_wr_word[j]) == 5'(b)) begin
          bank_we[b] = 1'b1;
          bank_waddr[b] |= chroma_word_addr(lc_wr_row[j], lc_wr_word[j], base_q);
          bank_wdata[b] |= lc_wr_data[j];
          bank_writers[b] += 3'd1;
        end
      end
      for (int h = 0; h < 2; h++) begin
        if (rec_valid_i && (rec_chroma_i ? chroma_bank(
                rec_row, rec_word[h]
            ) : luma_bank(
                rec_row, rec_word[h]
            )) == 5'(b)) begin
          bank_we[b] = 1'b1;
          bank_waddr[b] |= rec_chroma_i ? chroma_word_addr(
              rec_row, rec_word[h], base_q
          ) : luma_word_addr(
              rec_row, rec_word[h], base_q
          );
          bank_wdata[b] |= rec_data[h];
          bank_writers[b] += 3'd1;
        end
      end
      for (int w = 0; w < LumaLineWords; w++) begin
        if (line_valid_i && ll_word[w] < WordIdxW'(RowWords) && luma_bank(
                ll_row[w], ll_word[w]
            ) == 5'(b)) begin
          bank_we[b] = 1'b1;
          bank_waddr[b] |= luma_word_addr(ll_row[w], ll_word[w], base_q);
          bank_wdata[b] |= ll_data[w];
          bank_writers[b] += 3'd1;
        end
      end
      for (int w = 0; w < ChromaLineWords; w++) begin
        if (line_valid_i && cl_word[w] < WordIdxW'(RowWords) && chroma_bank(
                cl_row[w], cl_word[w]
            ) == 5'(b)) begin
          bank_we[b] = 1'b1;
          bank_waddr[b] |= chroma_word_addr(cl_row[w], cl_word[w], base_q);
          bank_wdata[b] |= cl_data[w];
          bank_writers[b] += 3'd1;
        end
      end

      // Reads
      for (int j = 0; j < LumaSegWords; j++) begin
        if (seg_rd_i && luma_bank(ly_rd_row[j], ly_rd_word[j]) == 5'(b)) begin
          bank_re[b] = 1'b1;
          bank_raddr[b] |= luma_word_addr(ly_rd_row[j], ly_rd_word[j], base_q);
          bank_readers[b] += 3'd1;
        end
      end
      for (int j = 0; j < ChromaSegWords; j++) begin
        if (seg_rd_i && chroma_bank(lc_rd_row[j], lc_rd_word[j]) == 5'(b)) begin
          bank_re[b] = 1'b1;
          bank_raddr[b] |= chroma_word_addr(lc_rd_row[j], lc_rd_word[j], base_q);
          bank_readers[b] += 3'd1;
        end
      end
      for (int h = 0; h < 2; h++) begin
        if (row_rd_i && (row_chroma_i ? chroma_bank(
                row_rd_row_i, pair_word[h]
            ) : luma_bank(
                row_rd_row_i, pair_word[h]
            )) == 5'(b)) begin
          bank_re[b] = 1'b1;
          bank_raddr[b] |= row_chroma_i ? chroma_word_addr(
              row_rd_row_i, pair_word[h], base_q
          ) : luma_word_addr(
              row_rd_row_i, pair_word[h], base_q
          );
          bank_readers[b] += 3'd1;
        end
      end
      for (int l = 0; l < LumaLines; l++) begin
        for (int h = 0; h < 2; h++) begin
          logic [WordIdxW-1:0] word;
          word = WordIdxW'({line_sel_base, 1'b0}) + WordIdxW'(1 + h);
          if (line_rd_i && word < WordIdxW'(RowWords) && luma_bank(
                  6'(LumaSpan - LumaLines + l), word
              ) == 5'(b)) begin
            bank_re[b] = 1'b1;
            bank_raddr[b] |= luma_word_addr(6'(LumaSpan - LumaLines + l), word, base_q);
            bank_readers[b] += 3'd1;
          end
        end
      end
      for (int l = 0; l < ChromaLines; l++) begin
        for (int h = 0; h < 2; h++) begin
          logic [WordIdxW-1:0] word;
          word = WordIdxW'({line_sel_base, 1'b0}) + WordIdxW'(1 + h);
          if (line_rd_i && word < WordIdxW'(RowWords) && chroma_bank(
                  6'(ChromaSpan - ChromaLines + l), word
              ) == 5'(b)) begin
            bank_re[b] = 1'b1;
            bank_raddr[b] |= chroma_word_addr(6'(ChromaSpan - ChromaLines + l), word, base_q);
            bank_readers[b] += 3'd1;
          end
        end
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    alr_ram_1r1w #(
        .Width($bits(store_word_t)),
        .Depth(StoreDepth)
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
  logic                            luma_horizontal_q;
  logic                            chroma_horizontal_q;
  logic                            chroma_cr_q;
  logic [   LumaSegWords-1:0][4:0] ly_bank_q;
  logic [ ChromaSegWords-1:0][4:0] lc_bank_q;
  logic [                1:0][4:0] row_bank_q;
  logic [  LumaLineWords-1:0][4:0] ll_bank_q;
  logic [ChromaLineWords-1:0][4:0] cl_bank_q;
  logic                            line_last_q;

  always_ff @(posedge clk_i) begin
    luma_horizontal_q   <= luma_op_i.horizontal;
    chroma_horizontal_q <= chroma_op_i.horizontal;
    chroma_cr_q         <= chroma_op_i.comp_cr;
    line_last_q         <= (line_sel_i == 3'(WordsPerCtu - 1));
    for (int j = 0; j < LumaSegWords; j++) begin
      ly_bank_q[j] <= luma_bank(ly_rd_row[j], ly_rd_word[j]);
    end
    for (int j = 0; j < ChromaSegWords; j++) begin
      lc_bank_q[j] <= chroma_bank(lc_rd_row[j], lc_rd_word[j]);
    end
    for (int h = 0; h < 2; h++) begin
      row_bank_q[h] <= row_chroma_i ? chroma_bank(row_rd_row_i, pair_word[h]) :
          luma_bank(row_rd_row_i, pair_word[h]);
    end
    for (int l = 0; l < LumaLines; l++) begin
      for (int h = 0; h < 2; h++) begin
        ll_bank_q[2*l+h] <= luma_bank(6'(LumaSpan - LumaLines + l),
                                      WordIdxW'({line_sel_i, 1'b0}) + WordIdxW'(1 + h));
      end
    end
    for (int l = 0; l < ChromaLines; l++) begin
      for (int h = 0; h < 2; h++) begin
        cl_bank_q[2*l+h] <= chroma_bank(6'(ChromaSpan - ChromaLines + l),
                                        WordIdxW'({line_sel_i, 1'b0}) + WordIdxW'(1 + h));
      end
    end
  end

  // Bank numbers are five bits wide, so the read data is padded to 32 banks
  store_word_t [31:0] read_data;

  assign read_data = {{(32 - Banks) {store_word_t'(0)}}, bank_rdata};

  always_comb begin
    luma_blk_o    = '0;
    chroma_blk_o  = '0;
    row_rd_data_o = '0;
    line_luma_o   = '0;
    line_chroma_o = '0;
    for (int j = 0; j < LumaSegWords; j++) begin
      for (int i = 0; i < 4; i++) begin
        if (luma_horizontal_q) begin
          luma_blk_o[i][j] = read_data[ly_bank_q[j]][i];
        end else begin
          luma_blk_o[j/2][4*(j%2)+i] = read_data[ly_bank_q[j]][i];
        end
      end
    end
    for (int j = 0; j < ChromaSegWords; j++) begin
      for (int s = 0; s < 2; s++) begin
        pix_t value;
        value = read_data[lc_bank_q[j]][2*int'(chroma_cr_q)+s];
        if (chroma_horizontal_q) begin
          chroma_blk_o[s][j] = value;
        end else begin
          chroma_blk_o[j/2][2*(j%2)+s] = value;
        end
      end
    end
    for (int h = 0; h < 2; h++) begin
      for (int i = 0; i < 4; i++) begin
        row_rd_data_o[4*h+i] = read_data[row_bank_q[h]][i];
      end
    end
    for (int l = 0; l < LumaLines; l++) begin
      for (int h = 0; h < 2; h++) begin
        for (int i = 0; i < 4; i++) begin
          if (!(line_last_q && h == 1)) begin
            line_luma_o[l][4*h+i] = read_data[ll_bank_q[2*l+h]][i];
          end
        end
      end
    end
    for (int l = 0; l < ChromaLines; l++) begin
      for (int h = 0; h < 2; h++) begin
        for (int i = 0; i < 4; i++) begin
          if (!(line_last_q && h == 1)) begin
            line_chroma_o[i/2][l][2*h+i%2] = read_data[cl_bank_q[2*l+h]][i];
          end
        end
      end
    end
  end

  // Carry the other component's samples beside the chroma filter
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < ChromaSegWords; j++) begin
      for (int s = 0; s < 2; s++) begin
        other_q[0][j][s] <= read_data[lc_bank_q[j]][2*int'(!chroma_cr_q)+s];
      end
    end
    for (int d = 1; d < ChromaDelay; d++) begin
      other_q[d] <= other_q[d-1];
    end
  end

  // The QpY and SAO fields of a line-buffer word are used elsewhere
  logic unused_fields;
  assign unused_fields = ^{line_word_i.qp_left, line_word_i.qp_right, line_word_i.sao,
                           luma_op_i.comp_cr, luma_out_op_i.comp_cr, chroma_op_i.edge_idx[1],
                           chroma_out_op_i.edge_idx[1]};

  // The load and the filters never write in the same cycle
  `ALR_ASSERT(work_load_or_filter,
              !((load_start_i || rec_valid_i || line_valid_i) && (luma_valid_i || chroma_valid_i)))
  `ALR_ASSERT(work_base_even, base_q[0] == 1'b0 && base_q < WordIdxW'(RowWords))
  `ALR_ASSERT(work_row_in_range,
              row_rd_i |-> row_rd_row_i < (row_chroma_i ? 6'(ChromaSpan) : 6'(LumaSpan)))

endmodule
