// Interpolation and SATD engine of S2. Each command's reference area (for a
// refinement step the PU with its filter taps and the reach of the step) is
// read from ring B once into an area RAM. The walker then takes it as 8x8
// blocks, one per cycle and for every point of the step in turn, through the
// filters into the SATD core or into prediction beats. Every command ends
// with one fme_stat_t, in command order.
`include "alr_assert.svh"

module alr_fme
  import alr_pkg::*;
  import alr_fme_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                clear_i,
    input alr_pkg::frame_cfg_t cfg_i,
    input alr_pkg::ctu_info_t  info_s2_i,
    input alr_pkg::ctu_token_t token_i,

    // Commands from alr_md
    input  logic                 cmd_valid_i,
    output logic                 cmd_ready_o,
    input  alr_pkg::fme_cmd_t    cmd_i,
    output logic                 pred_valid_o,
    output alr_pkg::pred_beat_t  pred_o,
    output logic                 pred_last_o,
    output logic                 refine_valid_o,
    output alr_pkg::fme_refine_t refine_o,
    output logic                 stat_valid_o,
    output alr_pkg::fme_stat_t   stat_o,

    // Search ring B
    output logic                ringb_rd_valid_o,
    output alr_pkg::ringb_rd_t  ringb_rd_o,
    input  logic                ringb_data_valid_i,
    input  alr_pkg::ringb_seg_t ringb_data_i,

    // Source of the CTU in S2
    output logic              src_rd_valid_o,
    output alr_pkg::src_rd_t  src_rd_o,
    input  logic              src_data_valid_i,
    input  alr_pkg::pix_row_t src_data_i
);

  // Reset release
  logic rst_n;

  alr_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Bit depth comes with each command
  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  // Source copy
  logic src_ready;
  logic src_block_rd;
  logic [4:0] src_row;
  logic [5:0] src_col;
  logic [7:0][StripW-1:0][PixW-1:0] src_block;

  alr_fme_src u_src (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .clear_i         (clear_i),
      .token_i         (token_i),
      .ready_o         (src_ready),
      .src_rd_valid_o  (src_rd_valid_o),
      .src_rd_o        (src_rd_o),
      .src_data_valid_i(src_data_valid_i),
      .src_data_i      (src_data_i),
      .rd_i            (src_block_rd),
      .row_i           (src_row),
      .col_i           (src_col),
      .block_o         (src_block)
  );

  // Decoder and area loader
  logic [Slots-1:0] slot_release;
  logic [Slots-1:0] slot_busy;
  cmd_desc_t [Slots-1:0] desc;
  logic [Slots-1:0][LoadCntW-1:0] loaded;
  logic take;
  cmd_desc_t take_desc;
  mv_t take_mv;
  logic load_busy;
  logic area_we;
  logic area_bank;
  logic [AreaAddrW-1:0] area_waddr;

  alr_fme_issue u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .clear_i           (clear_i),
      .info_i            (info_s2_i),
      .token_i           (token_i),
      .cmd_valid_i       (cmd_valid_i),
      .cmd_ready_o       (cmd_ready_o),
      .cmd_i             (cmd_i),
      .stat_sent_i       (stat_valid_o),
      .slot_release_i    (slot_release),
      .slot_busy_o       (slot_busy),
      .desc_o            (desc),
      .loaded_o          (loaded),
      .take_o            (take),
      .take_desc_o       (take_desc),
      .take_mv_o         (take_mv),
      .busy_o            (load_busy),
      .area_we_o         (area_we),
      .area_bank_o       (area_bank),
      .area_waddr_o      (area_waddr),
      .ringb_rd_valid_o  (ringb_rd_valid_o),
      .ringb_rd_o        (ringb_rd_o),
      .ringb_data_valid_i(ringb_data_valid_i)
  );

  // Area RAM, even row groups in bank 0 and odd ones in bank 1, so that one
  // read gives eight rows
  logic area_re;
  logic [AreaAddrW-1:0] area_raddr;
  pair_t area_pair;

  for (genvar bank = 0; bank < 2; bank++) begin : g_area
    alr_ram_1r1w #(
        .Width($bits(group_t)),
        .Depth(AreaDepth),
        .AddrW(AreaAddrW)
    ) u_area (
        .clk_i  (clk_i),
        .rst_ni (rst_n),
        .we_i   (area_we && (area_bank == 1'(bank))),
        .waddr_i(area_waddr),
        .wdata_i(ringb_data_i),
        .re_i   (area_re),
        .raddr_i(area_raddr),
        .rdata_o(area_pair[bank])
    );
  end

  // Walker
  logic [1:0] bands_open;
  logic band_claim;
  logic pair_shift;
  logic blk_valid;
  blk_tag_t blk_tag;
  logic walk_busy;

  alr_fme_walk u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .clear_i       (clear_i),
      .slot_busy_i   (slot_busy),
      .desc_i        (desc),
      .loaded_i      (loaded),
      .slot_release_o(slot_release),
      .src_ready_i   (src_ready),
      .bands_open_i  (bands_open),
      .band_claim_o  (band_claim),
      .area_re_o     (area_re),
      .area_raddr_o  (area_raddr),
      .pair_shift_o  (pair_shift),
      .blk_valid_o   (blk_valid),
      .blk_tag_o     (blk_tag),
      .busy_o        (walk_busy)
  );

  // Filters
  logic next_valid;
  blk_tag_t next_tag;
  logic pix_valid;
  blk_tag_t pix_tag;
  blk_pix_t pix;

  alr_fme_filter u_filter (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .in_valid_i  (blk_valid),
      .in_tag_i    (blk_tag),
      .pair_read_i (area_re),
      .pair_shift_i(pair_shift),
      .pair_i      (area_pair),
      .next_valid_o(next_valid),
      .next_tag_o  (next_tag),
      .out_valid_o (pix_valid),
      .out_tag_o   (pix_tag),
      .out_o       (pix)
  );

  // SATD, beats and results
  alr_fme_out u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .clear_i       (clear_i),
      .take_i        (take),
      .take_desc_i   (take_desc),
      .take_mv_i     (take_mv),
      .next_valid_i  (next_valid),
      .next_tag_i    (next_tag),
      .in_valid_i    (pix_valid),
      .in_tag_i      (pix_tag),
      .in_i          (pix),
      .band_claim_i  (band_claim),
      .bands_open_o  (bands_open),
      .src_rd_o      (src_block_rd),
      .src_row_o     (src_row),
      .src_col_o     (src_col),
      .src_block_i   (src_block),
      .pred_valid_o  (pred_valid_o),
      .pred_o        (pred_o),
      .pred_last_o   (pred_last_o),
      .refine_valid_o(refine_valid_o),
      .refine_o      (refine_o),
      .stat_valid_o  (stat_valid_o),
      .stat_o        (stat_o)
  );

  logic unused_busy;
  assign unused_busy = load_busy ^ walk_busy;

  `ALR_ASSERT_KNOWN(fme_pred_valid_known, pred_valid_o)
  `ALR_ASSERT_KNOWN(fme_stat_valid_known, stat_valid_o)
  `ALR_ASSERT_KNOWN(fme_refine_valid_known, refine_valid_o)
  `ALR_ASSERT_KNOWN(fme_pred_known, pred_valid_o ? pred_o : '0)
  `ALR_COVER(fme_cover_band_wait, blk_valid && (bands_open == 2'd2))
  `ALR_COVER(fme_cover_all_slots, &slot_busy)

endmodule
