// Search predictor of the CTU in S0. The integer parts of the IME vectors are
// kept per column for two CTU rows in a small register file. On start the
// three neighbours above are read one per cycle, combined (median, mean toward
// zero, or the single one) and clamped so the window stays inside the padded
// picture and, in the refreshed area, left of the refresh limit.
`include "alr_assert.svh"

module alr_fetch_pmv
  import alr_pkg::*;
  import alr_fetch_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      clear_i,
    input logic                      frame_start_i,
    input logic        [PicDimW-1:0] width_i,
    input logic        [PicDimW-1:0] height_i,
    input logic        [CtuColW-1:0] ctu_cols_i,
    input logic                      idr_i,
    input logic                      limited_i,
    input logic signed [       12:0] limit_x_i,

    // Vectors of the CTU in S1
    input ctu_token_t token_s1_i,
    input logic       ime_res_valid_i,
    input mv_t        ime_ctu_mv_i,

    // Predictor of the CTU in S0
    input  logic               start_i,
    input  logic [CtuColW-1:0] ctu_x_i,
    input  logic [CtuRowW-1:0] ctu_y_i,
    output logic               valid_o,
    output pos_t               pmv_x_o,
    output pos_t               pmv_y_o,
    output pos_t               win_x_o,
    output pos_t               win_y_o
);

  localparam int unsigned LineDepth = 2 * MaxCtuCols;
  localparam int unsigned LineW = CtuRowW + 2 * MvIntW;

  typedef logic signed [MvIntW-1:0] mv_int_t;

  typedef enum logic [1:0] {
    SIdle,
    SRead,
    SPredict,
    SClamp
  } state_e;

  function automatic pos_t clamp_pos(input pos_t value, input pos_t low, input pos_t high);
    if (value < low) begin
      return low;
    end else if (value > high) begin
      return high;
    end
    return value;
  endfunction

  function automatic mv_int_t median3(input mv_int_t a, input mv_int_t b, input mv_int_t c);
    mv_int_t low;
    mv_int_t high;
    low  = (a < b) ? a : b;
    high = (a < b) ? b : a;
    if (c < low) begin
      return low;
    end else if (c > high) begin
      return high;
    end
    return c;
  endfunction

  function automatic mv_int_t mean_to_zero(input mv_int_t a, input mv_int_t b);
    logic signed [MvIntW:0] sum;
    sum = (MvIntW + 1)'(a) + (MvIntW + 1)'(b);
    if (sum < 0) begin
      sum = sum + 1'b1;
    end
    return MvIntW'(sum >>> 1);
  endfunction

  function automatic logic [6:0] line_index(input logic [6:0] parity_and_column);
    return parity_and_column[6] ? 7'(MaxCtuCols) + 7'(parity_and_column[5:0]) :
        7'(parity_and_column[5:0]);
  endfunction

  state_e                    state_q;
  logic                      limit_q;
  logic signed [       12:0] limit_x_q;
  logic        [CtuColW-1:0] ctu_x_q;
  logic        [CtuRowW-1:0] ctu_y_q;
  pos_t                      ctu_left;
  pos_t                      ctu_top;

  assign ctu_left = pos_t'({ctu_x_q, 5'd0});
  assign ctu_top  = pos_t'({ctu_y_q, 5'd0});

  // Vector line, indexed by row parity and column
  logic [      1:0][63:0] line_valid_q;
  logic                   line_we;
  logic [      6:0]       line_waddr;
  logic [LineW-1:0]       line_wdata;
  logic                   line_re;
  logic [      6:0]       line_raddr;
  logic [LineW-1:0]       line_rdata;

  assign line_we    = ime_res_valid_i && token_s1_i.valid;
  assign line_waddr = {token_s1_i.ctu_y[0], token_s1_i.ctu_x};
  assign line_wdata = {token_s1_i.ctu_y, ime_ctu_mv_i.x[15:2], ime_ctu_mv_i.y[15:2]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= '0;
    end else if (clear_i || frame_start_i) begin
      line_valid_q <= '0;
    end else if (line_we) begin
      line_valid_q[line_waddr[6]][line_waddr[5:0]] <= 1'b1;
    end
  end

  // Odd rows start at entry 60, which keeps the file under 4,096 bits
  alr_ram_1r1w #(
      .Width(LineW),
      .Depth(LineDepth)
  ) u_line (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (line_we),
      .waddr_i(line_index(line_waddr)),
      .wdata_i(line_wdata),
      .re_i   (line_re),
      .raddr_i(line_index(line_raddr)),
      .rdata_o(line_rdata)
  );

  // Neighbours above-left, above and above-right, one read per cycle
  logic        [        1:0] nb_index_q;
  logic signed [CtuColW+1:0] nb_col;
  logic                      nb_geometry_ok;
  logic                      nb_step;
  logic        [        3:0] nb_ask_q;
  logic        [        2:0] nb_ok_q;
  mv_int_t     [        2:0] nb_x_q;
  mv_int_t     [        2:0] nb_y_q;
  logic        [        1:0] nb_rd_index_q;
  logic                      nb_rd_pending_q;
  logic        [CtuRowW-1:0] row_above;

  assign nb_col    = (CtuColW + 2)'(ctu_x_q) + (CtuColW + 2)'(nb_index_q) - 1'b1;
  assign row_above = ctu_y_q - 1'b1;

  // A neighbour counts when it is in the picture, two or more coding indices
  // back, and its vector arrived in this frame
  always_comb begin
    nb_geometry_ok = (ctu_y_q != '0) && !idr_i && (nb_col >= 0) &&
        (nb_col < $signed({2'b00, ctu_cols_i}));
    case (nb_index_q)
      2'd1:    nb_geometry_ok = nb_geometry_ok && (ctu_cols_i >= CtuColW'(2));
      2'd2:    nb_geometry_ok = nb_geometry_ok && (ctu_cols_i >= CtuColW'(3));
      default: nb_geometry_ok = nb_geometry_ok;
    endcase
  end

  // Neighbours outside the picture are not read
  assign nb_step = (state_q == SRead) && (nb_index_q != 2'd3);
  assign line_re = nb_step && nb_geometry_ok;
  assign line_raddr = {row_above[0], CtuColW'(nb_col)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nb_index_q      <= '0;
      nb_ask_q        <= '0;
      nb_ok_q         <= '0;
      nb_x_q          <= '0;
      nb_y_q          <= '0;
      nb_rd_index_q   <= '0;
      nb_rd_pending_q <= 1'b0;
    end else begin
      nb_rd_pending_q <= nb_step;
      nb_rd_index_q   <= nb_index_q;
      if (state_q == SIdle) begin
        nb_index_q <= '0;
      end else if (nb_step) begin
        nb_ask_q[nb_index_q] <= nb_geometry_ok && line_valid_q[line_raddr[6]][line_raddr[5:0]];
        nb_index_q <= nb_index_q + 1'b1;
      end
      if (nb_rd_pending_q) begin
        nb_ok_q[nb_rd_index_q] <= nb_ask_q[nb_rd_index_q] &&
                                  (line_rdata[LineW-1-:CtuRowW] == row_above);
        nb_x_q[nb_rd_index_q] <= line_rdata[2*MvIntW-1-:MvIntW];
        nb_y_q[nb_rd_index_q] <= line_rdata[MvIntW-1:0];
      end
    end
  end

  // Median of three, mean of two rounded toward zero, or the one
  mv_int_t pred_x;
  mv_int_t pred_y;
  mv_int_t pred_x_q;
  mv_int_t pred_y_q;

  always_comb begin
    case (nb_ok_q)
      3'b111: begin
        pred_x = median3(nb_x_q[0], nb_x_q[1], nb_x_q[2]);
        pred_y = median3(nb_y_q[0], nb_y_q[1], nb_y_q[2]);
      end
      3'b011: begin
        pred_x = mean_to_zero(nb_x_q[0], nb_x_q[1]);
        pred_y = mean_to_zero(nb_y_q[0], nb_y_q[1]);
      end
      3'b101: begin
        pred_x = mean_to_zero(nb_x_q[0], nb_x_q[2]);
        pred_y = mean_to_zero(nb_y_q[0], nb_y_q[2]);
      end
      3'b110: begin
        pred_x = mean_to_zero(nb_x_q[1], nb_x_q[2]);
        pred_y = mean_to_zero(nb_y_q[1], nb_y_q[2]);
      end
      3'b001: begin
        pred_x = nb_x_q[0];
        pred_y = nb_y_q[0];
      end
      3'b010: begin
        pred_x = nb_x_q[1];
        pred_y = nb_y_q[1];
      end
      3'b100: begin
        pred_x = nb_x_q[2];
        pred_y = nb_y_q[2];
      end
      default: begin
        pred_x = '0;
        pred_y = '0;
      end
    endcase
  end

  // Horizontal bounds, set while the neighbours are read
  pos_t low_x_q;
  pos_t high_x_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_x_q  <= '0;
      high_x_q <= '0;
    end else if (state_q == SRead) begin
      pos_t picture_high;
      pos_t refresh_high;
      picture_high = pos_t'(width_i) - pos_t'(4) - ctu_left;
      refresh_high = pos_t'(limit_x_q) - pos_t'(68) - ctu_left;
      low_x_q  <= pos_t'(-28) - ctu_left;
      high_x_q <= (limit_q && refresh_high < picture_high) ? refresh_high : picture_high;
    end
  end

  // Clamp so the window stays inside the picture extended by 64 samples. The
  // lower bound is applied last, because with refresh column 1 the refresh
  // bound of CTU column 0 lies below it and the window must not leave the
  // padded picture.
  pos_t pmv_x;
  pos_t pmv_y;

  assign pmv_x = (pos_t'(pred_x_q) > high_x_q) ? high_x_q : pos_t'(pred_x_q);
  assign pmv_y = clamp_pos(
      pos_t'(pred_y_q), pos_t'(-44) - ctu_top, pos_t'(height_i) + pos_t'(12) - ctu_top
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= SIdle;
      ctu_x_q   <= '0;
      ctu_y_q   <= '0;
      limit_q   <= 1'b0;
      limit_x_q <= '0;
      pred_x_q  <= '0;
      pred_y_q  <= '0;
      valid_o   <= 1'b0;
      pmv_x_o   <= '0;
      pmv_y_o   <= '0;
      win_x_o   <= '0;
      win_y_o   <= '0;
    end else if (clear_i) begin
      state_q <= SIdle;
      valid_o <= 1'b0;
    end else begin
      valid_o <= 1'b0;
      case (state_q)
        SIdle: begin
          if (start_i) begin
            ctu_x_q   <= ctu_x_i;
            ctu_y_q   <= ctu_y_i;
            limit_q   <= limited_i;
            limit_x_q <= limit_x_i;
            state_q   <= SRead;
          end
        end
        SRead: begin
          if (nb_index_q == 2'd3 && !nb_rd_pending_q) begin
            state_q <= SPredict;
          end
        end
        SPredict: begin
          pred_x_q <= pred_x;
          pred_y_q <= pred_y;
          state_q  <= SClamp;
        end
        SClamp: begin
          pmv_x_o <= (pmv_x < low_x_q) ? low_x_q : pmv_x;
          pmv_y_o <= pmv_y;
          win_x_o <= ctu_left + ((pmv_x < low_x_q) ? low_x_q : pmv_x) - pos_t'(36);
          win_y_o <= ctu_top + pmv_y - pos_t'(20);
          valid_o <= 1'b1;
          state_q <= SIdle;
        end
        default: state_q <= SIdle;
      endcase
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{ime_ctu_mv_i.x[1:0], ime_ctu_mv_i.y[1:0], token_s1_i.ctu_idx,
                           token_s1_i.row_first, token_s1_i.row_last, token_s1_i.frame_first,
                           token_s1_i.frame_last, token_s1_i.src_bank, token_s1_i.sres_bank,
                           token_s1_i.rec_bank, token_s1_i.syn_bank, token_s1_i.sao_bank};

  `ALR_ASSERT(start_when_idle, start_i |-> (state_q == SIdle))
  `ALR_ASSERT(window_left_bound, valid_o |-> (win_x_o >= pos_t'(-64)))
  `ALR_ASSERT(window_top_bound, valid_o |-> (win_y_o >= pos_t'(-64)))
  `ALR_ASSERT(
      window_refresh_bound,
      valid_o && limit_q && (limit_x_q >= 13'sd56) |-> (win_x_o + pos_t'(103) < pos_t'(limit_x_q)))
  `ALR_COVER(cover_refresh_clamp, (state_q == SClamp) && limit_q && (pmv_x == high_x_q))
  `ALR_ASSERT_KNOWN(valid_known, valid_o)
  `ALR_COVER(cover_three_neighbours, (state_q == SPredict) && (nb_ok_q == 3'b111))
  `ALR_COVER(cover_two_neighbours, (state_q == SPredict) && (nb_ok_q == 3'b110))

endmodule
