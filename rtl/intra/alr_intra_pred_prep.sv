// Neighbour preparation of the intra prediction engine, one command per
// stage: substitution of unavailable samples by a two-way prefix scan,
// then the smoothing filter (or strong smoothing at 32x32), then the main
// reference of the angular modes with its projected extension and the DC
// value. Each stage holds its command until the next one is free.
`include "alr_assert.svh"

module alr_intra_pred_prep
  import alr_pkg::*;
  import alr_intra_pred_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clear_i,
    input  logic       in_valid_i,
    output logic       in_ready_o,
    input  ipred_cmd_t in_i,
    output logic       out_valid_o,
    input  logic       out_ready_i,
    output ipred_ctx_t out_o
);

  localparam int unsigned Stages = 4;
  localparam int unsigned Levels = 8;
  localparam int unsigned SumW = PixW + 6;
  localparam int unsigned PartW = PixW + 3;

  typedef struct packed {
    logic       comp_luma;
    logic [2:0] log2_size;
    logic [5:0] mode;
    logic [3:0] bit_depth;
  } info_t;

  logic  [Stages-1:0] valid_q;
  logic  [Stages-1:0] move;
  info_t [Stages-1:0] info_q;

  // Elastic stage control
  always_comb begin
    move[Stages-1] = valid_q[Stages-1] && out_ready_i;
    for (int s = Stages - 2; s >= 0; s--) begin
      move[s] = valid_q[s] && (!valid_q[s+1] || move[s+1]);
    end
  end

  assign in_ready_o  = !valid_q[0] || move[0];
  assign out_valid_o = valid_q[Stages-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      if (in_ready_o) begin
        valid_q[0] <= in_valid_i;
      end
      for (int s = 1; s < Stages; s++) begin
        if (!valid_q[s] || move[s]) begin
          valid_q[s] <= move[s-1];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) begin
      info_q[0].comp_luma <= (in_i.comp == CompY);
      info_q[0].log2_size <= in_i.log2_size;
      info_q[0].mode      <= in_i.mode;
      info_q[0].bit_depth <= in_i.bit_depth;
    end
    for (int s = 1; s < Stages; s++) begin
      if (move[s-1]) begin
        info_q[s] <= info_q[s-1];
      end
    end
  end

  // The refresh hint is for alr_md's mode choice, not for prediction
  logic unused_no_right_edge;
  assign unused_no_right_edge = in_i.no_right_edge;

  // Stage 0: command, with neighbours outside the block's span marked absent
  nbr_vec_t nbr_q;
  logic [IntraNbrLen-1:0] avail_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) begin
      nbr_q <= in_i.nbr;
      for (int i = 0; i < IntraNbrLen; i++) begin
        avail_q[i] <= in_i.avail[i] && ((i >= int'(NbrCorner) - (2 << in_i.log2_size))
            && (i <= int'(NbrCorner) + (2 << in_i.log2_size)));
      end
    end
  end

  // Stage 1: substitution
  nbr_vec_t sub_d, sub_q;

  always_comb begin
    nbr_vec_t fwd_val, bwd_val;
    logic [IntraNbrLen-1:0] fwd_ok, bwd_ok;
    fwd_val = nbr_q;
    bwd_val = nbr_q;
    fwd_ok  = avail_q;
    bwd_ok  = avail_q;
    for (int level = 0; level < Levels; level++) begin
      nbr_vec_t fwd_next, bwd_next;
      logic [IntraNbrLen-1:0] fwd_ok_next, bwd_ok_next;
      fwd_next = fwd_val;
      bwd_next = bwd_val;
      fwd_ok_next = fwd_ok;
      bwd_ok_next = bwd_ok;
      for (int i = 0; i < IntraNbrLen; i++) begin
        int step;
        step = 1 << level;
        if (i >= step && !fwd_ok[i] && fwd_ok[i-step]) begin
          fwd_next[i] = fwd_val[i-step];
          fwd_ok_next[i] = 1'b1;
        end
        if (i + step < IntraNbrLen && !bwd_ok[i] && bwd_ok[i+step]) begin
          bwd_next[i] = bwd_val[i+step];
          bwd_ok_next[i] = 1'b1;
        end
      end
      fwd_val = fwd_next;
      bwd_val = bwd_next;
      fwd_ok  = fwd_ok_next;
      bwd_ok  = bwd_ok_next;
    end
    for (int i = 0; i < IntraNbrLen; i++) begin
      if (fwd_ok[i]) begin
        sub_d[i] = fwd_val[i];
      end else if (bwd_ok[i]) begin
        sub_d[i] = bwd_val[i];
      end else begin
        sub_d[i] = PixW'(1) << (info_q[0].bit_depth - 4'd1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (move[0]) begin
      sub_q <= sub_d;
    end
  end

  // Stage 2: smoothing and partial DC sums
  nbr_vec_t filt_d, filt_q;
  logic [7:0][PartW-1:0] dc_part_d, dc_part_q;

  always_comb begin
    info_t info;
    int size;
    int low;
    int high;
    int dist_ver_hor;
    int threshold;
    logic filter;
    logic strong_smooth;
    logic [PixW+1:0] limit;
    logic signed [PixW+2:0] curve_top, curve_left;
    logic signed [PixW+7:0] slope_left, slope_top;
    info = info_q[1];
    size = 1 << info.log2_size;
    low = int'(NbrCorner) - 2 * size;
    high = int'(NbrCorner) + 2 * size;
    dist_ver_hor = int'(info.mode) - 26;
    if (dist_ver_hor < 0) dist_ver_hor = -dist_ver_hor;
    threshold = int'(info.mode) - 10;
    if (threshold < 0) threshold = -threshold;
    if (threshold < dist_ver_hor) dist_ver_hor = threshold;
    case (info.log2_size)
      3'd3: threshold = 7;
      3'd4: threshold = 1;
      default: threshold = 0;
    endcase
    filter = info.comp_luma && (info.mode != 6'd1) && (info.log2_size != 3'd2)
        && (dist_ver_hor > threshold);

    limit = (PixW + 2)'(1) << (info.bit_depth - 4'd5);
    curve_top = (PixW + 3)'(sub_q[NbrCorner]) + (PixW + 3)'(sub_q[NbrCorner+64])
        - ((PixW + 3)'(sub_q[NbrCorner+32]) << 1);
    curve_left = (PixW + 3)'(sub_q[NbrCorner]) + (PixW + 3)'(sub_q[NbrCorner-64])
        - ((PixW + 3)'(sub_q[NbrCorner-32]) << 1);
    if (curve_top < 0) curve_top = -curve_top;
    if (curve_left < 0) curve_left = -curve_left;
    strong_smooth = (info.log2_size == 3'd5) && (curve_top < $signed({1'b0, limit})) &&
        (curve_left < $signed({1'b0, limit}));

    slope_left = (PixW + 8)'(sub_q[0]) - (PixW + 8)'(sub_q[NbrCorner]);
    slope_top = (PixW + 8)'(sub_q[IntraNbrLen-1]) - (PixW + 8)'(sub_q[NbrCorner]);

    filt_d = sub_q;
    if (filter) begin
      for (int i = 1; i < IntraNbrLen - 1; i++) begin
        if (i > low && i < high) begin
          if (strong_smooth) begin
            // (64 - d) * corner + d * end, written as corner plus d times
            // the slope, so that each entry is one constant multiply
            logic [6:0] distance;
            logic signed [PixW+7:0] step;
            distance = 7'((i < int'(NbrCorner)) ? int'(NbrCorner) - i : i - int'(NbrCorner));
            step = (PixW + 8)'(distance) * ((i < int'(NbrCorner)) ? slope_left : slope_top)
                + (PixW + 8)'(32);
            filt_d[i] = PixW'((PixW + 8)'(sub_q[NbrCorner]) + (step >>> 6));
          end else begin
            logic [PixW+1:0] smooth;
            smooth = (PixW + 2)'(sub_q[i-1]) + ((PixW + 2)'(sub_q[i]) << 1)
                + (PixW + 2)'(sub_q[i+1]) + (PixW + 2)'(2);
            filt_d[i] = PixW'(smooth >> 2);
          end
        end
      end
    end

    for (int g = 0; g < 8; g++) begin
      dc_part_d[g] = '0;
      for (int k = 0; k < 8; k++) begin
        int offset;
        offset = 8 * (g % 4) + k;
        if (offset < size) begin
          dc_part_d[g] = dc_part_d[g] + PartW'(g < 4 ? sub_q[NbrCorner+1+offset]
                                                : sub_q[NbrCorner-1-offset]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (move[1]) begin
      filt_q    <= filt_d;
      dc_part_q <= dc_part_d;
    end
  end

  // Stage 3: main reference with its projection, and the DC value
  ref_vec_t main_d;
  logic [PixW-1:0] dc_d;

  always_comb begin
    logic vertical;
    logic [2:0] log2_size;
    logic signed [13:0] inverse;
    logic [SumW:0] dc_sum;
    vertical  = (info_q[2].mode >= 6'd18);
    log2_size = info_q[2].log2_size;
    inverse   = inv_angle(info_q[2].mode);
    for (int k = 0; k < int'(RefLen); k++) begin
      int r;
      int projected;
      int index;
      logic [6:0] pick;
      r = k - int'(RefLow);
      projected = (r * int'(inverse) + 128) >>> 8;
      if (r >= 0) begin
        index = vertical ? int'(NbrCorner) + r : int'(NbrCorner) - r;
      end else begin
        index = vertical ? int'(NbrCorner) - projected : int'(NbrCorner) + projected;
      end
      // Past either end the last neighbour stands in; the 7-bit pick cannot leave filt_q
      pick = 7'(index);
      main_d[k] = (index < 0) ? filt_q[0] :
                  (index >= int'(IntraNbrLen) - 1) ? filt_q[IntraNbrLen-1] : filt_q[pick];
    end

    dc_sum = (SumW + 1)'(1) << log2_size;
    for (int g = 0; g < 8; g++) begin
      dc_sum = dc_sum + (SumW + 1)'(dc_part_q[g]);
    end
    dc_d = PixW'(dc_sum >> (log2_size + 3'd1));
  end

  ref_vec_t main_q;
  side_vec_t side_q;
  logic [PixW-1:0] dc_q;

  always_ff @(posedge clk_i) begin
    if (move[2]) begin
      main_q <= main_d;
      side_q <= filt_q[SideLow+:SideLen];
      dc_q   <= dc_d;
    end
  end

  always_comb begin
    out_o.main      = main_q;
    out_o.side      = side_q;
    out_o.dc        = dc_q;
    out_o.comp_luma = info_q[3].comp_luma;
    out_o.log2_size = info_q[3].log2_size;
    out_o.mode      = info_q[3].mode;
    out_o.bit_depth = info_q[3].bit_depth;
  end

  `ALR_ASSERT_KNOWN(prep_valid_known, in_valid_i)

endmodule
