// Coefficient store of the three syntax banks. Level beats of the TU being
// quantized are collected four rows at a time and written as 4x4 sub-blocks,
// two per cycle into the even and odd sub-block columns, which matches the
// 32-level beat rate. alr_cabac reads one sub-block two cycles after asking.
`include "alr_assert.svh"

module alr_md_coef
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Level beats of the current TU, placed by the TU record
    input  logic       [1:0] wr_bank_i,
    input  logic             start_i,
    input  blk_place_t       place_i,
    input  logic             beat_valid_i,
    input  coef_beat_t       beat_i,
    output logic             idle_o,

    input  logic     rd_valid_i,
    input  coef_rd_t rd_i,
    output coef_sb_t rd_data_o
);

  localparam int unsigned SbDepth = 48;
  localparam int unsigned SbAddrW = 6;

  // Address of a sub-block within its parity RAM (sb_pair is sb_x >> 1)
  function automatic logic [SbAddrW-1:0] sb_addr(input comp_e comp, input logic [1:0] sb_pair,
                                                 input logic [2:0] sb_y);
    unique case (comp)
      CompCb:  return 6'd32 + {3'b0, sb_y[1:0], sb_pair[0]};
      CompCr:  return 6'd40 + {3'b0, sb_y[1:0], sb_pair[0]};
      default: return {1'b0, sb_y, sb_pair};
    endcase
  endfunction

  // Strip assembly: four rows of up to 32 levels
  typedef logic [3:0][CtuSize-1:0][CoefW-1:0] strip_t;

  typedef struct packed {
    strip_t     levels;
    comp_e      comp;
    logic [4:0] x;
    logic [2:0] log2_w;
    logic [2:0] sb_y;
    logic [2:0] count;
  } strip_rec_t;

  blk_place_t       place_q;
  logic       [4:0] beat_q;
  strip_t           strip_q;
  strip_t           strip_next;
  logic       [2:0] drain_q;
  logic       [1:0] log2_bps;
  logic       [4:0] bps_mask;
  logic             strip_done;

  // The first beat of a TU comes with its place, so it uses that place
  blk_place_t       cur_place;
  logic       [4:0] cur_beat;

  assign cur_place  = start_i ? place_i : place_q;
  assign cur_beat   = start_i ? '0 : beat_q;

  // Beats per strip: 4 for 32-wide TUs, 2 for 16-wide, 1 otherwise
  assign log2_bps   = (cur_place.log2_w == 3'd5) ? 2'd2 : (cur_place.log2_w == 3'd4) ? 2'd1 : 2'd0;
  assign bps_mask   = 5'((1 << log2_bps) - 1);
  assign strip_done = beat_valid_i && ((cur_beat & bps_mask) == bps_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q  <= '0;
      place_q <= '0;
    end else if (clear_i) begin
      beat_q  <= '0;
      place_q <= '0;
    end else begin
      if (start_i) begin
        place_q <= place_i;
      end
      if (beat_valid_i) begin
        beat_q <= cur_beat + 5'd1;
      end else if (start_i) begin
        beat_q <= '0;
      end
    end
  end

  always_comb begin
    strip_next = strip_q;
    for (int i = 0; i < CtuSize; i++) begin
      logic [4:0] lane_row;
      logic [4:0] col;
      logic [4:0] row;
      lane_row = 5'(i >> cur_place.log2_w);
      col = 5'(i & ((1 << cur_place.log2_w) - 1));
      row = 5'(((cur_beat & bps_mask) << (3'd5 - cur_place.log2_w)) + lane_row);
      if (row < 5'd4) begin
        strip_next[row[1:0]][col] = beat_i[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      strip_q <= strip_next;
    end
  end

  // Full strips wait here for the writer. Every strip drains in as many
  // cycles as it took beats, but a wide TU followed at once by a narrow one
  // leaves up to three strips queued behind the one being drained.
  localparam int unsigned StripDepth = 4;

  strip_rec_t       strip_in;
  strip_rec_t       full;
  logic             full_valid;
  logic             full_pop;
  logic             strip_room;
  logic       [2:0] strip_count;

  always_comb begin
    strip_in.levels = strip_next;
    strip_in.comp = cur_place.comp;
    strip_in.x = cur_place.x;
    strip_in.log2_w = cur_place.log2_w;
    strip_in.sb_y = 3'(5'(cur_place.y >> 2) + (cur_beat >> log2_bps));
    strip_in.count = (cur_place.log2_w <= 3'd3) ? 3'd1 : 3'(1 << (cur_place.log2_w - 3'd3));
  end

  alr_fifo #(
      .Width($bits(strip_rec_t)),
      .Depth(StripDepth)
  ) u_strip_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(strip_done),
      .push_ready_o(strip_room),
      .push_data_i (strip_in),
      .pop_valid_o (full_valid),
      .pop_ready_i (full_pop),
      .pop_data_o  (full),
      .count_o     (strip_count)
  );

  assign full_pop = full_valid && (drain_q + 3'd1 == full.count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= '0;
    end else if (clear_i) begin
      drain_q <= '0;
    end else if (full_valid) begin
      drain_q <= full_pop ? '0 : drain_q + 3'd1;
    end
  end

  assign idle_o = !full_valid;

  logic unused_place;
  assign unused_place = ^{place_q.h, place_i.h, cur_place.h, strip_count};

  // Two sub-blocks a cycle: column pair drain_q of the strip
  logic [1:0][ 2:0]            wr_sb_x;
  logic [1:0]                  wr_en;
  logic [1:0][15:0][CoefW-1:0] wr_sb;

  always_comb begin
    logic [2:0] first_sb_x;
    first_sb_x = 3'(full.x >> 2);
    for (int p = 0; p < 2; p++) begin
      wr_sb_x[p] = first_sb_x + 3'(2 * drain_q) + 3'(p);
      wr_en[p]   = full_valid && ((full.log2_w >= 3'd3) || (p == int'(first_sb_x[0])));
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 4; c++) begin
          wr_sb[p][r*4+c] = full.levels[r][5'({3'(2*drain_q)+3'(p), 2'b00})+5'(c)];
        end
      end
    end
    if (full.log2_w == 3'd2) begin
      wr_sb_x[first_sb_x[0]] = first_sb_x;
      wr_sb[first_sb_x[0]]   = '0;
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 4; c++) begin
          wr_sb[first_sb_x[0]][r*4+c] = full.levels[r][c];
        end
      end
    end
  end

  // Sub-block RAMs, bank by parity of the sub-block column
  logic [SynBanks-1:0][1:0][15:0][CoefW-1:0] ram_rdata;
  logic                                      rd_parity_q;
  logic [         1:0]                       rd_bank_q;

  for (genvar b = 0; b < SynBanks; b++) begin : g_bank
    for (genvar p = 0; p < 2; p++) begin : g_parity
      logic writing;
      logic [SbAddrW-1:0] addr;
      assign writing = wr_en[p] && (wr_bank_i == 2'(b));
      assign addr = writing ? sb_addr(
          full.comp, wr_sb_x[p][2:1], full.sb_y
      ) : sb_addr(
          rd_i.comp, rd_i.sb_x[2:1], rd_i.sb_y
      );

      alr_ram_sp #(
          .Width(16 * CoefW),
          .Depth(SbDepth)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .en_i   (writing || (rd_valid_i && rd_i.bank == 2'(b) && rd_i.sb_x[0] == 1'(p))),
          .we_i   (writing),
          .addr_i (addr),
          .wdata_i(wr_sb[p]),
          .rdata_o(ram_rdata[b][p])
      );

      `ALR_ASSERT(coef_no_port_clash, !(writing && rd_valid_i && rd_i.bank == 2'(b)))
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_parity_q <= '0;
      rd_bank_q   <= '0;
    end else if (rd_valid_i) begin
      rd_parity_q <= rd_i.sb_x[0];
      rd_bank_q   <= rd_i.bank;
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (rd_bank_q)
      2'd0: rd_data_o <= ram_rdata[0][rd_parity_q];
      2'd1: rd_data_o <= ram_rdata[1][rd_parity_q];
      default: rd_data_o <= ram_rdata[2][rd_parity_q];
    endcase
  end

  `ALR_ASSERT(coef_strip_room, strip_done |-> strip_room)

endmodule
