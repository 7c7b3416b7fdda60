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
  } lane_op_t;

  // Size code of the context. The command's block is 4x4 to 32x32; the generator takes any
  // other code as 4x4, as last_beat does, so that no read leaves the context's vectors.
  function automatic logic [2:0] log2_of(input logic [2:0] log2_size);
    return (log2_size inside {3'd3, 3'd4, 3'd5}) ? log2_size : 3'd2;
  endfunction

  // Column and row of lane l of a beat, in raster order inside the block
  function automatic logic [9:0] lane_xy(input logic [4:0] beat, input logic [4:0] lane,
                                         input logic [2:0] log2);
    logic [9:0] index;
    logic [4:0] mask;
    logic [9:0] row;
    index = {beat, lane};
    mask = 5'((6'd1 << log2) - 6'd1);
    row = index >> log2;
    return {index[4:0] & mask, (row > 10'(mask)) ? mask : row[4:0]};
  endfunction

  lane_op_t [Lanes-1:0] op_q;
  logic op_valid_q;
  logic op_last_q;
  kind_e kind_q;
  logic [2:0] log2_q;
  logic [4:0] beat_op_q;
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
      logic [2:0] log2;
      logic signed [6:0] angle;
      logic [127:0][PixW-1:0] main_pad;
      log2  = log2_of(ctx_q.log2_size);
      // Lanes read main[1] to main[96]; the entries past the end read 0
      main_pad = (128 * PixW)'(ctx_q.main);
      angle = pred_angle(ctx_q.mode);
      op_last_q <= final_beat;
      kind_q <= (ctx_q.mode == 6'd0) ? KindPlanar : (ctx_q.mode == 6'd1) ? KindDc : KindAngular;
      log2_q <= log2;
      beat_op_q <= beat_q;
      mode_q <= ctx_q.mode;
      edge_q <= ctx_q.comp_luma && (log2 != 3'd5);
      bit_depth_q <= ctx_q.bit_depth;
      dc_q <= ctx_q.dc;
      corner_q <= ctx_q.side[SideCorner];
      top0_q <= ctx_q.side[SideCorner+1];
      left0_q <= ctx_q.side[SideCorner-1];
      // Planar's p[N][-1] and p[-1][N], one pair of fixed places per size
      case (log2)
        3'd5: begin
          top_right_q <= ctx_q.side[SideCorner+33];
          bottom_left_q <= ctx_q.side[SideCorner-33];
        end
        3'd4: begin
          top_right_q <= ctx_q.side[SideCorner+17];
          bottom_left_q <= ctx_q.side[SideCorner-17];
        end
        3'd3: begin
          top_right_q <= ctx_q.side[SideCorner+9];
          bottom_left_q <= ctx_q.side[SideCorner-9];
        end
        default: begin
          top_right_q <= ctx_q.side[SideCorner+5];
          bottom_left_q <= ctx_q.side[SideCorner-5];
        end
      endcase
      for (int l = 0; l < Lanes; l++) begin
        logic [4:0] x;
        logic [4:0] y;
        int along;
        int across;
        int position;
        logic [6:0] ref_index;
        {x, y} = lane_xy(beat_q, 5'(l), log2);
        along = (ctx_q.mode >= 6'd18) ? int'(x) : int'(y);
        across = (ctx_q.mode >= 6'd18) ? int'(y) : int'(x);
        position = (across + 1) * int'(angle);
        ref_index = 7'(along + (position >>> 5) + 1 + int'(RefLow));
        op_q[l].ref_a  <= main_pad[ref_index];
        op_q[l].ref_b  <= main_pad[ref_index+7'd1];
        op_q[l].weight <= 5'(position & 31);
        op_q[l].left   <= ctx_q.side[6'(SideCorner-1)-6'(y)];
        op_q[l].top    <= ctx_q.side[7'(SideCorner+1)+7'(x)];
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
        logic [4:0] x;
        logic [4:0] y;
        op = op_q[l];
        {x, y} = lane_xy(beat_op_q, 5'(l), log2_q);
        case (kind_q)
          KindPlanar: begin
            wide = WideW'(size - 1 - int'(x)) * WideW'(op.left)
                + WideW'(int'(x) + 1) * WideW'(top_right_q)
                + WideW'(size - 1 - int'(y)) * WideW'(op.top)
                + WideW'(int'(y) + 1) * WideW'(bottom_left_q) + WideW'(size);
            value = PixW'(wide >> (log2_q + 3'd1));
          end
          KindDc: begin
            value = dc_q;
            if (edge_q) begin
              if (x == '0 && y == '0) begin
                wide  = WideW'(left0_q) + (WideW'(dc_q) << 1) + WideW'(top0_q) + WideW'(2);
                value = PixW'(wide >> 2);
              end else if (y == '0) begin
                wide  = WideW'(op.top) + WideW'(3) * WideW'(dc_q) + WideW'(2);
                value = PixW'(wide >> 2);
              end else if (x == '0) begin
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
            if (edge_q && mode_q == 6'd26 && x == '0) begin
              signed_value = $signed(WideW'(top0_q)) +
                  ($signed(WideW'(op.left) - WideW'(corner_q)) >>> 1);
              value = clip_pixel(signed_value, bit_depth_q);
            end else if (edge_q && mode_q == 6'd10 && y == '0) begin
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
