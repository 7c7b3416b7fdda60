// Output side of alr_fme. SATD blocks are paired with their source block and
// costed by one SATD core, whose results add up per point. Prediction blocks
// fill a band register, and a full band leaves as beats of 32 samples in the
// block's raster order, with two band registers so that the filters go on
// while a band drains. Every command leaves one result through a small
// reorder buffer, in command order, and a refinement sends its nine points
// one cycle ahead of its result.
`include "alr_assert.svh"

module alr_fme_out
  import alr_pkg::*;
  import alr_fme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Commands as the loader takes them, and blocks from the filters, of
    // which only some fields matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      take_i,
    input cmd_desc_t take_desc_i,
    input mv_t       take_mv_i,
    input logic      next_valid_i,
    input blk_tag_t  next_tag_i,
    input logic      in_valid_i,
    input blk_tag_t  in_tag_i,
    input blk_pix_t  in_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Prediction bands claimed by the walker and not yet sent
    input  logic       band_claim_i,
    output logic [1:0] bands_open_o,

    // Source block, one cycle after the read
    output logic                             src_rd_o,
    output logic [4:0]                       src_row_o,
    output logic [5:0]                       src_col_o,
    input  logic [7:0][StripW-1:0][PixW-1:0] src_block_i,

    output logic        pred_valid_o,
    output pred_beat_t  pred_o,
    output logic        pred_last_o,
    output logic        refine_valid_o,
    output fme_refine_t refine_o,
    output logic        stat_valid_o,
    output fme_stat_t   stat_o
);

  localparam int unsigned NumWidths = 8;
  localparam int unsigned MaxBeats = 8;

  function automatic int unsigned band_width(input int unsigned index);
    unique case (index)
      0: return 2;
      1: return 4;
      2: return 6;
      3: return 8;
      4: return 12;
      5: return 16;
      6: return 24;
      default: return 32;
    endcase
  endfunction

  // Reorder buffer
  logic [RobDepth-1:0] rob_valid_q;
  logic [RobDepth-1:0] rob_refine_q;
  logic [RobDepth-1:0][RefinePoints-1:0] rob_in_q;
  mv_t [RobDepth-1:0] rob_mv_q;
  logic [RobDepth-1:0][SatdW-1:0] rob_satd_q;
  logic [RobDepth-1:0][RefinePoints-1:0][SatdW-1:0] rob_points_q;
  logic [SeqW-1:0] head_q;
  logic refine_sent_q;
  logic fill_pred, fill_null, fill_satd;
  logic [SeqW-1:0] fill_pred_seq, fill_satd_seq;
  logic [RefinePoints-1:0][SatdW-1:0] fill_points;

  assign refine_valid_o = rob_valid_q[head_q] && rob_refine_q[head_q] && !refine_sent_q;
  assign refine_o = '{
          center: rob_mv_q[head_q],
          in_window: rob_in_q[head_q],
          satd: rob_points_q[head_q]
      };
  assign stat_valid_o = rob_valid_q[head_q] && (!rob_refine_q[head_q] || refine_sent_q);
  assign stat_o = '{
          in_window: rob_in_q[head_q][CenterPoint],
          satd: rob_satd_q[head_q],
          mv: rob_mv_q[head_q],
          cost: '0
      };

  assign fill_null = in_valid_i && (in_tag_i.kind == KindNull);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_valid_q   <= '0;
      head_q        <= '0;
      refine_sent_q <= 1'b0;
    end else if (clear_i) begin
      rob_valid_q   <= '0;
      head_q        <= '0;
      refine_sent_q <= 1'b0;
    end else begin
      refine_sent_q <= refine_valid_o;
      if (stat_valid_o) begin
        rob_valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
      if (fill_pred) rob_valid_q[fill_pred_seq] <= 1'b1;
      if (fill_null) rob_valid_q[in_tag_i.seq] <= 1'b1;
      if (fill_satd) rob_valid_q[fill_satd_seq] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      rob_refine_q[take_desc_i.seq] <= take_desc_i.refine;
      rob_in_q[take_desc_i.seq] <= take_desc_i.in_mask;
      rob_mv_q[take_desc_i.seq] <= take_mv_i;
    end
    if (fill_pred) begin
      rob_satd_q[fill_pred_seq] <= '0;
    end
    if (fill_null) begin
      rob_satd_q[in_tag_i.seq]   <= '0;
      rob_points_q[in_tag_i.seq] <= '0;
    end
    if (fill_satd) begin
      rob_satd_q[fill_satd_seq]   <= fill_points[CenterPoint];
      rob_points_q[fill_satd_seq] <= fill_points;
    end
  end

  // Source block of the next SATD block
  assign src_rd_o  = next_valid_i && (next_tag_i.kind == KindSatd);
  assign src_row_o = next_tag_i.blk_y + {next_tag_i.by, 3'b000};
  assign src_col_o = 6'(next_tag_i.blk_x) + {1'b0, next_tag_i.bx, 3'b000};

  // SATD feed, with the samples outside the block equal and zero
  localparam int unsigned SatdTagW = $bits(satd_tag_t);

  logic feed_valid_q;
  logic feed_4x4_q;
  satd_tag_t feed_tag_q;
  blk8_t feed_src_q, feed_pred_q;
  logic satd_block;

  assign satd_block = in_valid_i && (in_tag_i.kind == KindSatd);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_valid_q <= 1'b0;
    end else if (clear_i) begin
      feed_valid_q <= 1'b0;
    end else begin
      feed_valid_q <= satd_block;
    end
  end

  always_ff @(posedge clk_i) begin
    if (satd_block) begin
      logic [5:0] rows_left, cols_left;
      rows_left = in_tag_i.height - {in_tag_i.by, 3'b000};
      cols_left = in_tag_i.width - {in_tag_i.bx, 3'b000};
      feed_4x4_q <= !in_tag_i.tile8;
      feed_tag_q <= '{point: in_tag_i.point, last_of_cmd: in_tag_i.last_of_cmd, seq: in_tag_i.seq};
      for (int r = 0; r < int'(BlkSize); r++) begin
        for (int c = 0; c < int'(BlkSize); c++) begin
          if (6'(r) < rows_left && 6'(c) < cols_left) begin
            feed_src_q[8*r+c]  <= src_block_i[r][c];
            feed_pred_q[8*r+c] <= in_i[r][c];
          end else begin
            feed_src_q[8*r+c]  <= '0;
            feed_pred_q[8*r+c] <= '0;
          end
        end
      end
    end
  end

  logic core_out;
  logic core_valid;
  logic [SatdLatency-1:0] core_live_q;
  satd_tag_t core_tag;
  logic [SatdW-1:0] core_satd;
  logic [3:0][Satd4W-1:0] unused_core_satd4;

  alr_fme_satd #(
      .TagW(SatdTagW)
  ) u_satd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (feed_valid_q),
      .in_4x4_i   (feed_4x4_q),
      .in_tag_i   (feed_tag_q),
      .src_i      (feed_src_q),
      .pred_i     (feed_pred_q),
      .out_valid_o(core_out),
      .out_tag_o  (core_tag),
      .satd_o     (core_satd),
      .satd4_o    (unused_core_satd4)
  );

  // The core has no clear, so blocks fed before a soft reset are dropped as
  // they leave it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_live_q <= '0;
    end else if (clear_i) begin
      core_live_q <= '0;
    end else begin
      core_live_q <= {core_live_q[SatdLatency-2:0], feed_valid_q};
    end
  end

  assign core_valid = core_out && core_live_q[SatdLatency-1];

  // Point sums
  logic [RefinePoints-1:0][SatdW-1:0] acc_q;

  always_comb begin
    fill_points = acc_q;
    for (int k = 0; k < int'(RefinePoints); k++) begin
      if (core_tag.point == PointW'(k)) begin
        fill_points[k] = acc_q[k] + core_satd;
      end
    end
  end

  assign fill_satd = core_valid && core_tag.last_of_cmd;
  assign fill_satd_seq = core_tag.seq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (clear_i) begin
      acc_q <= '0;
    end else if (core_valid) begin
      acc_q <= core_tag.last_of_cmd ? '0 : fill_points;
    end
  end

  // Band registers of the prediction
  typedef struct packed {
    logic [SeqW-1:0] seq;
    logic [3:0]      rows;
    logic [5:0]      width;
    logic            last_of_cmd;
  } band_t;

  logic [1:0][BlkSize-1:0][CtuSize-1:0][PixW-1:0] band_q;
  band_t [1:0] band_info_q;
  logic [1:0] band_full_q;
  logic write_band_q;
  logic read_band_q;
  logic [2:0] beat_q;
  logic [1:0] bands_open_q;
  logic pred_block;
  logic emit;
  logic emit_last;
  band_t head_band;
  logic [8:0] band_samples;
  logic [3:0] band_beats;

  assign pred_block = in_valid_i && (in_tag_i.kind == KindPred);
  assign head_band = band_info_q[read_band_q];
  assign band_samples = 9'(head_band.rows) * 9'(head_band.width);
  assign band_beats = 4'((band_samples + 9'd31) >> 5);
  assign emit = band_full_q[read_band_q] && (head_q == head_band.seq);
  assign emit_last = emit && (4'(beat_q) == band_beats - 4'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      band_full_q  <= '0;
      write_band_q <= 1'b0;
      read_band_q  <= 1'b0;
      beat_q       <= '0;
      bands_open_q <= '0;
    end else if (clear_i) begin
      band_full_q  <= '0;
      write_band_q <= 1'b0;
      read_band_q  <= 1'b0;
      beat_q       <= '0;
      bands_open_q <= '0;
    end else begin
      bands_open_q <= bands_open_q + 2'(band_claim_i) - 2'(emit_last);
      if (pred_block && in_tag_i.last_of_band) begin
        band_full_q[write_band_q] <= 1'b1;
        write_band_q <= !write_band_q;
      end
      if (emit_last) begin
        band_full_q[read_band_q] <= 1'b0;
        read_band_q <= !read_band_q;
        beat_q <= '0;
      end else if (emit) begin
        beat_q <= beat_q + 3'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pred_block) begin
      for (int r = 0; r < int'(BlkSize); r++) begin
        for (int c = 0; c < int'(BlkSize); c++) begin
          band_q[write_band_q][r][{in_tag_i.bx, 3'(c)}] <= in_i[r][c];
        end
      end
      if (in_tag_i.last_of_band) begin
        logic [5:0] rows_left;
        rows_left = in_tag_i.height - {in_tag_i.by, 3'b000};
        band_info_q[write_band_q] <= '{
            seq: in_tag_i.seq,
            rows: (rows_left > 6'd8) ? 4'd8 : rows_left[3:0],
            width: in_tag_i.width,
            last_of_cmd: in_tag_i.last_of_cmd
        };
      end
    end
  end

  // Beat b of a band holds its samples 32b to 32b + 31 in raster order
  always_comb begin
    pred_o = '0;
    for (int w = 0; w < int'(NumWidths); w++) begin
      if (32'(head_band.width) == band_width(w)) begin
        for (int b = 0; b < int'(MaxBeats); b++) begin
          if (32 * b < int'(BlkSize * band_width(w)) && 32'(beat_q) == b) begin
            for (int l = 0; l < int'(CtuSize); l++) begin
              if (32 * b + l < int'(BlkSize * band_width(w)) && 9'(32 * b + l) < band_samples) begin
                pred_o[l] = band_q[read_band_q][(32*b+l)/band_width(w)][(32*b+l)%band_width(w)];
              end
            end
          end
        end
      end
    end
  end

  assign pred_valid_o = emit;
  assign pred_last_o = emit_last && head_band.last_of_cmd;
  assign fill_pred = pred_last_o;
  assign fill_pred_seq = head_band.seq;
  assign bands_open_o = bands_open_q;

  `ALR_ASSERT(out_rob_free_pred, fill_pred |-> !rob_valid_q[fill_pred_seq])
  `ALR_ASSERT(out_rob_free_null, fill_null |-> !rob_valid_q[in_tag_i.seq])
  `ALR_ASSERT(out_rob_free_satd, fill_satd |-> !rob_valid_q[fill_satd_seq])
  `ALR_ASSERT(out_band_free, pred_block && in_tag_i.last_of_band |-> !band_full_q[write_band_q])
  `ALR_ASSERT(out_bands_bounded, bands_open_q <= 2'd2)
  `ALR_ASSERT(out_refine_before_stat, refine_valid_o |-> !stat_valid_o)
  `ALR_ASSERT(out_point_range, core_valid |-> core_tag.point < PointW'(RefinePoints))
  `ALR_ASSERT_KNOWN(out_pred_valid_known, pred_valid_o)
  `ALR_ASSERT_KNOWN(out_stat_valid_known, stat_valid_o)

endmodule
