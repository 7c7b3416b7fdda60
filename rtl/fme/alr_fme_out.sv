// Output side of alr_fme. Prediction rows are packed into beats of 32 samples
// through an accumulator of 8-sample units, SATD rows are paired into 8x8
// tiles (or taken as 4x4 tiles) for two SATD cores, and every command leaves
// one result through a small reorder buffer, in command order. A refinement
// collects its nine point results beside its entry and sends them one cycle
// ahead of its result. Beats of a command wait until every earlier command
// has sent its result.
`include "alr_assert.svh"

module alr_fme_out
  import alr_pkg::*;
  import alr_fme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Rows from the filter
    input  logic       in_valid_i,
    output logic       in_ready_o,
    input  logic       in_rows_i,
    input  group_pix_t in_i,
    input  seg_tag_t   in_tag_i,

    // Source window for the SATD tiles, one cycle after the read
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

  localparam int unsigned UnitCntW = 5;

  logic in_fire;
  logic pred_group;
  logic group_done;
  logic [3:0] out_group;
  logic [2:0] rows_valid;

  assign in_fire = in_valid_i && in_ready_o;
  assign pred_group = in_rows_i && (in_tag_i.kind == KindPred);
  assign group_done = in_tag_i.strip == in_tag_i.strips_two;
  assign out_group = in_tag_i.group - (in_tag_i.lag_two ? 4'd2 : 4'd1);

  always_comb begin
    logic [5:0] left;
    left = in_tag_i.height - {out_group, 2'b00};
    rows_valid = (left >= 6'd4) ? 3'd4 : left[2:0];
  end

  // Reorder buffer of results
  localparam int unsigned SatdTagW = $bits(satd_tag_t);

  satd_tag_t core_tag;
  logic point_done;
  logic [SatdW-1:0] satd_sum;
  fme_stat_t [RobDepth-1:0] rob_q;
  logic [RobDepth-1:0] rob_valid_q;
  logic [RobDepth-1:0] rob_refine_q;
  logic [RobDepth-1:0][RefinePoints-1:0] rob_points_in_q;
  logic [RobDepth-1:0][RefinePoints-1:0][SatdW-1:0] rob_points_satd_q;
  logic [SeqW-1:0] head_q;
  logic refine_sent_q;
  logic fill_pred, fill_null, fill_satd;
  logic [SeqW-1:0] fill_pred_seq, fill_null_seq, fill_satd_seq;
  logic [SatdW-1:0] fill_satd_value;

  assign refine_valid_o = rob_valid_q[head_q] && rob_refine_q[head_q] && !refine_sent_q;
  assign refine_o = '{
          center: rob_q[head_q].mv,
          in_window: rob_points_in_q[head_q],
          satd: rob_points_satd_q[head_q]
      };
  assign stat_valid_o = rob_valid_q[head_q] && (!rob_refine_q[head_q] || refine_sent_q);
  assign stat_o = rob_q[head_q];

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
      if (fill_null) rob_valid_q[fill_null_seq] <= 1'b1;
      if (fill_satd) rob_valid_q[fill_satd_seq] <= 1'b1;
    end
  end

  // A command's entry takes its vector when its last segment arrives and
  // becomes valid when its result is complete
  always_ff @(posedge clk_i) begin
    if (in_fire && in_tag_i.last_of_cmd) begin
      rob_q[in_tag_i.seq] <= '{
          in_window: in_tag_i.refine ? in_tag_i.center_in : (in_tag_i.kind != KindNull),
          satd: '0,
          mv: in_tag_i.mv,
          cost: '0
      };
      rob_refine_q[in_tag_i.seq] <= in_tag_i.refine;
    end
    if (fill_satd) begin
      rob_q[fill_satd_seq].satd <= fill_satd_value;
    end
    if (point_done) begin
      rob_points_in_q[core_tag.seq][core_tag.point]   <= core_tag.in_window;
      rob_points_satd_q[core_tag.seq][core_tag.point] <= core_tag.in_window ? satd_sum : '0;
    end
  end

  // Points outside the window go through the SATD cores as empty tiles
  assign fill_null = in_fire && (in_tag_i.kind == KindNull) && !in_tag_i.refine;
  assign fill_null_seq = in_tag_i.seq;

  // Prediction packer
  logic [3:0][StripW-1:0][PixW-1:0] asm_q;
  logic [AccUnits-1:0][UnitSamples-1:0][PixW-1:0] acc_q;
  logic [UnitCntW-1:0] units_q;
  logic flush_q;
  logic cmd_end_q;
  logic [SeqW-1:0] pack_seq_q;
  logic emit;
  logic emit_final;
  logic append;

  assign append = in_fire && pred_group && group_done;
  assign emit = (units_q != '0) && ((units_q >= UnitCntW'(4)) || flush_q) && (head_q == pack_seq_q);
  assign emit_final = emit && flush_q && (units_q <= UnitCntW'(4));
  assign in_ready_o = !(pred_group && group_done) || ((units_q < UnitCntW'(4)) && !flush_q);

  // Raster samples of a complete group, as units of eight
  logic [15:0][UnitSamples-1:0][PixW-1:0] linear;
  logic [4:0] new_units;

  always_comb begin
    logic [3:0][31:0][PixW-1:0] group_rows;
    logic [127:0][PixW-1:0] flat;
    for (int r = 0; r < 4; r++) begin
      group_rows[r] = in_tag_i.strip ? {in_i[r], asm_q[r]} : {{StripW * PixW{1'b0}}, in_i[r]};
    end
    flat = '0;
    for (int w = 0; w < 8; w++) begin
      int width;
      width = (w == 0) ? 2 : (w == 1) ? 4 : (w == 2) ? 6 : (w == 3) ? 8 : (w == 4) ? 12
            : (w == 5) ? 16 : (w == 6) ? 24 : 32;
      if (int'(in_tag_i.width) == width) begin
        for (int j = 0; j < 4 * width; j++) begin
          flat[j] = group_rows[j/width][j%width];
        end
      end
    end
    linear = flat;
    new_units = 5'((32'(rows_valid) * 32'(in_tag_i.width)) >> 3);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      units_q    <= '0;
      flush_q    <= 1'b0;
      cmd_end_q  <= 1'b0;
      pack_seq_q <= '0;
    end else if (clear_i) begin
      units_q    <= '0;
      flush_q    <= 1'b0;
      cmd_end_q  <= 1'b0;
      pack_seq_q <= '0;
    end else begin
      logic [UnitCntW-1:0] unit_count;
      unit_count = units_q;
      if (emit) begin
        unit_count = (units_q > UnitCntW'(4)) ? units_q - UnitCntW'(4) : '0;
        if (emit_final) begin
          flush_q   <= 1'b0;
          cmd_end_q <= 1'b0;
        end
      end
      if (append) begin
        unit_count = unit_count + new_units;
        pack_seq_q <= in_tag_i.seq;
        if (in_tag_i.last_of_block) begin
          flush_q   <= 1'b1;
          cmd_end_q <= in_tag_i.last_of_cmd;
        end
      end
      units_q <= unit_count;
    end
  end

  always_ff @(posedge clk_i) begin
    logic [AccUnits-1:0][UnitSamples-1:0][PixW-1:0] next;
    logic [UnitCntW-1:0] base;
    next = acc_q;
    base = units_q;
    if (emit) begin
      next = '0;
      for (int u = 0; u + 4 < int'(AccUnits); u++) begin
        next[u] = acc_q[u+4];
      end
      base = (units_q > UnitCntW'(4)) ? units_q - UnitCntW'(4) : '0;
    end
    if (append) begin
      for (int u = 0; u < 16; u++) begin
        if (5'(u) < new_units) begin
          next[base+UnitCntW'(u)] = linear[u];
        end
      end
    end
    acc_q <= next;
    if (in_fire && pred_group && !group_done) begin
      for (int r = 0; r < 4; r++) begin
        asm_q[r] <= in_i[r];
      end
    end
  end

  always_comb begin
    pred_o = '0;
    for (int u = 0; u < 4; u++) begin
      if (UnitCntW'(u) < units_q) begin
        pred_o[8*u+:8] = acc_q[u];
      end
    end
  end

  assign pred_valid_o = emit;
  assign pred_last_o = emit_final && cmd_end_q;
  assign fill_pred = emit_final && cmd_end_q;
  assign fill_pred_seq = pack_seq_q;

  // SATD tiles
  group_pix_t [1:0] hold_q;
  logic feed_valid_q;
  logic feed_4x4_q;
  satd_tag_t feed_tag_q;
  blk8_t [1:0] feed_src_q, feed_pred_q;
  logic satd_group;
  logic null_point;
  logic [3:0] tile_row;

  assign satd_group = in_fire && in_rows_i && (in_tag_i.kind == KindSatd);
  assign null_point = in_fire && (in_tag_i.kind == KindNull) && in_tag_i.refine;
  assign tile_row   = (in_tag_i.tile8 ? out_group - 4'd1 : out_group);
  assign src_row_o  = in_tag_i.blk_y + {tile_row[2:0], 2'b00};
  assign src_col_o  = 6'(in_tag_i.blk_x) + (in_tag_i.strip ? 6'd16 : 6'd0);

  assign src_rd_o   = satd_group;

  // Tiles wait one cycle for their source rows
  logic pend_valid_q;
  logic pend_null_q;
  logic pend_tile8_q;
  logic [4:0] pend_width_q;
  satd_tag_t pend_tag_q;
  logic [7:0][StripW-1:0][PixW-1:0] pend_pred_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      feed_valid_q <= 1'b0;
    end else if (clear_i) begin
      pend_valid_q <= 1'b0;
      feed_valid_q <= 1'b0;
    end else begin
      pend_valid_q <= (satd_group && (!in_tag_i.tile8 || out_group[0])) || null_point;
      feed_valid_q <= pend_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (satd_group && in_tag_i.tile8 && !out_group[0]) begin
      hold_q[in_tag_i.strip] <= in_i;
    end
    if (satd_group || null_point) begin
      pend_null_q <= null_point;
      pend_tile8_q <= in_tag_i.tile8;
      pend_width_q <= in_tag_i.strip_width;
      pend_tag_q <= '{
          refine: in_tag_i.refine,
          point: in_tag_i.point,
          in_window: !null_point,
          last_of_point: in_tag_i.last_of_point,
          last_of_cmd: in_tag_i.last_of_cmd,
          seq: in_tag_i.seq
      };
      pend_pred_q <= in_tag_i.tile8 ? {in_i, hold_q[in_tag_i.strip]} : {group_pix_t'(0), in_i};
    end
    if (pend_valid_q) begin
      feed_4x4_q  <= !pend_tile8_q;
      feed_tag_q  <= pend_tag_q;
      feed_src_q  <= '0;
      feed_pred_q <= '0;
      if (pend_null_q) begin
        // Empty tile, SATD 0
      end else if (pend_tile8_q) begin
        // Two 8x8 tiles side by side, upper rows from the held group
        for (int core = 0; core < 2; core++) begin
          for (int r = 0; r < 8; r++) begin
            for (int c = 0; c < 8; c++) begin
              int col;
              col = 8 * core + c;
              if (col < int'(pend_width_q)) begin
                feed_src_q[core][8*r+c]  <= src_block_i[r][col];
                feed_pred_q[core][8*r+c] <= pend_pred_q[r][col];
              end
            end
          end
        end
      end else begin
        // Four 4x4 tiles of one group, its column quarters into the quadrants
        for (int q = 0; q < 4; q++) begin
          for (int r = 0; r < 4; r++) begin
            for (int c = 0; c < 4; c++) begin
              int col;
              int slot;
              col  = 4 * q + c;
              slot = 8 * (4 * (q / 2) + r) + 4 * (q % 2) + c;
              if (col < int'(pend_width_q)) begin
                feed_src_q[0][slot]  <= src_block_i[r][col];
                feed_pred_q[0][slot] <= pend_pred_q[r][col];
              end
            end
          end
        end
      end
    end
  end

  logic [1:0] core_valid;
  logic [1:0][SatdTagW-1:0] core_tags;
  logic [1:0][SatdW-1:0] core_satd;
  logic [1:0][3:0][Satd4W-1:0] unused_core_satd4;

  for (genvar core = 0; core < 2; core++) begin : g_core
    alr_fme_satd #(
        .TagW(SatdTagW)
    ) u_satd (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (feed_valid_q),
        .in_4x4_i   (feed_4x4_q),
        .in_tag_i   (feed_tag_q),
        .src_i      (feed_src_q[core]),
        .pred_i     (feed_pred_q[core]),
        .out_valid_o(core_valid[core]),
        .out_tag_o  (core_tags[core]),
        .satd_o     (core_satd[core]),
        .satd4_o    (unused_core_satd4[core])
    );
  end

  // Tag fields used by the filters only, and what the second core repeats
  logic unused_out;
  assign unused_out = ^{in_tag_i.chroma, in_tag_i.second, in_tag_i.frac_x, in_tag_i.frac_y,
                        in_tag_i.bit_depth, tile_row[3], core_tags[1]};

  logic [SatdW-1:0] satd_acc_q;

  assign core_tag = core_tags[0];
  assign satd_sum = satd_acc_q + core_satd[0] + core_satd[1];
  assign point_done = core_valid[0] && core_tag.refine && core_tag.last_of_point;
  assign fill_satd = core_valid[0] && core_tag.last_of_cmd;
  assign fill_satd_seq = core_tag.seq;
  // A refinement reports the SATD of its centre, which left the cores earlier
  assign fill_satd_value = core_tag.refine ? rob_points_satd_q[core_tag.seq][4] : satd_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      satd_acc_q <= '0;
    end else if (clear_i) begin
      satd_acc_q <= '0;
    end else if (core_valid[0]) begin
      satd_acc_q <= core_tag.last_of_point ? '0 : satd_sum;
    end
  end

  `ALR_ASSERT(out_rob_free_pred, fill_pred |-> !rob_valid_q[fill_pred_seq])
  `ALR_ASSERT(out_rob_free_null, fill_null |-> !rob_valid_q[fill_null_seq])
  `ALR_ASSERT(out_rob_free_satd, fill_satd |-> !rob_valid_q[fill_satd_seq])
  `ALR_ASSERT(out_acc_bounded, units_q <= UnitCntW'(AccUnits))
  `ALR_ASSERT(out_cores_aligned, core_valid[0] == core_valid[1])
  `ALR_ASSERT(out_refine_before_stat, refine_valid_o |-> !stat_valid_o)
  `ALR_ASSERT(out_refine_last_point, fill_satd && core_tag.refine |-> core_tag.point == 4'd8)
  `ALR_ASSERT(out_point_range, point_done |-> core_tag.point < 4'(RefinePoints))
  `ALR_ASSERT_KNOWN(out_pred_valid_known, pred_valid_o)
  `ALR_ASSERT_KNOWN(out_stat_valid_known, stat_valid_o)

endmodule
