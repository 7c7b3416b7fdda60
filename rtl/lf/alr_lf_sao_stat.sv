// SAO statistics of the CTU in S3. A step reads one source row (a luma row,
// or a Cb and a Cr row) and the deblocked rows around it, and spends four
// cycles on it, eight samples per cycle, while the next step's rows are read.
// A step starts only once the window holds its rows.
// Each sample adds its difference to the source to its band and to one
// category of each edge class in a two-stage pipeline.
`include "alr_assert.svh"

module alr_lf_sao_stat
  import alr_pkg::*;
  import alr_lf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // CTU
    input  logic               start_i,
    input  logic [        1:0] src_bank_i,
    input  logic [       12:0] ctu_px_i,
    input  logic [       12:0] ctu_py_i,
    input  logic [PicDimW-1:0] width_i,
    input  logic [PicDimW-1:0] height_i,
    input  logic               row_last_i,
    input  logic               last_row_i,
    input  logic               ten_bit_i,
    output logic               done_o,

    // Source rows, data two cycles after the request
    output logic     src_rd_valid_o,
    output src_rd_t  src_rd_o,
    input  logic     src_data_valid_i,
    input  pix_row_t src_data_i,

    // Work-store rows
    output logic                       row_chroma_o,
    output logic [5:0]                 row_idx_o,
    input  logic                       row_ready_i,
    output logic                       row_advance_o,
    output logic                       row_restart_o,
    input  pix_t [2:0][  LumaSpan-1:0] rows_luma_i,
    input  pix_t [2:0][ChromaSpan-1:0] rows_cb_i,
    input  pix_t [2:0][ChromaSpan-1:0] rows_cr_i,

    output sao_comp_stat_t [2:0] stat_o
);

  localparam int unsigned ChunkSamples = 8;
  localparam int unsigned Phases = 4;

  // Counted rows and columns of the CTU
  logic [5:0] luma_steps;
  logic [5:0] chroma_steps;
  logic [5:0] luma_cols;
  logic [5:0] chroma_cols;

  always_comb begin
    logic [12:0] luma_rows_in;
    logic [12:0] chroma_rows_in;
    logic [12:0] luma_cols_in;
    logic [12:0] chroma_cols_in;
    luma_rows_in = 13'(height_i) - ctu_py_i;
    chroma_rows_in = 13'(height_i >> 1) - (ctu_py_i >> 1);
    luma_cols_in = 13'(width_i) - ctu_px_i;
    chroma_cols_in = 13'(width_i >> 1) - (ctu_px_i >> 1);
    luma_steps = last_row_i ? ((luma_rows_in < 13'd32) ? 6'(luma_rows_in) : 6'd32) : 6'd27;
    chroma_steps = last_row_i ? ((chroma_rows_in < 13'd16) ? 6'(chroma_rows_in) : 6'd16) : 6'd13;
    luma_cols = row_last_i ? ((luma_cols_in < 13'd32) ? 6'(luma_cols_in) : 6'd32) : 6'd27;
    chroma_cols = row_last_i ? ((chroma_cols_in < 13'd16) ? 6'(chroma_cols_in) : 6'd16) : 6'd13;
  end

  // Step sequencing: the rows of step s are requested in phases 0 and 1 of
  // step s and captured in phase 3, and their chunks run during step s + 1
  logic       busy_q;
  logic [5:0] step_q;
  logic [1:0] phase_q;
  logic [5:0] total_steps;
  logic       step_chroma;
  logic [4:0] step_row;
  logic       fetching;

  assign total_steps = luma_steps + chroma_steps;
  assign step_chroma = (step_q >= luma_steps);
  assign step_row = step_chroma ? 5'(step_q - luma_steps) : 5'(step_q);
  assign fetching = busy_q && (step_q < total_steps);

  // Hold a step at its first phase until its rows are there
  logic wait_row;

  assign wait_row = fetching && (phase_q == 2'd0) && !row_ready_i;

  assign src_rd_valid_o = fetching && !wait_row &&
      (phase_q == 2'd0 || (phase_q == 2'd1 && step_chroma));
  always_comb begin
    src_rd_o.bank = src_bank_i;
    src_rd_o.row  = step_row;
    if (!step_chroma) begin
      src_rd_o.comp = CompY;
    end else if (phase_q == 2'd0) begin
      src_rd_o.comp = CompCb;
    end else begin
      src_rd_o.comp = CompCr;
    end
  end

  assign row_chroma_o = step_chroma;
  assign row_restart_o = fetching && (phase_q == 2'd3) && (step_q == luma_steps - 6'd1);
  assign row_advance_o = fetching && (phase_q == 2'd3) && !row_restart_o;
  assign row_idx_o = step_chroma ? 6'(step_row) + 6'(ChromaMargin) : 6'(step_row) + 6'(LumaMargin);

  // Captured rows: source lanes 0 to 31 hold a luma row or Cb in 0 to 15 and
  // Cr in 16 to 31, and the deblocked rows add one lane on each side of each
  // component (luma in lanes 0 to 33, Cb in 0 to 17, Cr in 18 to 35). The
  // first source row of a step is held until the chunks of the step before
  // are done with theirs.
  localparam int unsigned DbkLanes = CtuSize + 4;

  pix_t [CtuSize-1:0] src_first_q;
  pix_t [CtuSize-1:0] src_q;
  pix_t [2:0][DbkLanes-1:0] dbk_q;
  logic cap_valid_q;
  logic cap_chroma_q;
  logic [4:0] cap_row_q;

  always_ff @(posedge clk_i) begin
    if (src_data_valid_i && phase_q == 2'd2) begin
      src_first_q <= src_data_i;
    end
    if (fetching && phase_q == 2'd3) begin
      src_q[15:0]  <= src_first_q[15:0];
      src_q[31:16] <= step_chroma ? src_data_i[15:0] : src_first_q[31:16];
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < DbkLanes; j++) begin
          int idx;
          if (!step_chroma) begin
            idx = j + LumaMargin - 1;
            dbk_q[i][j] <= (idx < LumaSpan) ? rows_luma_i[i][idx] : '0;
          end else if (j < 18) begin
            idx = j + ChromaMargin - 1;
            dbk_q[i][j] <= (idx < ChromaSpan) ? rows_cb_i[i][idx] : '0;
          end else begin
            idx = j - 18 + ChromaMargin - 1;
            dbk_q[i][j] <= (idx < ChromaSpan) ? rows_cr_i[i][idx] : '0;
          end
        end
      end
    end
  end

  // Chunks of the captured step
  logic       chunk_valid;
  logic [1:0] chunk_idx;

  assign chunk_valid = busy_q && cap_valid_q && !wait_row;
  assign chunk_idx   = phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
      phase_q <= '0;
      cap_valid_q <= 1'b0;
      cap_chroma_q <= 1'b0;
      cap_row_q <= '0;
    end else if (clear_i) begin
      busy_q <= 1'b0;
      cap_valid_q <= 1'b0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      step_q <= '0;
      phase_q <= '0;
      cap_valid_q <= 1'b0;
    end else if (busy_q && !wait_row) begin
      phase_q <= phase_q + 1'b1;
      if (phase_q == 2'(Phases - 1)) begin
        step_q <= step_q + 1'b1;
        cap_valid_q <= fetching;
        cap_chroma_q <= step_chroma;
        cap_row_q <= step_row;
        if (!fetching) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // Stage 1: band, edge categories and difference of eight samples
  logic                                        s1_valid_q;
  logic        [             1:0]              s1_comp_q;
  logic        [ChunkSamples-1:0]              s1_use_q;
  logic        [ChunkSamples-1:0][   4:0]      s1_band_q;
  logic        [ChunkSamples-1:0][   3:0][2:0] s1_cat_q;
  logic signed [ChunkSamples-1:0][PixW:0]      s1_diff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_comp_q  <= '0;
      s1_use_q   <= '0;
      s1_band_q  <= '0;
      s1_cat_q   <= '0;
      s1_diff_q  <= '0;
    end else begin
      s1_valid_q <= chunk_valid && !clear_i;
      if (chunk_valid) begin
        s1_comp_q <= !cap_chroma_q ? 2'd0 : (chunk_idx[1] ? 2'd2 : 2'd1);
        for (int k = 0; k < ChunkSamples; k++) begin
          int lane;
          int col;
          logic [12:0] pic_x;
          logic [12:0] pic_y;
          logic [12:0] plane_w;
          logic [12:0] plane_h;
          logic left_ok;
          logic right_ok;
          logic up_ok;
          logic down_ok;
          pix_t v;
          pix_t [2:0][2:0] win;
          lane = 8 * int'(chunk_idx) + k;
          if (cap_chroma_q) begin
            col = lane % 16;
            pic_x = (ctu_px_i >> 1) + 13'(col);
            pic_y = (ctu_py_i >> 1) + 13'(cap_row_q);
            plane_w = 13'(width_i >> 1);
            plane_h = 13'(height_i >> 1);
            for (int dy = 0; dy < 3; dy++) begin
              for (int dx = 0; dx < 3; dx++) begin
                win[dy][dx] = dbk_q[dy][(lane/16)*18+col+dx];
              end
            end
            s1_use_q[k] <= (col < int'(chroma_cols));
          end else begin
            col = lane;
            pic_x = ctu_px_i + 13'(col);
            pic_y = ctu_py_i + 13'(cap_row_q);
            plane_w = 13'(width_i);
            plane_h = 13'(height_i);
            for (int dy = 0; dy < 3; dy++) begin
              for (int dx = 0; dx < 3; dx++) begin
                win[dy][dx] = dbk_q[dy][col+dx];
              end
            end
            s1_use_q[k] <= (col < int'(luma_cols));
          end
          v = win[1][1];
          left_ok = (pic_x != '0);
          right_ok = (pic_x + 13'd1 < plane_w);
          up_ok = (pic_y != '0);
          down_ok = (pic_y + 13'd1 < plane_h);
          s1_band_q[k] <= sao_band(v, ten_bit_i);
          s1_diff_q[k] <= $signed({1'b0, src_q[lane]}) - $signed({1'b0, v});
          s1_cat_q[k][0] <= (left_ok && right_ok) ? edge_category(v, win[1][0], win[1][2]) : 3'd0;
          s1_cat_q[k][1] <= (up_ok && down_ok) ? edge_category(v, win[0][1], win[2][1]) : 3'd0;
          s1_cat_q[k][2] <= (left_ok && right_ok && up_ok && down_ok) ? edge_category(
              v, win[0][0], win[2][2]
          ) : 3'd0;
          s1_cat_q[k][3] <= (left_ok && right_ok && up_ok && down_ok) ? edge_category(
              v, win[0][2], win[2][0]
          ) : 3'd0;
        end
      end
    end
  end

  // Stage 2: per-category increments of the chunk
  logic                                s2_valid_q;
  logic        [        1:0]           s2_comp_q;
  logic        [SaoCats-1:0][     3:0] s2_count_q;
  logic signed [SaoCats-1:0][PixW+3:0] s2_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_comp_q  <= '0;
      s2_count_q <= '0;
      s2_sum_q   <= '0;
    end else begin
      s2_valid_q <= s1_valid_q && !clear_i;
      s2_comp_q  <= s1_comp_q;
      for (int cat = 0; cat < SaoCats; cat++) begin
        logic [3:0] count;
        logic signed [PixW+3:0] sum;
        count = '0;
        sum   = '0;
        for (int k = 0; k < ChunkSamples; k++) begin
          logic hit;
          if (cat < SaoBands) begin
            hit = (int'(s1_band_q[k]) == cat);
          end else begin
            hit = (int'(s1_cat_q[k][(cat-SaoBands)/4]) == (cat - SaoBands) % 4 + 1);
          end
          if (s1_use_q[k] && hit) begin
            count = count + 1'b1;
            sum   = sum + {{3{s1_diff_q[k][PixW]}}, s1_diff_q[k]};
          end
        end
        s2_count_q[cat] <= count;
        s2_sum_q[cat]   <= sum;
      end
    end
  end

  // Accumulators
  sao_comp_stat_t [2:0] stat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else if (start_i) begin
      stat_q <= '0;
    end else if (s2_valid_q) begin
      for (int comp = 0; comp < 3; comp++) begin
        if (int'(s2_comp_q) == comp) begin
          for (int cat = 0; cat < SaoCats; cat++) begin
            stat_q[comp][cat].count <= stat_q[comp][cat].count + SaoCountW'(s2_count_q[cat]);
            stat_q[comp][cat].total <= stat_q[comp][cat].total + $signed(
                {{(SaoSumW - PixW - 4) {s2_sum_q[cat][PixW+3]}}, s2_sum_q[cat]}
            );
          end
        end
      end
    end
  end

  // Done once the last chunk has left the pipeline
  logic busy_d1_q;
  logic busy_d2_q;
  logic busy_d3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_d1_q <= 1'b0;
      busy_d2_q <= 1'b0;
      busy_d3_q <= 1'b0;
    end else begin
      busy_d1_q <= busy_q && !clear_i;
      busy_d2_q <= busy_d1_q && !clear_i;
      busy_d3_q <= busy_d2_q && !clear_i;
    end
  end

  assign done_o = busy_d3_q && !busy_d2_q;
  assign stat_o = stat_q;

  // Source rows come exactly two cycles after their request. alr_fetch drops
  // the rows of requests made in the clear cycle and the cycle before, so the
  // clear empties the expected ones too.
  logic [1:0] src_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_pend_q <= '0;
    end else if (clear_i) begin
      src_pend_q <= '0;
    end else begin
      src_pend_q <= {src_pend_q[0], src_rd_valid_o};
    end
  end

  `ALR_ASSERT(stat_src_latency, src_data_valid_i == src_pend_q[1])
  `ALR_ASSERT(stat_start_idle, start_i |-> !busy_q)

endmodule
