// Working store of the CTU in S2: its source, copied in when the slot starts,
// and its reconstruction, which holds each block's prediction until the
// inverse residual is added in place. Prediction and reconstruction arrive
// as engine beats and are scattered into rows; TU residual beats, SATD tiles
// and intra neighbours are gathered back out of the same arrays.
`include "alr_assert.svh"

module alr_md_store
  import alr_pkg::*;
  import alr_md_pkg::*;
  import alr_fme_pkg::blk8_t;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Source load at the start of the slot
    input  logic           load_start_i,
    input  logic     [1:0] src_bank_i,
    output logic           src_rd_valid_o,
    output src_rd_t        src_rd_o,
    input  logic           src_data_valid_i,
    input  pix_row_t       src_data_i,
    output logic           load_done_o,
    output logic     [5:0] luma_rows_o,

    // CTU facts for neighbour availability
    input logic [PicDimW-1:0]                     pic_x_i,
    input logic [PicDimW-1:0]                     pic_y_i,
    input logic [PicDimW-1:0]                     width_i,
    input logic [PicDimW-1:0]                     height_i,
    input logic                                   left_avail_i,
    input logic                                   above_avail_i,
    input logic [        3:0]                     bit_depth_i,
    input logic [       64:0][PixW-1:0]           above_y_i,
    input logic [        1:0][    32:0][PixW-1:0] above_c_i,

    // Beat writes: prediction, or residual added to the stored prediction
    input logic             wr_valid_i,
    input logic             wr_add_i,
    input blk_place_t       wr_place_i,
    input logic       [4:0] wr_beat_i,
    input coef_beat_t       wr_data_i,

    // TU beat gather, addressed a cycle ahead
    input  blk_place_t       tu_next_place_i,
    input  logic       [4:0] tu_next_beat_i,
    input  blk_place_t       tu_place_i,
    input  logic       [4:0] tu_beat_i,
    output pred_beat_t       tu_src_o,
    output pred_beat_t       tu_pred_o,

    // SATD tile gather, luma
    input  logic  [4:0] sd_x_i,
    input  logic  [4:0] sd_y_i,
    input  logic        sd_4x4_i,
    output blk8_t       sd_src_o,

    // Intra neighbours of a TU, registered
    input  comp_e                             nb_comp_i,
    input  logic  [            4:0]           nb_x_i,
    input  logic  [            4:0]           nb_y_i,
    input  logic  [            2:0]           nb_log2_i,
    output logic  [IntraNbrLen-1:0]           nb_avail_o,
    output logic  [IntraNbrLen-1:0][PixW-1:0] nb_pix_o,

    // Row read of the reconstruction
    input  logic     [5:0] row_idx_i,
    output pix_row_t       row_o
);

  typedef logic [StoreRows-1:0][CtuSize-1:0][PixW-1:0] store_t;

  // Row banks of the reconstruction: the rows with the same row mod 4
  localparam int unsigned RowBanks = 4;
  localparam int unsigned BankRowW = $clog2(StoreRows / RowBanks);
  localparam int unsigned ColGroupW = $clog2(CtuSize / 4);
  localparam int unsigned Residues = 16;

  store_t rec_q;
  store_t rec_view;
  logic [LumaRows-1:0][CtuSize-1:0][PixW-1:0] luma_q;
  logic [63:0][PixW-1:0] left_q;

  // Row of bank m among the four rows from first on
  function automatic logic [BankRowW-1:0] bank_row(input logic [5:0] first, input logic [1:0] m);
    return BankRowW'((first + 6'(2'(m - first[1:0]))) >> 2);
  endfunction

  function automatic logic [5:0] row_base(input comp_e comp);
    unique case (comp)
      CompCb:  return 6'd32;
      CompCr:  return 6'd48;
      default: return 6'd0;
    endcase
  endfunction

  // Source bank of a sample pair, and the pair a bank holds in a row
  localparam int unsigned PairBanks = CtuSize / 2;
  localparam int unsigned SrcPair = 2;
  localparam int unsigned SrcAddrW = $clog2(StoreRows);

  function automatic logic [3:0] src_bank(input logic [2:0] row, input logic [3:0] pair);
    return {2'(pair[3:2] + {row[0], row[1]}), pair[1:0] ^ {row[2], 1'b0}};
  endfunction

  function automatic logic [3:0] src_pair(input logic [2:0] row, input logic [3:0] bank);
    return {2'(bank[3:2] - {row[0], row[1]}), bank[1:0] ^ {row[2], 1'b0}};
  endfunction

  // Source load, one row a cycle
  logic       loading_q;
  logic [6:0] req_count_q;
  logic [6:0] ret_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loading_q   <= 1'b0;
      req_count_q <= '0;
      ret_count_q <= '0;
    end else if (clear_i) begin
      loading_q   <= 1'b0;
      req_count_q <= '0;
      ret_count_q <= '0;
    end else if (load_start_i) begin
      loading_q   <= 1'b1;
      req_count_q <= '0;
      ret_count_q <= '0;
    end else begin
      if (src_rd_valid_o) begin
        req_count_q <= req_count_q + 7'd1;
      end
      if (src_data_valid_i && loading_q) begin
        ret_count_q <= ret_count_q + 7'd1;
        if (ret_count_q == 7'(StoreRows - 1)) begin
          loading_q <= 1'b0;
        end
      end
    end
  end

  assign src_rd_valid_o = loading_q && (req_count_q < 7'(StoreRows));
  assign src_rd_o.bank = src_bank_i;
  assign src_rd_o.comp = (req_count_q < 7'd32) ? CompY : (req_count_q < 7'd48) ? CompCb : CompCr;
  assign src_rd_o.row = req_count_q[4:0] & ((req_count_q < 7'd32) ? 5'h1f : 5'h0f);
  assign load_done_o = !loading_q;
  assign luma_rows_o = (!loading_q || ret_count_q >= 7'd32) ? 6'd32 : 6'(ret_count_q);

  // Source banks for the transform passes. Bank b holds one sample pair of
  // every row, and the pairs of a row are rotated across the banks by the
  // row's low bits, so every TU beat and every loaded row meets each bank once.
  logic                                         src_wr;
  logic [PairBanks-1:0]                         src_rd;
  logic [PairBanks-1:0][SrcAddrW-1:0]           src_addr;
  logic [PairBanks-1:0][ SrcPair-1:0][PixW-1:0] src_wdata;
  logic [PairBanks-1:0][ SrcPair-1:0][PixW-1:0] src_rdata;

  assign src_wr = src_data_valid_i && loading_q;

  logic [5:0] next_row0;

  assign next_row0 = row_base(
      tu_next_place_i.comp
  ) + 6'(tu_next_place_i.y) + 6'(tu_next_beat_i * 5'(6'd32 >> tu_next_place_i.log2_w));

  always_comb begin
    logic [2:0] next_log2;
    logic [3:0] pair_lo;
    logic [4:0] pairs;
    logic [2:0] rows;
    logic [5:0] row;
    logic [3:0] pair;
    next_log2 = tu_next_place_i.log2_w;
    pair_lo = 4'(tu_next_place_i.x >> 1);
    pairs = 5'((6'd1 << next_log2) >> 1);
    rows = (next_log2 >= 3'd5) ? 3'd1 : (next_log2 == 3'd4) ? 3'd2 : 3'd4;
    row = '0;
    pair = '0;
    for (int b = 0; b < PairBanks; b++) begin
      src_rd[b] = 1'b0;
      src_addr[b] = '0;
      src_wdata[b] = '0;
      if (src_wr) begin
        src_addr[b]  = ret_count_q[5:0];
        src_wdata[b] = src_data_i[2*src_pair(ret_count_q[2:0], 4'(b))+:SrcPair];
      end else begin
        for (int k = 0; k < 4; k++) begin
          row  = next_row0 + 6'(k);
          pair = src_pair(row[2:0], 4'(b));
          if (3'(k) < rows && 5'(4'(pair - pair_lo)) < pairs) begin
            src_rd[b]   = 1'b1;
            src_addr[b] = row;
          end
        end
      end
    end
  end

  for (genvar b = 0; b < PairBanks; b++) begin : g_src
    alr_ram_sp #(
        .Width(SrcPair * PixW),
        .Depth(StoreRows)
    ) u_src (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (src_wr || src_rd[b]),
        .we_i   (src_wr),
        .addr_i (src_addr[b]),
        .wdata_i(src_wdata[b]),
        .rdata_o(src_rdata[b])
    );
  end

  // Luma copy for the SATD tiles of the intra candidates
  always_ff @(posedge clk_i) begin
    if (src_wr && ret_count_q < 7'(LumaRows)) begin
      luma_q[ret_count_q[4:0]] <= src_data_i;
    end
  end

  // Left column of the previous CTU, taken before the new CTU writes
  always_ff @(posedge clk_i) begin
    if (load_start_i) begin
      for (int r = 0; r < StoreRows; r++) begin
        left_q[r] <= (r < LumaRows) ? rec_view[r][CtuSize-1] : rec_view[r][ChromaRows-1];
      end
    end
  end

  // Beat scatter. A beat is rotated by its first row, so that store sample
  // (r, c) always takes lane ((r mod rows per beat) << log2 w) + (c mod w),
  // one lane per width. A residual beat adds its stored prediction lane by
  // lane, and gathers it, one row from each row bank as the TU gather does,
  // straight into the rotated order, so the rotation's selects are worked
  // out beside the prediction read and not after the add.
  logic [4:0] wr_rows_per_beat;
  logic [5:0] wr_row0;
  logic [5:0] wr_base;
  logic [5:0] wr_first;
  logic [5:0] wr_end;
  logic [PixW:0] max_value;
  logic [RowBanks-1:0][CtuSize-1:0][PixW-1:0] wr_bank_pix;
  pix_row_t wr_rotated;
  logic [4:0] wr_turn;
  logic [StoreRows-1:0] wr_row_en;
  logic [CtuSize-1:0] wr_col_en;

  assign wr_rows_per_beat = 5'(6'd32 >> wr_place_i.log2_w);
  assign wr_row0 = 6'(wr_place_i.y) + 6'(wr_beat_i * wr_rows_per_beat);
  assign wr_base = row_base(wr_place_i.comp);
  assign wr_first = wr_base + wr_row0;
  assign wr_end = 6'(wr_place_i.y) + wr_place_i.h;
  assign max_value = (PixW + 1)'((1 << bit_depth_i) - 1);
  assign wr_turn = 5'(wr_row0 << wr_place_i.log2_w);

  always_comb begin
    for (int m = 0; m < RowBanks; m++) begin
      for (int c = 0; c < CtuSize; c++) begin
        wr_bank_pix[m][c] = rec_view[{bank_row(wr_first, 2'(m)), 2'(m)}][c];
      end
    end
    // Rotated lane j takes beat lane j - turn. The turn of an added beat is
    // a multiple of 4, so its column is still j mod 4.
    for (int j = 0; j < CtuSize; j++) begin
      logic [4:0] lane;
      logic [1:0] bank;
      logic [ColGroupW-1:0] group;
      logic signed [CoefW:0] sum;
      lane = 5'(j) - wr_turn;
      bank = wr_first[1:0] + 2'(lane >> wr_place_i.log2_w);
      group = ColGroupW'((wr_place_i.x + (lane & 5'((1 << wr_place_i.log2_w) - 1))) >> 2);
      sum = $signed({1'b0, 6'd0, wr_bank_pix[bank][{group, 2'(j)}]}) +
          $signed({wr_data_i[lane][CoefW-1], wr_data_i[lane]});
      if (!wr_add_i) begin
        wr_rotated[j] = wr_data_i[lane][PixW-1:0];
      end else if (sum < 0) begin
        wr_rotated[j] = '0;
      end else if (sum > $signed({6'd0, max_value})) begin
        wr_rotated[j] = max_value[PixW-1:0];
      end else begin
        wr_rotated[j] = sum[PixW-1:0];
      end
    end
    for (int r = 0; r < StoreRows; r++) begin
      logic [5:0] row;
      row = 6'(r) - wr_base;
      wr_row_en[r] = (6'(r) >= wr_base) && (row < ((wr_base == 6'd0) ? 6'd32 : 6'd16)) &&
          (row >= wr_row0) && ({1'b0, row} < {1'b0, wr_row0} + 7'(wr_rows_per_beat)) &&
          (row < wr_end);
    end
    for (int c = 0; c < CtuSize; c++) begin
      wr_col_en[c] = (5'(c) >= wr_place_i.x) &&
          (6'(c) < 6'(wr_place_i.x) + (6'd1 << wr_place_i.log2_w));
    end
  end

  // Pending beat. A beat is registered whole and written into the array in
  // the next cycle, so the write enables and the lane choice of every sample
  // start at registers. Until then every reader sees the array through the
  // pending beat (rec_view), which holds exactly what the array would hold
  // had the beat been written in its own cycle.
  logic [StoreRows-1:0] pend_rows_q;
  logic [CtuSize-1:0] pend_cols_q;
  pix_row_t pend_beat_q;
  logic [Residues-1:0][CtuSize-1:0][PixW-1:0] pend_pix;

  // The lane choice goes to every sample of the array, so each residue of
  // the row mod 16 keeps its own copy of the width, which must not be merged
  (* keep *) logic [Residues-1:0][2:0] pend_log2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_rows_q <= '0;
    end else begin
      pend_rows_q <= wr_valid_i ? wr_row_en : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      pend_cols_q <= wr_col_en;
      pend_beat_q <= wr_rotated;
      for (int q = 0; q < Residues; q++) begin
        pend_log2_q[q] <= wr_place_i.log2_w;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < Residues; q++) begin
      for (int c = 0; c < CtuSize; c++) begin
        case (pend_log2_q[q])
          3'd1: pend_pix[q][c] = pend_beat_q[{4'(q), c[0]}];
          3'd2: pend_pix[q][c] = pend_beat_q[{3'(q), c[1:0]}];
          3'd3: pend_pix[q][c] = pend_beat_q[{2'(q), c[2:0]}];
          3'd4: pend_pix[q][c] = pend_beat_q[{1'(q), c[3:0]}];
          default: pend_pix[q][c] = pend_beat_q[c];
        endcase
      end
    end
    for (int r = 0; r < StoreRows; r++) begin
      for (int c = 0; c < CtuSize; c++) begin
        rec_view[r][c] = (pend_rows_q[r] && pend_cols_q[c]) ? pend_pix[r%Residues][c] : rec_q[r][c];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < StoreRows; r++) begin
      for (int c = 0; c < CtuSize; c++) begin
        if (pend_rows_q[r] && pend_cols_q[c]) begin
          rec_q[r][c] <= pend_pix[r%Residues][c];
        end
      end
    end
  end

  // TU beat gather. The four rows of a beat fall into four row banks (row
  // mod 4), and every lane's column is its own index mod 4 plus a multiple of
  // four, because TUs are at least 4x4 and aligned. Each column first picks
  // one row of every bank, then each lane picks its bank and column. Bank
  // rows, lane selects and source banks are worked out from the generator's
  // next beat and registered, so the residual path starts at the selects.
  logic [RowBanks-1:0][BankRowW-1:0] next_bank_row;

  always_comb begin
    for (int m = 0; m < RowBanks; m++) begin
      next_bank_row[m] = bank_row(next_row0, 2'(m));
    end
  end

  // Every column keeps its own copy of the bank rows. One shared copy fanned
  // out to the read muxes of the whole array, through a buffer tree that cost
  // the layout over a nanosecond, so the copies must not be merged.
  (* keep *) logic [CtuSize-1:0][RowBanks-1:0][BankRowW-1:0] tu_bank_row_q;
  logic [CtuSize-1:0][1:0] tu_row_bank_q;
  logic [CtuSize-1:0][ColGroupW-1:0] tu_col_group_q;
  logic [CtuSize-1:0][3:0] tu_bank_q;
  logic [CtuSize-1:0] tu_lane_q;
  logic [RowBanks-1:0][CtuSize-1:0][PixW-1:0] tu_bank_pix;

  always_ff @(posedge clk_i) begin
    logic [2:0] tu_log2;
    logic [1:0] k;
    logic [3:0] pair;
    logic [2:0] row;
    tu_log2 = tu_next_place_i.log2_w;
    for (int c = 0; c < CtuSize; c++) begin
      tu_bank_row_q[c] <= next_bank_row;
    end
    for (int i = 0; i < CtuSize; i++) begin
      k = 2'(i >> tu_log2);
      pair = 4'((tu_next_place_i.x + 5'(i & ((1 << tu_log2) - 1))) >> 1);
      row = next_row0[2:0] + 3'(k);
      tu_row_bank_q[i] <= row[1:0];
      tu_col_group_q[i] <= pair[3:1];
      tu_bank_q[i] <= src_bank(row, pair);
      tu_lane_q[i] <= !(tu_log2 == 3'd2 && i >= 16);
    end
  end

  always_comb begin
    for (int m = 0; m < RowBanks; m++) begin
      for (int c = 0; c < CtuSize; c++) begin
        tu_bank_pix[m][c] = rec_view[{tu_bank_row_q[c][m], 2'(m)}][c];
      end
    end
    tu_src_o  = '0;
    tu_pred_o = '0;
    for (int i = 0; i < CtuSize; i++) begin
      if (tu_lane_q[i]) begin
        tu_src_o[i]  = src_rdata[tu_bank_q[i]][i%SrcPair];
        tu_pred_o[i] = tu_bank_pix[tu_row_bank_q[i]][{tu_col_group_q[i], 2'(i)}];
      end
    end
  end

  // SATD tile gather. Tiles are aligned to their size, so each tile row
  // picks one of eight luma rows and each lane one of eight columns.
  logic [7:0][CtuSize-1:0][PixW-1:0] sd_rows;

  always_comb begin
    sd_src_o = '0;
    for (int r = 0; r < 8; r++) begin
      sd_rows[r] = luma_q[{sd_y_i[4:2]|3'(r>>2), 2'(r)}];
      for (int c = 0; c < 8; c++) begin
        if (!sd_4x4_i || (r < 4 && c < 4)) begin
          sd_src_o[r*8+c] = sd_rows[r][{sd_x_i[4:2]|3'(c>>2), 2'(c)}];
        end
      end
    end
  end

  // Intra neighbours with z-scan availability
  function automatic logic coded(input logic signed [7:0] lx, input logic signed [7:0] ly,
                                 input logic [5:0] cur_z);
    logic in_pic;
    logic [PicDimW:0] px;
    logic [PicDimW:0] py;
    px = (PicDimW + 1)'($signed({1'b0, pic_x_i}) + lx);
    py = (PicDimW + 1)'($signed({1'b0, pic_y_i}) + ly);
    // A chroma neighbour sits two luma samples out
    in_pic = (lx >= -8'sd2) && (ly >= -8'sd2) && !px[PicDimW] && !py[PicDimW] &&
        (px[PicDimW-1:0] < width_i) && (py[PicDimW-1:0] < height_i);
    if (!in_pic || ly >= 8'sd32) begin
      return 1'b0;
    end else if (ly < 0) begin
      return above_avail_i && (lx >= 0 || left_avail_i);
    end else if (lx < 0) begin
      return left_avail_i;
    end else if (lx >= 8'sd32) begin
      return 1'b0;
    end
    return zaddr(lx[4:2], ly[4:2]) < cur_z;
  endfunction

  logic [IntraNbrLen-1:0]           nb_avail_d;
  logic [IntraNbrLen-1:0][PixW-1:0] nb_pix_d;

  always_comb begin
    logic                           chroma;
    logic [          5:0]           width_c;
    logic [          6:0]           span;
    logic [          5:0]           base;
    logic [          5:0]           cur_z;
    logic [  CtuSize-1:0][PixW-1:0] above_row;
    logic [  CtuSize-1:0][PixW-1:0] left_col;
    logic [StoreRows-1:0][PixW-1:0] rec_col;
    logic [     PixW-1:0]           corner;
    logic [         64:0][PixW-1:0] line;

    chroma = (nb_comp_i != CompY);
    width_c = chroma ? 6'd16 : 6'd32;
    span = 7'd2 << nb_log2_i;
    base = row_base(nb_comp_i);
    cur_z = chroma ? zaddr(nb_x_i[3:1], nb_y_i[3:1]) : zaddr(nb_x_i[4:2], nb_y_i[4:2]);
    line = above_y_i;
    if (chroma) begin
      line = '0;
      line[32:0] = above_c_i[nb_comp_i==CompCr];
    end

    // The column left of the block is taken from every row first, and each
    // neighbour then picks its row among the three components
    above_row = rec_view[base+6'(nb_y_i)-6'd1];
    for (int r = 0; r < StoreRows; r++) begin
      rec_col[r] = rec_view[r][5'(nb_x_i-5'd1)];
    end
    for (int r = 0; r < CtuSize; r++) begin
      left_col[r] = rec_col[6'(base+6'(r))];
    end
    if (nb_y_i == '0) begin
      corner = line[nb_x_i];
    end else if (nb_x_i == '0) begin
      corner = left_q[base+6'(nb_y_i)-6'd1];
    end else begin
      corner = above_row[5'(nb_x_i-5'd1)];
    end

    nb_avail_d = '0;
    nb_pix_d = '0;
    nb_pix_d[64] = corner;
    nb_avail_d[64] = coded(
      chroma ? 8'($signed(
          {2'b0, nb_x_i, 1'b0}
      ) - 2) : 8'($signed(
          {3'b0, nb_x_i}
      ) - 1),
      chroma ? 8'($signed(
          {2'b0, nb_y_i, 1'b0}
      ) - 2) : 8'($signed(
          {3'b0, nb_y_i}
      ) - 1),
      cur_z
    );
    for (int i = 0; i < 64; i++) begin
      logic signed [7:0] lx;
      logic signed [7:0] ly;
      lx = '0;
      ly = '0;
      if (7'(i) < span) begin
        // Top row p[i][-1]
        if (nb_y_i == '0) begin
          nb_pix_d[65+i] = (7'(nb_x_i) + 7'(i) < 7'd64) ? line[7'(nb_x_i)+7'(i)+7'd1] : '0;
        end else if (7'(nb_x_i) + 7'(i) < 7'(width_c)) begin
          nb_pix_d[65+i] = above_row[5'(7'(nb_x_i)+7'(i))];
        end
        lx = chroma ? 8'(2 * (32'(nb_x_i) + 32'(i))) : 8'(32'(nb_x_i) + 32'(i));
        ly = chroma ? 8'(2 * 32'(nb_y_i) - 2) : 8'(32'(nb_y_i) - 1);
        nb_avail_d[65+i] = coded(lx, ly, cur_z);

        // Left column p[-1][i]
        if (nb_x_i == '0) begin
          nb_pix_d[63-i] = (7'(nb_y_i) + 7'(i) < 7'(width_c)) ? left_q[base+6'(nb_y_i)+6'(i)] : '0;
        end else if (7'(nb_y_i) + 7'(i) < 7'(width_c)) begin
          nb_pix_d[63-i] = left_col[5'(7'(nb_y_i)+7'(i))];
        end
        lx = chroma ? 8'(2 * 32'(nb_x_i) - 2) : 8'(32'(nb_x_i) - 1);
        ly = chroma ? 8'(2 * (32'(nb_y_i) + 32'(i))) : 8'(32'(nb_y_i) + 32'(i));
        nb_avail_d[63-i] = coded(lx, ly, cur_z);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    nb_avail_o <= nb_avail_d;
    nb_pix_o   <= nb_pix_d;
  end

  assign row_o = rec_view[row_idx_i];

  // Heights of TU beats and the low bits of aligned tiles are implied
  logic unused_inputs;
  assign unused_inputs = ^{tu_place_i.h, tu_next_place_i.h, sd_x_i[1:0], sd_y_i[1:0]};

  `ALR_ASSERT(store_load_no_overrun, src_data_valid_i |-> loading_q)
  `ALR_ASSERT(
      store_tu_beat_ahead,
      rst_ni && !$isunknown(tu_place_i)
      |-> tu_col_group_q[0] == tu_place_i.x[4:2] && {tu_bank_row_q[0][tu_row_bank_q[0]], tu_row_bank_q[0]} == row_base(
      tu_place_i.comp) + 6'(tu_place_i.y) + 6'(tu_beat_i * 5'(6'd32 >> tu_place_i.log2_w)))
  // Lane i reads a column that is i mod 4
  `ALR_ASSERT(
      store_tu_aligned,
      rst_ni && tu_place_i.log2_w != '0 |-> tu_place_i.log2_w >= 3'd2 && tu_place_i.x[1:0] == '0)
  // A residual beat reads column i mod 4 in lane i, as the TU gather does
  `ALR_ASSERT(store_add_aligned,
              wr_valid_i && wr_add_i |-> wr_place_i.x[1:0] == '0 && wr_turn[1:0] == '0)
  // A residual beat reads at most four rows of the prediction
  `ALR_ASSERT(
      store_add_rows,
      wr_valid_i && wr_add_i |-> wr_place_i.log2_w >= 3'd3 || (wr_place_i.log2_w == 3'd2 && wr_place_i.h <= 6'd4))
  `ALR_ASSERT(store_wr_width, wr_valid_i |-> wr_place_i.log2_w inside {[3'd1 : 3'd5]})
  `ALR_ASSERT(store_wr_chroma_range,
              wr_valid_i && wr_place_i.comp != CompY |-> (6'(wr_place_i.x) < 6'd16))
  `ALR_ASSERT_KNOWN(store_wr_valid_known, wr_valid_i)

endmodule
