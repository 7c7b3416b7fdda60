// Source CTU banks. Each of the four banks is kept in two single-port copies
// that are written together in S0: copy 0 serves the S1 broadcast, alr_md and
// alr_lf, copy 1 serves alr_fme. A bank belongs to one stage at a time, so the
// only readers that share a bank are alr_md and alr_fme, which have their own
// copies.
`include "alr_assert.svh"

module alr_fetch_src
  import alr_pkg::*;
  import alr_fetch_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     clear_i,
    input logic       [PicDimW-1:0] width_i,
    input logic       [PicDimW-1:0] height_i,
    input logic                     slot_start_i,
    input ctu_token_t               token_s1_i,

    // Fill in S0
    input logic                wr_valid_i,
    input logic [         1:0] wr_bank_i,
    input logic [SrcAddrW-1:0] wr_addr_i,
    input logic [SrcWordW-1:0] wr_data_i,
    input logic                above_valid_i,
    input logic [         1:0] above_bank_i,
    input logic [         3:0] above_group_i,
    input logic [   WordW-1:0] above_data_i,

    // Readers
    output logic     src_s1_valid_o,
    output src_row_t src_s1_o,
    input  logic     src_md_rd_valid_i,
    input  src_rd_t  src_md_rd_i,
    output logic     src_md_data_valid_o,
    output pix_row_t src_md_data_o,
    input  logic     src_fme_rd_valid_i,
    input  src_rd_t  src_fme_rd_i,
    output logic     src_fme_data_valid_o,
    output pix_row_t src_fme_data_o,
    input  logic     src_lf_rd_valid_i,
    input  src_rd_t  src_lf_rd_i,
    output logic     src_lf_data_valid_o,
    output pix_row_t src_lf_data_o
);

  localparam int unsigned Records = 1 + CtuSize + CtuSize;
  localparam int unsigned RecordW = $clog2(Records + 1);
  localparam int unsigned AboveSamples = AboveGroups * GroupSamples;

  function automatic logic [SrcAddrW-1:0] row_addr(input comp_e comp, input logic [4:0] row);
    case (comp)
      CompCb:  return SrcAddrW'(SrcCbBase) + SrcAddrW'(row[3:0]);
      CompCr:  return SrcAddrW'(SrcCrBase) + SrcAddrW'(row[3:0]);
      default: return SrcAddrW'(row);
    endcase
  endfunction

  // Above lines, one per bank
  logic [SrcBanks-1:0][AboveSamples-1:0][PixW-1:0] above_q;

  always_ff @(posedge clk_i) begin
    if (above_valid_i) begin
      above_q[above_bank_i][above_group_i*GroupSamples+:GroupSamples] <= above_data_i;
    end
  end

  // Broadcast sequence
  logic               bc_active_q;
  logic [RecordW-1:0] bc_index_q;
  logic [        1:0] bc_bank_q;
  logic [CtuColW-1:0] bc_ctu_x_q;
  logic [CtuRowW-1:0] bc_ctu_y_q;
  logic               bc_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bc_active_q <= 1'b0;
      bc_index_q  <= '0;
      bc_bank_q   <= '0;
      bc_ctu_x_q  <= '0;
      bc_ctu_y_q  <= '0;
    end else if (clear_i) begin
      bc_active_q <= 1'b0;
      bc_index_q  <= '0;
    end else if (slot_start_i) begin
      bc_active_q <= token_s1_i.valid;
      bc_index_q  <= '0;
      bc_bank_q   <= token_s1_i.src_bank;
      bc_ctu_x_q  <= token_s1_i.ctu_x;
      bc_ctu_y_q  <= token_s1_i.ctu_y;
    end else if (bc_active_q) begin
      bc_index_q  <= bc_index_q + 1'b1;
      bc_active_q <= (bc_index_q != RecordW'(Records - 1));
    end
  end

  assign bc_read = bc_active_q && (bc_index_q != '0);

  // Port requests onto the bank copies
  logic [SrcBanks-1:0]               copy0_en;
  logic [SrcBanks-1:0]               copy0_we;
  logic [SrcBanks-1:0][SrcAddrW-1:0] copy0_addr;
  logic [SrcBanks-1:0]               copy1_en;
  logic [SrcBanks-1:0]               copy1_we;
  logic [SrcBanks-1:0][SrcAddrW-1:0] copy1_addr;
  logic [SrcBanks-1:0][SrcWordW-1:0] copy0_rdata;
  logic [SrcBanks-1:0][SrcWordW-1:0] copy1_rdata;
  logic [SrcBanks-1:0][         3:0] copy0_users;

  always_comb begin
    for (int b = 0; b < SrcBanks; b++) begin
      logic write_here;
      logic bc_here;
      logic md_here;
      logic lf_here;
      logic fme_here;
      write_here = wr_valid_i && (wr_bank_i == 2'(b));
      bc_here = bc_read && (bc_bank_q == 2'(b));
      md_here = src_md_rd_valid_i && (src_md_rd_i.bank == 2'(b));
      lf_here = src_lf_rd_valid_i && (src_lf_rd_i.bank == 2'(b));
      fme_here = src_fme_rd_valid_i && (src_fme_rd_i.bank == 2'(b));
      copy0_users[b] = {write_here, bc_here, md_here, lf_here};

      copy0_en[b] = write_here || bc_here || md_here || lf_here;
      copy0_we[b] = write_here;
      if (write_here) begin
        copy0_addr[b] = wr_addr_i;
      end else if (bc_here) begin
        copy0_addr[b] = SrcAddrW'(bc_index_q - 1'b1);
      end else if (md_here) begin
        copy0_addr[b] = row_addr(src_md_rd_i.comp, src_md_rd_i.row);
      end else begin
        copy0_addr[b] = row_addr(src_lf_rd_i.comp, src_lf_rd_i.row);
      end

      copy1_en[b]   = write_here || fme_here;
      copy1_we[b]   = write_here;
      copy1_addr[b] = write_here ? wr_addr_i : row_addr(src_fme_rd_i.comp, src_fme_rd_i.row);
    end
  end

  for (genvar b = 0; b < SrcBanks; b++) begin : g_bank
    // One spare address bit, because the wrapper's range check wraps at a power of two
    alr_ram_sp #(
        .Width(SrcWordW),
        .Depth(SrcDepth),
        .AddrW(SrcAddrW + 1)
    ) u_copy0 (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (copy0_en[b]),
        .we_i   (copy0_we[b]),
        .addr_i ({1'b0, copy0_addr[b]}),
        .wdata_i(wr_data_i),
        .rdata_o(copy0_rdata[b])
    );

    alr_ram_sp #(
        .Width(SrcWordW),
        .Depth(SrcDepth),
        .AddrW(SrcAddrW + 1)
    ) u_copy1 (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (copy1_en[b]),
        .we_i   (copy1_we[b]),
        .addr_i ({1'b0, copy1_addr[b]}),
        .wdata_i(wr_data_i),
        .rdata_o(copy1_rdata[b])
    );

    `ALR_ASSERT(copy0_one_user, $onehot0(copy0_users[b]))
    `ALR_ASSERT(
        copy1_one_user,
        !(wr_valid_i && (wr_bank_i == 2'(b)) && src_fme_rd_valid_i && (src_fme_rd_i.bank == 2'(b))))
  end

  // Random-access ports: bank data one cycle after the request, registered
  logic       md_valid_q;
  logic [1:0] md_bank_q;
  logic       fme_valid_q;
  logic [1:0] fme_bank_q;
  logic       lf_valid_q;
  logic [1:0] lf_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      md_valid_q           <= 1'b0;
      md_bank_q            <= '0;
      fme_valid_q          <= 1'b0;
      fme_bank_q           <= '0;
      lf_valid_q           <= 1'b0;
      lf_bank_q            <= '0;
      src_md_data_valid_o  <= 1'b0;
      src_md_data_o        <= '0;
      src_fme_data_valid_o <= 1'b0;
      src_fme_data_o       <= '0;
      src_lf_data_valid_o  <= 1'b0;
      src_lf_data_o        <= '0;
    end else begin
      md_valid_q           <= src_md_rd_valid_i && !clear_i;
      md_bank_q            <= src_md_rd_i.bank;
      fme_valid_q          <= src_fme_rd_valid_i && !clear_i;
      fme_bank_q           <= src_fme_rd_i.bank;
      lf_valid_q           <= src_lf_rd_valid_i && !clear_i;
      lf_bank_q            <= src_lf_rd_i.bank;
      src_md_data_valid_o  <= md_valid_q && !clear_i;
      src_fme_data_valid_o <= fme_valid_q && !clear_i;
      src_lf_data_valid_o  <= lf_valid_q && !clear_i;
      if (md_valid_q) begin
        src_md_data_o <= copy0_rdata[md_bank_q];
      end
      if (fme_valid_q) begin
        src_fme_data_o <= copy1_rdata[fme_bank_q];
      end
      if (lf_valid_q) begin
        src_lf_data_o <= copy0_rdata[lf_bank_q];
      end
    end
  end

  // Broadcast record with availability from the picture size
  logic                   bc_out_q;
  logic     [RecordW-1:0] bc_out_index_q;
  src_row_t               record;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bc_out_q       <= 1'b0;
      bc_out_index_q <= '0;
    end else begin
      bc_out_q       <= bc_active_q && !clear_i;
      bc_out_index_q <= bc_index_q;
    end
  end

  logic signed [PicDimW+1:0] ctu_left;
  logic        [PicDimW+1:0] ctu_top;
  logic        [PicDimW+1:0] chroma_left;
  logic        [PicDimW+1:0] chroma_top;

  assign ctu_left = (PicDimW + 2)'({bc_ctu_x_q, 5'd0});
  assign ctu_top = (PicDimW + 2)'({bc_ctu_y_q, 5'd0});
  assign chroma_left = (PicDimW + 2)'({bc_ctu_x_q, 4'd0});
  assign chroma_top = (PicDimW + 2)'({bc_ctu_y_q, 4'd0});

  always_comb begin
    logic        [SrcWordW-1:0] word;
    logic        [         4:0] row;
    logic signed [ PicDimW+1:0] column;
    word = copy0_rdata[bc_bank_q];
    record = '0;
    row = '0;
    column = '0;

    // Above line
    if (bc_out_index_q == '0) begin
      record.kind = SrcRowAbove;
      for (int i = 0; i < SrcAboveLen; i++) begin
        column = ctu_left - (PicDimW + 2)'(1) + (PicDimW + 2)'(i);
        record.pix[i] = above_q[bc_bank_q][GroupSamples-1+i];
        record.avail[i] = (bc_ctu_y_q != '0) && (column >= 0) &&
            (column < $signed({2'b00, width_i}));
      end

      // Luma rows
    end else if (bc_out_index_q <= RecordW'(CtuSize)) begin
      row = 5'(bc_out_index_q - 1'b1);
      record.kind = SrcRowY;
      record.row = row;
      for (int i = 0; i < CtuSize; i++) begin
        record.pix[i] = word[i*PixW+:PixW];
        record.avail[i] = (ctu_top + (PicDimW + 2)'(row) < (PicDimW + 2)'(height_i)) &&
                          (ctu_left + (PicDimW + 2)'(i) < $signed({2'b00, width_i}));
      end

      // Chroma rows, Cb then Cr
    end else begin
      row = 5'(4'(bc_out_index_q - RecordW'(CtuSize + 1)));
      record.kind = (bc_out_index_q <= RecordW'(CtuSize + CtuSize / 2)) ? SrcRowCb : SrcRowCr;
      record.row = row;
      for (int i = 0; i < CtuSize / 2; i++) begin
        record.pix[i] = word[i*PixW+:PixW];
        record.avail[i] = (chroma_top + (PicDimW + 2)'(row) < (PicDimW + 2)'(height_i >> 1)) &&
                          (chroma_left + (PicDimW + 2)'(i) < (PicDimW + 2)'(width_i >> 1));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_s1_valid_o <= 1'b0;
      src_s1_o       <= '0;
    end else begin
      src_s1_valid_o <= bc_out_q && !clear_i;
      if (bc_out_q) begin
        src_s1_o <= record;
      end
    end
  end

  logic unused_token;
  assign unused_token = ^{token_s1_i.ctu_idx, token_s1_i.row_first, token_s1_i.row_last,
                          token_s1_i.frame_first, token_s1_i.frame_last, token_s1_i.sres_bank,
                          token_s1_i.rec_bank, token_s1_i.syn_bank, token_s1_i.sao_bank};

  `ALR_ASSERT(broadcast_bank_not_filled, bc_read |-> !(wr_valid_i && (wr_bank_i == bc_bank_q)))
  `ALR_ASSERT_KNOWN(broadcast_valid_known, src_s1_valid_o)
  `ALR_ASSERT(above_group_range, above_valid_i |-> above_group_i < 4'(AboveGroups))
  `ALR_COVER(cover_md_and_fme_same_cycle, src_md_rd_valid_i && src_fme_rd_valid_i)

endmodule
