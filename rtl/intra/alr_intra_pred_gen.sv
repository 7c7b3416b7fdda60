// Beat generator of the intra prediction engine. It holds the prepared
// context of one command and sends one beat of 32 samples per cycle: the
// first stage finds, for every lane, the two reference samples and weight
// of the angular modes and the side samples of planar and the edge filters,
// the second stage forms the prediction. A new context is taken in the
// cycle the last beat of the current one starts.
`include "alr_assert.svh"

module alr_intra_pred_gen
  import alr_pkg::*;
  import alr_intra_pred_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clear_i,
    input  logic       ctx_valid_i,
    output logic       ctx_ready_o,
    input  ipred_ctx_t ctx_i,
    output logic       beat_valid_o,
    output pred_beat_t beat_o,
    output logic       beat_last_o
);

  localparam int unsigned Lanes = CtuSize;
  localparam int unsigned WideW = PixW + 8;

  // Current context and beat counter
  ipred_ctx_t ctx_q;
  logic active_q;
  logic [4:0] beat_q;
  logic [4:0] last_beat;
  logic start;
  logic final_beat;

  always_comb begin
    case (ctx_q.log2_size)
      3'd5: last_beat = 5'd31;
      3'd4: last_beat = 5'd7;
      3'd3: last_beat = 5'd1;
      default: last_beat = 5'd0;
    endcase
  end
  assign final_beat = active_q && (beat_q == last_beat);
  assign ctx_ready_o = !active_q || final_beat;
  assign start = ctx_valid_i && ctx_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      beat_q   <= '0;
    end else if (clear_i) begin
      active_q <= 1'b0;
      beat_q   <= '0;
    end else if (start) begin
      active_q <= 1'b1;
      beat_q   <= '0;
    end else if (final_beat) begin
      active_q <= 1'b0;
      beat_q   <= '0;
    end else if (active_q) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      ctx_q <= ctx_i;
    end
  end

  // Stage 1: per-lane operands
  typedef enum logic [1:0] {
    KindAngular,
    KindPlanar,
    KindDc
  } kind_e;

  typedef struct packed {
    logic [PixW-1:0] ref_a;
    logic [PixW-1:0] ref_b;
    logic [4:0]      weight;
    logic [PixW-1:0] left;
    logic [PixW-1:0] top;
    logic [4:0]      x;
    logic [4:0]      y;
  } lane_op_t;

  lane_op_t [Lanes-1:0] op_q;
  logic op_valid_q;
  logic op_last_q;
  kind_e kind_q;
  logic [2:0] log2_q;
  logic [5:0] mode_q;
  logic edge_q;
  logic [3:0] bit_depth_q;
  logic [PixW-1:0] dc_q;
  logic [PixW-1:0] corner_q, top_right_q, bottom_left_q, top0_q, left0_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else if (clear_i) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= active_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (active_q) begin
      int size;
      logic signed [6:0] angle;
      size  = 1 << ctx_q.log2_size;
      angle = pred_angle(ctx_q.mode);
      op_last_q <= final_beat;
      kind_q <= (ctx_q.mode == 6'd0) ? KindPlanar : (ctx_q.mode == 6'd1) ? KindDc : KindAngular;
      log2_q <= ctx_q.log2_size;
      mode_q <= ctx_q.mode;
      edge_q <= ctx_q.comp_luma && (ctx_q.log2_size != 3'd5);
      bit_depth_q <= ctx_q.bit_depth;
      dc_q <= ctx_q.dc;
      corner_q <= ctx_q.side[NbrCorner];
      top0_q <= ctx_q.side[NbrCorner+1];
      left0_q <= ctx_q.side[NbrCorner-1];
      top_right_q <= ctx_q.side[int'(NbrCorner)+1+size];
      bottom_left_q <= ctx_q.side[int'(NbrCorner)-1-size];
      for (int l = 0; l < Lanes; l++) begin
        int index;
        int x;
        int y;
        int along;
        int across;
        int position;
        int ref_index;
        index = int'(beat_q) * Lanes + l;
        x = index & (size - 1);
        y = index >> ctx_q.log2_size;
        if (y >= size) begin
          y = size - 1;
        end
        along = (ctx_q.mode >= 6'd18) ? x : y;
        across = (ctx_q.mode >= 6'd18) ? y : x;
        position = (across + 1) * int'(angle);
        ref_index = along + (position >>> 5) + 1 + int'(RefLow);
        op_q[l].ref_a  <= ctx_q.main[ref_index];
        op_q[l].ref_b  <= (ref_index + 1 < int'(RefLen)) ? ctx_q.main[ref_index+1] : '0;
        op_q[l].weight <= 5'(position & 31);
        op_q[l].left   <= ctx_q.side[int'(NbrCorner)-1-y];
        op_q[l].top    <= ctx_q.side[int'(NbrCorner)+1+x];
        op_q[l].x      <= 5'(x);
        op_q[l].y      <= 5'(y);
      end
    end
  end

  // Stage 2: prediction
  pred_beat_t beat_q2;
  logic beat_valid_q;
  logic beat_last_q;

  function automatic logic [PixW-1:0] clip_pixel(input logic signed [WideW-1:0] value,
                                                 input logic [3:0] bit_depth);
    logic signed [WideW-1:0] max_value;
    max_value = (WideW'(1) <<< bit_depth) - 1;
    if (value < 0) begin
      return '0;
    end else if (value > max_value) begin
      return PixW'(max_value);
    end
    return PixW'(value);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else if (clear_i) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= op_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_valid_q) begin
      int size;
      size = 1 << log2_q;
      beat_last_q <= op_last_q;
      for (int l = 0; l < Lanes; l++) begin
        logic [PixW-1:0] value;
        logic [WideW-1:0] wide;
        logic signed [WideW-1:0] signed_value;
        lane_op_t op;
        op = op_q[l];
        case (kind_q)
          KindPlanar: begin
            wide = WideW'(size - 1 - int'(op.x)) * WideW'(op.left)
                + WideW'(int'(op.x) + 1) * WideW'(top_right_q)
                + WideW'(size - 1 - int'(op.y)) * WideW'(op.top)
                + WideW'(int'(op.y) + 1) * WideW'(bottom_left_q) + WideW'(size);
            value = PixW'(wide >> (log2_q + 3'd1));
          end
          KindDc: begin
            value = dc_q;
            if (edge_q) begin
              if (op.x == '0 && op.y == '0) begin
                wide  = WideW'(left0_q) + (WideW'(dc_q) << 1) + WideW'(top0_q) + WideW'(2);
                value = PixW'(wide >> 2);
              end else if (op.y == '0) begin
                wide  = WideW'(op.top) + WideW'(3) * WideW'(dc_q) + WideW'(2);
                value = PixW'(wide >> 2);
              end else if (op.x == '0) begin
                wide  = WideW'(op.left) + WideW'(3) * WideW'(dc_q) + WideW'(2);
                value = PixW'(wide >> 2);
              end
            end
          end
          default: begin
            wide = WideW'(32 - int'(op.weight)) * WideW'(op.ref_a)
                + WideW'(op.weight) * WideW'(op.ref_b) + WideW'(16);
            value = PixW'(wide >> 5);
            // Gradient correction on the first column or row of pure vertical and horizontal
            if (edge_q && mode_q == 6'd26 && op.x == '0) begin
              signed_value = $signed(WideW'(top0_q)) +
                  ($signed(WideW'(op.left) - WideW'(corner_q)) >>> 1);
              value = clip_pixel(signed_value, bit_depth_q);
            end else if (edge_q && mode_q == 6'd10 && op.y == '0) begin
              signed_value = $signed(WideW'(left0_q)) +
                  ($signed(WideW'(op.top) - WideW'(corner_q)) >>> 1);
              value = clip_pixel(signed_value, bit_depth_q);
            end
          end
        endcase
        beat_q2[l] <= (l < size * size) ? value : '0;
      end
    end
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_o = beat_q2;
  assign beat_last_o = beat_valid_q && beat_last_q;

  `ALR_ASSERT_KNOWN(gen_ctx_valid_known, ctx_valid_i)
  `ALR_ASSERT(gen_mode_legal, ctx_valid_i |-> ctx_i.mode <= 6'd34)
  `ALR_COVER(gen_back_to_back, start && active_q)

endmodule
