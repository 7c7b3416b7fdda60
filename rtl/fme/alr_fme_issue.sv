// Command decoder and ring B request issuer of alr_fme. A command is checked
// against the window, then walked as ring B segments, four rows at a time and
// for wide luma blocks two sixteen-column strips per row group. A command
// outside the window becomes a single empty slot that only carries its
// result. A refinement command is walked as nine SATD points one after
// another, each with its own window check. Requests go out only while the
// return queue has room for them.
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
    input logic       src_ready_i,

    input  logic     cmd_valid_i,
    output logic     cmd_ready_o,
    input  fme_cmd_t cmd_i,

    // Room in the return queue, and a result sent
    input logic credit_i,
    input logic stat_sent_i,

    output logic            ringb_rd_valid_o,
    output ringb_rd_t       ringb_rd_o,
    output logic            slot_valid_o,
    output seg_tag_t        slot_tag_o,
    output logic      [1:0] inflight_o
);

  localparam int unsigned CoordW = 14;

  typedef struct packed {
    kind_e                kind;
    logic                 chroma;
    logic [WinCoordW-1:0] origin_x;
    logic [WinCoordW-1:0] origin_y;
    logic [3:0]           fetch_groups;
    logic                 strips_two;
    logic [5:0]           width;
    logic [5:0]           height;
    logic [2:0]           frac_x;
    logic [2:0]           frac_y;
    logic [3:0]           bit_depth;
    logic [4:0]           blk_x;
    logic [4:0]           blk_y;
    logic                 tile8;
    mv_t                  mv;
  } decoded_t;

  // Window check and geometry
  typedef struct packed {
    logic signed [12:0] win_x;
    logic signed [12:0] win_y;
    logic signed [12:0] refresh_limit_x;
    logic               refresh_limited;
    logic [CtuColW-1:0] ctu_x;
    logic [CtuRowW-1:0] ctu_y;
  } place_t;

  // Offsets of the CTU against its window, so that a command's window
  // check adds its own position to one registered constant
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

  // The refinement step is read where the points are made
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic decoded_t decode(input fme_cmd_t cmd, input offset_t offset);
    decoded_t d;
    logic signed [CoordW-1:0] blk_x, blk_y, rel_x, rel_y, right;
    logic signed [CoordW-1:0] width, height;
    logic in_window;
    d.chroma    = (cmd.op == FmeOpPredChroma);
    d.bit_depth = cmd.bit_depth;
    d.blk_x     = cmd.x;
    d.blk_y     = cmd.y;
    d.tile8     = (cmd.w[2:0] == '0) && (cmd.h[2:0] == '0);
    d.mv        = cmd.mv;
    width       = d.chroma ? CoordW'(cmd.w >> 1) : CoordW'(cmd.w);
    height      = d.chroma ? CoordW'(cmd.h >> 1) : CoordW'(cmd.h);
    if (d.chroma) begin
      blk_x = CoordW'(cmd.x >> 1) + CoordW'(cmd.mv.x >>> 3);
      blk_y = CoordW'(cmd.y >> 1) + CoordW'(cmd.mv.y >>> 3);
      rel_x = blk_x + offset.chroma_x;
      rel_y = blk_y + offset.chroma_y;
      right = ((blk_x + width + offset.chroma_right) <<< 1) + CoordW'(1);
      in_window = (rel_x >= 1) && (rel_x + width + 2 <= 52) && (rel_y >= 1)
          && (rel_y + height + 2 <= 36);
      d.frac_x = cmd.mv.x[2:0];
      d.frac_y = cmd.mv.y[2:0];
      d.origin_x = WinCoordW'(rel_x - 1);
      d.origin_y = WinCoordW'(rel_y - 1);
      d.fetch_groups = 4'((height + CoordW'(3)) >>> 2) + 4'd1;
    end else begin
      blk_x = CoordW'(cmd.x) + CoordW'(cmd.mv.x >>> 2);
      blk_y = CoordW'(cmd.y) + CoordW'(cmd.mv.y >>> 2);
      rel_x = blk_x + offset.luma_x;
      rel_y = blk_y + offset.luma_y;
      right = blk_x + width + offset.luma_right;
      in_window = (rel_x >= 3) && (rel_x + width + 4 <= 104) && (rel_y >= 3)
          && (rel_y + height + 4 <= 72);
      d.frac_x = {1'b0, cmd.mv.x[1:0]};
      d.frac_y = {1'b0, cmd.mv.y[1:0]};
      d.origin_x = WinCoordW'(rel_x - 3);
      d.origin_y = WinCoordW'(rel_y - 3);
      d.fetch_groups = 4'((height + CoordW'(3)) >>> 2) + 4'd2;
    end
    if (offset.limited && right >= offset.limit) begin
      in_window = 1'b0;
    end
    d.width      = width[5:0];
    d.height     = height[5:0];
    d.strips_two = !d.chroma && (width > 16);
    if (!in_window) begin
      d.kind = KindNull;
    end else if (cmd.op == FmeOpSatdLuma) begin
      d.kind = KindSatd;
    end else begin
      d.kind = KindPred;
    end
    return d;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Refinement point k as a SATD command at mv + step·(dx, dy)
  function automatic fme_cmd_t refine_point(input fme_cmd_t cmd, input logic [3:0] k);
    fme_cmd_t p;
    logic signed [15:0] step;
    logic signed [15:0] dx, dy;
    step = cmd.quarter_step ? 16'sd1 : 16'sd2;
    case (k)
      4'd0, 4'd3, 4'd6: dx = -step;
      4'd2, 4'd5, 4'd8: dx = step;
      default: dx = '0;
    endcase
    case (k)
      4'd0, 4'd1, 4'd2: dy = -step;
      4'd6, 4'd7, 4'd8: dy = step;
      default: dy = '0;
    endcase
    p = cmd;
    p.op = FmeOpSatdLuma;
    p.mv.x = cmd.mv.x + dx;
    p.mv.y = cmd.mv.y + dy;
    return p;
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
                          info_i.refresh_edge,
                          token_i.valid, token_i.ctu_idx, token_i.row_first, token_i.row_last,
                          token_i.frame_first, token_i.frame_last, token_i.src_bank,
                          token_i.sres_bank, token_i.rec_bank, token_i.syn_bank,
                          token_i.sao_bank};

  // The place changes with the S2 token, cycles before the first command
  always_ff @(posedge clk_i) begin
    offset_q <= offsets(place);
  end

  decoded_t dec_q;
  logic busy_q;
  logic [SeqW-1:0] seq_q;
  logic [2:0] open_q;
  logic phase_q;
  logic [3:0] group_q;
  logic strip_q;
  logic refine_q;
  logic [3:0] point_q;
  logic center_in_q;
  fme_cmd_t refine_cmd_q;
  logic slot;
  logic last_strip;
  logic last_group;
  logic last_phase;
  logic last_point;
  logic last_slot;
  logic next_point;
  logic start_ok;
  fme_cmd_t accept_cmd;
  decoded_t accept_dec;
  decoded_t point_dec;

  assign last_strip = !dec_q.strips_two || strip_q || (dec_q.kind == KindNull);
  assign last_group = (dec_q.kind == KindNull) || (group_q == dec_q.fetch_groups - 4'd1);
  assign last_phase = !dec_q.chroma || (dec_q.kind == KindNull) || phase_q;
  assign last_point = last_strip && last_group && last_phase;
  assign last_slot = last_point && (!refine_q || point_q == 4'(RefinePoints - 1));
  assign next_point = slot && last_point && !last_slot;
  assign start_ok = (dec_q.kind != KindSatd) || src_ready_i;
  assign slot = busy_q && credit_i && start_ok;
  assign cmd_ready_o = (!busy_q || (slot && last_slot)) && (open_q < 3'(RobDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      seq_q <= '0;
      open_q <= '0;
      phase_q <= 1'b0;
      group_q <= '0;
      strip_q <= 1'b0;
      refine_q <= 1'b0;
      point_q <= '0;
    end else if (clear_i) begin
      busy_q <= 1'b0;
      seq_q <= '0;
      open_q <= '0;
      phase_q <= 1'b0;
      group_q <= '0;
      strip_q <= 1'b0;
      refine_q <= 1'b0;
      point_q <= '0;
    end else begin
      open_q <= open_q + 3'(cmd_valid_i && cmd_ready_o) - 3'(stat_sent_i);
      if (cmd_valid_i && cmd_ready_o) begin
        busy_q   <= 1'b1;
        phase_q  <= 1'b0;
        group_q  <= '0;
        strip_q  <= 1'b0;
        refine_q <= (cmd_i.op == FmeOpRefine);
        point_q  <= '0;
      end else if (slot) begin
        if (last_slot) begin
          busy_q <= 1'b0;
        end else if (last_point) begin
          strip_q <= 1'b0;
          group_q <= '0;
          point_q <= point_q + 4'd1;
        end else if (!last_strip) begin
          strip_q <= 1'b1;
        end else if (!last_group) begin
          strip_q <= 1'b0;
          group_q <= group_q + 1'b1;
        end else begin
          strip_q <= 1'b0;
          group_q <= '0;
          phase_q <= 1'b1;
        end
      end
      if (slot && last_slot) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  // A refinement reports the vector and window flag of its centre
  assign accept_cmd = (cmd_i.op == FmeOpRefine) ? refine_point(cmd_i, '0) : cmd_i;

  always_comb begin
    accept_dec = decode(accept_cmd, offset_q);
    accept_dec.mv = cmd_i.mv;
    point_dec = decode(refine_point(refine_cmd_q, point_q + 4'd1), offset_q);
    point_dec.mv = refine_cmd_q.mv;
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i && cmd_ready_o) begin
      dec_q <= accept_dec;
      refine_cmd_q <= cmd_i;
    end else if (next_point) begin
      dec_q <= point_dec;
    end
    if (next_point && point_q == 4'd3) begin
      center_in_q <= (point_dec.kind != KindNull);
    end
  end

  // Ring request and the tag that waits for its data
  seg_tag_t tag;

  always_comb begin
    logic [4:0] strip_width;
    strip_width = strip_q ? 5'(dec_q.width - 6'd16) : ((dec_q.width > 6'd16) ? 5'd16 : 5'(dec_q.width));
    tag.seq = seq_q;
    tag.kind = dec_q.kind;
    tag.chroma = dec_q.chroma;
    tag.second = phase_q;
    tag.strip = strip_q;
    tag.strips_two = dec_q.strips_two;
    tag.group = group_q;
    tag.lag_two = !dec_q.chroma;
    tag.strip_width = strip_width;
    tag.width = dec_q.width;
    tag.height = dec_q.height;
    tag.frac_x = dec_q.frac_x;
    tag.frac_y = dec_q.frac_y;
    tag.bit_depth = dec_q.bit_depth;
    tag.blk_x = dec_q.blk_x;
    tag.blk_y = dec_q.blk_y;
    tag.tile8 = dec_q.tile8;
    tag.last_of_block = last_strip && last_group;
    tag.last_of_cmd = last_slot;
    tag.refine = refine_q;
    tag.point = point_q;
    tag.last_of_point = last_point;
    tag.center_in = center_in_q;
    tag.mv = dec_q.mv;
  end

  assign ringb_rd_valid_o = slot && (dec_q.kind != KindNull);
  assign ringb_rd_o.comp = !dec_q.chroma ? CompY : (phase_q ? CompCr : CompCb);
  assign ringb_rd_o.x = dec_q.origin_x + (strip_q ? WinCoordW'(16) : '0);
  assign ringb_rd_o.y = dec_q.origin_y + WinCoordW'({group_q, 2'b00});

  logic [1:0] pipe_valid_q;
  seg_tag_t [1:0] pipe_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else if (clear_i) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[0], slot};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_tag_q <= {pipe_tag_q[0], tag};
  end

  assign slot_valid_o = pipe_valid_q[1];
  assign inflight_o   = 2'(pipe_valid_q[0]) + 2'(pipe_valid_q[1]);
  assign slot_tag_o   = pipe_tag_q[1];

  // A soft reset may withdraw a pending command
  logic active;
  assign active = rst_ni && !clear_i;

  `ALR_ASSERT_HANDSHAKE(fme_cmd_hs, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, active)
  // A soft reset returns the tokens to their reset values a cycle before the
  // clear ends the running command, so the check pauses for the clear. The
  // clear is also sampled in the antecedent, because simulators differ on the
  // value that disable iff sees at the edge where a one-cycle clear falls.
  `ALR_ASSERT(fme_place_settled,
              (cmd_valid_i || busy_q) && !clear_i |-> offset_q == offsets(place), clk_i, active)
  `ALR_ASSERT(
      fme_cmd_size_legal,
      cmd_valid_i |-> cmd_i.w inside {6'd4, 6'd8, 6'd12, 6'd16, 6'd24, 6'd32} && cmd_i.h inside {6'd4, 6'd8, 6'd12, 6'd16, 6'd24, 6'd32} && (32'(cmd_i.x) + 32'(cmd_i.w) <= 32) && (32'(cmd_i.y) + 32'(cmd_i.h) <= 32))
  `ALR_ASSERT(fme_open_bounded, open_q <= 3'(RobDepth))
  `ALR_ASSERT(fme_ring_in_window, ringb_rd_valid_o |-> ringb_rd_o.y < WinCoordW'(WinHeight))
  `ALR_ASSERT_KNOWN(fme_ring_valid_known, ringb_rd_valid_o)

endmodule
