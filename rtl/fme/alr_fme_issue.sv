// Command decoder and area loader of alr_fme. A command is decoded in two
// stages: the vectors of its points (one, or nine for a refinement step) are
// placed in the window and checked, and the reference area that covers every
// point is fixed. The loader then reads that area from ring B once, a
// segment per cycle, into one of four area slots, and counts the segments
// written so that the walker can start before the area is complete. Four
// slots let the loader run ahead of the walker on short commands.
`include "alr_assert.svh"

module alr_fme_issue
  import alr_pkg::*;
  import alr_fme_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       clear_i,
    input ctu_info_t  info_i,
    input ctu_token_t token_i,

    input  logic     cmd_valid_i,
    output logic     cmd_ready_o,
    input  fme_cmd_t cmd_i,
    input  logic     stat_sent_i,

    // Area slots, taken here and released by the walker
    input  logic      [Slots-1:0]               slot_release_i,
    output logic      [Slots-1:0]               slot_busy_o,
    output cmd_desc_t [Slots-1:0]               desc_o,
    output logic      [Slots-1:0][LoadCntW-1:0] loaded_o,
    output logic                                take_o,
    output cmd_desc_t                           take_desc_o,
    output mv_t                                 take_mv_o,
    output logic                                busy_o,

    // Area writes
    output logic                 area_we_o,
    output logic                 area_bank_o,
    output logic [AreaAddrW-1:0] area_waddr_o,

    output logic      ringb_rd_valid_o,
    output ringb_rd_t ringb_rd_o,
    input  logic      ringb_data_valid_i
);

  localparam int unsigned CoordW = 14;

  typedef logic signed [CoordW-1:0] coord_t;

  // Offsets of the CTU against its window, so that a command adds its own
  // position to registered constants
  typedef struct packed {
    logic signed [CoordW-1:0] luma_x;
    logic signed [CoordW-1:0] luma_y;
    logic signed [CoordW-1:0] luma_right;
    logic signed [CoordW-1:0] chroma_x;
    logic signed [CoordW-1:0] chroma_y;
    logic signed [CoordW-1:0] chroma_right;
    logic signed [CoordW-1:0] limit;
    logic                     limited;
  } offset_t;

  typedef struct packed {
    logic signed [12:0] win_x;
    logic signed [12:0] win_y;
    logic signed [12:0] refresh_limit_x;
    logic               refresh_limited;
    logic [CtuColW-1:0] ctu_x;
    logic [CtuRowW-1:0] ctu_y;
  } place_t;

  function automatic offset_t offsets(input place_t place);
    offset_t o;
    logic signed [CoordW-1:0] luma_x, luma_y, chroma_x, chroma_y, win_x, win_y;
    luma_x = CoordW'(place.ctu_x) <<< 5;
    luma_y = CoordW'(place.ctu_y) <<< 5;
    chroma_x = CoordW'(place.ctu_x) <<< 4;
    chroma_y = CoordW'(place.ctu_y) <<< 4;
    win_x = CoordW'(place.win_x);
    win_y = CoordW'(place.win_y);
    o.luma_x = luma_x - win_x;
    o.luma_y = luma_y - win_y;
    o.luma_right = luma_x + CoordW'(3);
    o.chroma_x = chroma_x - (win_x >>> 1);
    o.chroma_y = chroma_y - (win_y >>> 1);
    o.chroma_right = chroma_x + CoordW'(1);
    o.limit = CoordW'(place.refresh_limit_x);
    o.limited = place.refresh_limited;
    return o;
  endfunction

  place_t  place;
  offset_t offset_q;
  logic    unused_place;

  assign place.win_x = info_i.win_x;
  assign place.win_y = info_i.win_y;
  assign place.refresh_limit_x = info_i.refresh_limit_x;
  assign place.refresh_limited = info_i.refresh_limited;
  assign place.ctu_x = token_i.ctu_x;
  assign place.ctu_y = token_i.ctu_y;

  assign unused_place = ^{info_i.pmv, info_i.col, info_i.roi_offset, info_i.in_refresh_band,
                          info_i.refresh_edge, token_i.valid, token_i.ctu_idx, token_i.row_first,
                          token_i.row_last, token_i.frame_first, token_i.frame_last,
                          token_i.src_bank, token_i.sres_bank, token_i.rec_bank, token_i.syn_bank,
                          token_i.sao_bank};

  // The place changes with the S2 token, cycles before the first command
  always_ff @(posedge clk_i) begin
    offset_q <= offsets(place);
  end

  // Stage A: the three column and three row vectors of the step
  logic a_valid_q;
  logic b_valid_q;
  logic a_move;
  logic b_take;
  logic [SeqW-1:0] seq_q;
  logic [SeqW:0] open_q;
  logic accept;

  fme_cmd_t a_cmd_q;
  logic [SeqW-1:0] a_seq_q;
  logic [2:0][15:0] a_mvx_q, a_mvy_q;
  logic signed [CoordW-1:0] a_base_x_q, a_base_y_q, a_right_q;

  assign accept = cmd_valid_i && cmd_ready_o;
  assign a_move = a_valid_q && (!b_valid_q || b_take);
  assign cmd_ready_o = (!a_valid_q || a_move) && (open_q < (SeqW + 1)'(RobDepth));

  always_ff @(posedge clk_i) begin
    if (accept) begin
      logic signed [15:0] step;
      logic chroma;
      chroma = (cmd_i.op == FmeOpPredChroma);
      step   = (cmd_i.op != FmeOpRefine) ? 16'sd0 : (cmd_i.quarter_step ? 16'sd1 : 16'sd2);
      a_cmd_q <= cmd_i;
      a_seq_q <= seq_q;
      for (int i = 0; i < 3; i++) begin
        a_mvx_q[i] <= cmd_i.mv.x + 16'(i - 1) * step;
        a_mvy_q[i] <= cmd_i.mv.y + 16'(i - 1) * step;
      end
      if (chroma) begin
        a_base_x_q <= CoordW'(cmd_i.x >> 1) + offset_q.chroma_x;
        a_base_y_q <= CoordW'(cmd_i.y >> 1) + offset_q.chroma_y;
        a_right_q  <= CoordW'(cmd_i.x >> 1) + CoordW'(cmd_i.w >> 1) + offset_q.chroma_right;
      end else begin
        a_base_x_q <= CoordW'(cmd_i.x) + offset_q.luma_x;
        a_base_y_q <= CoordW'(cmd_i.y) + offset_q.luma_y;
        a_right_q  <= CoordW'(cmd_i.x) + CoordW'(cmd_i.w) + offset_q.luma_right;
      end
    end
  end

  // Stage B: window positions of the columns and rows
  fme_cmd_t b_cmd_q;
  logic [SeqW-1:0] b_seq_q;
  logic unused_step;

  assign unused_step = b_cmd_q.quarter_step;
  coord_t [2:0] b_rel_x_q, b_rel_y_q, b_right_q;
  logic [2:0][2:0] b_frac_x_q, b_frac_y_q;

  always_ff @(posedge clk_i) begin
    if (a_move) begin
      logic chroma;
      chroma = (a_cmd_q.op == FmeOpPredChroma);
      b_cmd_q <= a_cmd_q;
      b_seq_q <= a_seq_q;
      for (int i = 0; i < 3; i++) begin
        logic signed [CoordW-1:0] whole_x, whole_y, right;
        whole_x = chroma ? CoordW'($signed(a_mvx_q[i]) >>> 3) : CoordW'($signed(a_mvx_q[i]) >>> 2);
        whole_y = chroma ? CoordW'($signed(a_mvy_q[i]) >>> 3) : CoordW'($signed(a_mvy_q[i]) >>> 2);
        right   = a_right_q + whole_x;
        b_rel_x_q[i]  <= a_base_x_q + whole_x;
        b_rel_y_q[i]  <= a_base_y_q + whole_y;
        b_right_q[i]  <= chroma ? (right <<< 1) + CoordW'(1) : right;
        b_frac_x_q[i] <= chroma ? a_mvx_q[i][2:0] : {1'b0, a_mvx_q[i][1:0]};
        b_frac_y_q[i] <= chroma ? a_mvy_q[i][2:0] : {1'b0, a_mvy_q[i][1:0]};
      end
    end
  end

  // Stage C: window rule per point and the area, taken by the loader
  cmd_desc_t decoded;

  always_comb begin
    logic chroma;
    logic signed [CoordW-1:0] width, height, low, high_x, high_y;
    logic [2:0] x_in, y_in;
    logic shift_x, shift_y;
    chroma = (b_cmd_q.op == FmeOpPredChroma);
    width = chroma ? CoordW'(b_cmd_q.w >> 1) : CoordW'(b_cmd_q.w);
    height = chroma ? CoordW'(b_cmd_q.h >> 1) : CoordW'(b_cmd_q.h);
    low = chroma ? CoordW'(1) : CoordW'(3);
    high_x = chroma ? CoordW'(WinWidth / 2 - 2) : CoordW'(WinWidth - 4);
    high_y = chroma ? CoordW'(WinHeight / 2 - 2) : CoordW'(WinHeight - 4);
    for (int i = 0; i < 3; i++) begin
      x_in[i] = ($signed(b_rel_x_q[i]) >= low) && ($signed(b_rel_x_q[i]) + width <= high_x) &&
          !(offset_q.limited && $signed(b_right_q[i]) >= offset_q.limit);
      y_in[i] = ($signed(b_rel_y_q[i]) >= low) && ($signed(b_rel_y_q[i]) + height <= high_y);
    end

    // A point left of or above the window leaves the area one sample in
    shift_x = !chroma && ($signed(b_rel_x_q[0]) < $signed(CoordW'(3)));
    shift_y = !chroma && ($signed(b_rel_y_q[0]) < $signed(CoordW'(3)));

    decoded = '0;
    decoded.seq = b_seq_q;
    decoded.refine = (b_cmd_q.op == FmeOpRefine);
    decoded.chroma = chroma;
    decoded.width = width[5:0];
    decoded.height = height[5:0];
    decoded.blk_x = b_cmd_q.x;
    decoded.blk_y = b_cmd_q.y;
    decoded.bit_depth = b_cmd_q.bit_depth;
    decoded.tile8 = (b_cmd_q.w[2:0] == '0) && (b_cmd_q.h[2:0] == '0);
    decoded.two_cols = !chroma && (b_cmd_q.w > 6'd16);
    decoded.area_w = chroma ? width[5:0] + 6'd3 : width[5:0] + (decoded.refine ? 6'd8 : 6'd7);
    decoded.area_h = chroma ? height[5:0] + 6'd3 : height[5:0] + (decoded.refine ? 6'd8 : 6'd7);
    decoded.groups = chroma ? 4'((height + CoordW'(6)) >>> 2) : 4'((height + CoordW'(8)) >>> 2);
    if (chroma) begin
      decoded.origin_x = WinCoordW'(b_rel_x_q[1] - CoordW'(1));
      decoded.origin_y = WinCoordW'(b_rel_y_q[1] - CoordW'(1));
    end else begin
      decoded.origin_x = WinCoordW'(b_rel_x_q[0] - CoordW'(3) + CoordW'(shift_x));
      decoded.origin_y = WinCoordW'(b_rel_y_q[0] - CoordW'(3) + CoordW'(shift_y));
    end
    for (int j = 0; j < 3; j++) begin
      for (int i = 0; i < 3; i++) begin
        // The offsets are 0 or 1, so their lowest bits are enough
        decoded.points[3*j+i] = '{
            fx: b_frac_x_q[i],
            fy: b_frac_y_q[j],
            ox: !chroma && (b_rel_x_q[i][0] ^ b_rel_x_q[0][0] ^ shift_x),
            oy: !chroma && (b_rel_y_q[j][0] ^ b_rel_y_q[0][0] ^ shift_y)
        };
        decoded.in_mask[3*j+i] = x_in[i] && y_in[j] && (decoded.refine || (3 * j + i == 4));
      end
    end
    if (decoded.in_mask == '0) begin
      decoded.kind = KindNull;
    end else if (b_cmd_q.op == FmeOpSatdLuma || b_cmd_q.op == FmeOpRefine) begin
      decoded.kind = KindSatd;
    end else begin
      decoded.kind = KindPred;
    end
  end

  // Slots and the loader
  logic [Slots-1:0] slot_busy_q;
  cmd_desc_t [Slots-1:0] desc_q;
  logic [Slots-1:0][LoadCntW-1:0] loaded_q;
  logic [SlotW-1:0] next_slot_q;
  logic load_q;
  logic [SlotW-1:0] load_slot_q;
  logic [3:0] group_q;
  logic col_q;
  logic plane_q;
  // The loader reads the area fields of its slot's command
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_desc_t load;
  /* verilator lint_on UNUSEDSIGNAL */
  logic last_col;
  logic last_group;
  logic last_read;

  assign load = desc_q[load_slot_q];
  assign b_take = b_valid_q && (!load_q || last_read) && !slot_busy_q[next_slot_q];
  assign last_col = !load.two_cols || col_q;
  assign last_group = group_q == load.groups - 4'd1;
  assign last_read = last_col && last_group && (!load.chroma || plane_q);

  // Arrivals, two cycles after each read
  logic [1:0] pipe_valid_q;
  logic [1:0][SlotW-1:0] pipe_slot_q;
  logic [1:0] pipe_part_q;
  logic [1:0][3:0] pipe_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      seq_q <= '0;
      open_q <= '0;
      slot_busy_q <= '0;
      next_slot_q <= '0;
      load_q <= 1'b0;
      load_slot_q <= '0;
      group_q <= '0;
      col_q <= 1'b0;
      plane_q <= 1'b0;
      loaded_q <= '0;
      pipe_valid_q <= '0;
    end else if (clear_i) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      seq_q <= '0;
      open_q <= '0;
      slot_busy_q <= '0;
      next_slot_q <= '0;
      load_q <= 1'b0;
      load_slot_q <= '0;
      group_q <= '0;
      col_q <= 1'b0;
      plane_q <= 1'b0;
      loaded_q <= '0;
      pipe_valid_q <= '0;
    end else begin
      open_q <= open_q + (SeqW + 1)'(accept) - (SeqW + 1)'(stat_sent_i);
      if (accept) begin
        seq_q <= seq_q + 1'b1;
        a_valid_q <= 1'b1;
      end else if (a_move) begin
        a_valid_q <= 1'b0;
      end
      if (a_move) begin
        b_valid_q <= 1'b1;
      end else if (b_take) begin
        b_valid_q <= 1'b0;
      end

      for (int s = 0; s < int'(Slots); s++) begin
        if (slot_release_i[s]) begin
          slot_busy_q[s] <= 1'b0;
        end
      end
      if (b_take) begin
        slot_busy_q[next_slot_q] <= 1'b1;
        loaded_q[next_slot_q] <= '0;
        next_slot_q <= next_slot_q + 1'b1;
        load_slot_q <= next_slot_q;
        load_q <= (decoded.kind != KindNull);
        group_q <= '0;
        col_q <= 1'b0;
        plane_q <= 1'b0;
      end else if (load_q) begin
        if (last_read) begin
          load_q <= 1'b0;
        end else if (!last_col) begin
          col_q <= 1'b1;
        end else if (!last_group) begin
          col_q   <= 1'b0;
          group_q <= group_q + 4'd1;
        end else begin
          group_q <= '0;
          plane_q <= 1'b1;
        end
      end

      pipe_valid_q <= {pipe_valid_q[0], load_q};
      if (pipe_valid_q[1]) begin
        loaded_q[pipe_slot_q[1]] <= loaded_q[pipe_slot_q[1]] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_take) begin
      desc_q[next_slot_q] <= decoded;
    end
    pipe_slot_q  <= {pipe_slot_q[0], load_slot_q};
    pipe_part_q  <= {pipe_part_q[0], load.chroma ? plane_q : col_q};
    pipe_group_q <= {pipe_group_q[0], group_q};
  end

  assign ringb_rd_valid_o = load_q;
  assign ringb_rd_o.comp = !load.chroma ? CompY : (plane_q ? CompCr : CompCb);
  assign ringb_rd_o.x = load.origin_x + (col_q ? WinCoordW'(16) : '0);
  assign ringb_rd_o.y = load.origin_y + WinCoordW'({group_q, 2'b00});

  assign area_we_o = pipe_valid_q[1];
  assign area_bank_o = pipe_group_q[1][0];
  assign area_waddr_o = {pipe_slot_q[1], pipe_part_q[1], PairW'(pipe_group_q[1] >> 1)};

  assign slot_busy_o = slot_busy_q;
  assign desc_o = desc_q;
  assign loaded_o = loaded_q;
  assign take_o = b_take;
  assign take_desc_o = decoded;
  assign take_mv_o = b_cmd_q.mv;
  assign busy_o = a_valid_q || b_valid_q || load_q;

  // A soft reset may withdraw a pending command
  logic active;
  assign active = rst_ni && !clear_i;

  `ALR_ASSERT_HANDSHAKE(fme_cmd_hs, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, active)
  // A soft reset returns the tokens to their reset values a cycle before the
  // clear ends the running command, so the check pauses for the clear. The
  // clear is also sampled in the antecedent, because simulators differ on the
  // value that disable iff sees at the edge where a one-cycle clear falls.
  `ALR_ASSERT(fme_place_settled,
              (cmd_valid_i || a_valid_q || b_valid_q) && !clear_i |-> offset_q == offsets(place),
              clk_i, active)
  `ALR_ASSERT(
      fme_cmd_size_legal,
      cmd_valid_i |-> cmd_i.w inside {6'd4, 6'd8, 6'd12, 6'd16, 6'd24, 6'd32} && cmd_i.h inside {6'd4, 6'd8, 6'd12, 6'd16, 6'd24, 6'd32} && (32'(cmd_i.x) + 32'(cmd_i.w) <= 32) && (32'(cmd_i.y) + 32'(cmd_i.h) <= 32))
  `ALR_ASSERT(fme_open_bounded, open_q <= (SeqW + 1)'(RobDepth))
  `ALR_ASSERT(fme_ring_in_window, ringb_rd_valid_o |-> ringb_rd_o.y < WinCoordW'(WinHeight))
  `ALR_ASSERT(fme_slot_free_on_take, b_take |-> !slot_busy_q[next_slot_q])
  `ALR_ASSERT(fme_release_busy, (slot_release_i & ~slot_busy_q) == '0)
  // Data of reads made before a soft reset may still arrive and is dropped
  `ALR_ASSERT(fme_ring_data_expected, pipe_valid_q[1] |-> ringb_data_valid_i)
  `ALR_ASSERT_KNOWN(fme_ring_valid_known, ringb_rd_valid_o)

endmodule
