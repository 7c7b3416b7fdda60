// SAO choice of one CTU. For each component, 48 lanes walk the offset
// magnitudes of the 32 bands and the 16 edge categories at once, one
// magnitude per cycle, and keep the cheapest. A scan over the 32 band
// positions follows. The luma and chroma types are then chosen, and the two
// merge candidates are costed against the statistics.
`include "alr_assert.svh"

module alr_lf_sao_decide
  import alr_pkg::*;
  import alr_lf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic                  start_i,
    input  logic                  sao_en_i,
    input  logic                  ten_bit_i,
    input  logic           [23:0] lambda_i,
    input  logic                  left_avail_i,
    input  logic                  up_avail_i,
    input  sao_param_t            left_i,
    input  sao_param_t            up_i,
    input  sao_comp_stat_t [ 2:0] stat_i,
    output sao_param_t            param_o,
    output logic                  done_o
);

  localparam int unsigned LaneW = 36;
  localparam int unsigned NumTypes = 6;

  typedef logic signed [SaoCostW-1:0] cost_t;
  typedef logic signed [LaneW-1:0] lane_t;
  typedef logic signed [5:0] offset_t;

  typedef enum logic [2:0] {
    DcIdle,
    DcInit,
    DcWalk,
    DcBand,
    DcChoose,
    DcMerge,
    DcFinish
  } dc_state_e;

  dc_state_e state_q;
  logic [1:0] comp_q;
  logic [4:0] mag_q;
  logic [5:0] pos_q;
  logic [4:0] offset_max;

  assign offset_max = ten_bit_i ? 5'd31 : 5'd7;

  cost_t lambda;
  assign lambda = cost_t'(lambda_i);

  // Lanes: 32 bands, then the four categories of each edge class
  sao_comp_stat_t stat;
  assign stat = stat_i[comp_q];

  function automatic logic lane_negative(input int lane, input logic signed [SaoSumW-1:0] sum);
    if (lane < SaoBands) begin
      return sum < 0;
    end
    return ((lane - SaoBands) % 4) >= 2;
  endfunction

  function automatic lane_t lane_target(input int lane, input logic signed [SaoSumW-1:0] stat_sum);
    lane_t sum;
    sum = lane_t'(stat_sum);
    if (lane < SaoBands) begin
      return (sum < 0) ? -sum : sum;
    end else if (((lane - SaoBands) % 4) < 2) begin
      return (sum > 0) ? sum : '0;
    end
    return (sum < 0) ? -sum : '0;
  endfunction

  lane_t [SaoCats-1:0] cost_q;
  lane_t [SaoCats-1:0] step_q;
  lane_t [SaoCats-1:0] best_q;
  logic [SaoCats-1:0][4:0] best_mag_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < SaoCats; lane++) begin
      lane_t count64;
      lane_t target128;
      lane_t band_bin;
      count64   = lane_t'(stat[lane].count) <<< 6;
      target128 = lane_target(lane, stat[lane].total) <<< 7;
      band_bin  = (lane < SaoBands) ? lane_t'(lambda) : '0;
      if (state_q == DcInit) begin
        cost_q[lane] <= lane_t'(lambda);
        step_q[lane] <= count64 - target128 + lane_t'(lambda) + band_bin;
        best_q[lane] <= {1'b0, {(LaneW - 1) {1'b1}}};
        best_mag_q[lane] <= '0;
      end else if (state_q == DcWalk) begin
        if (cost_q[lane] < best_q[lane]) begin
          best_q[lane] <= cost_q[lane];
          best_mag_q[lane] <= mag_q;
        end
        cost_q[lane] <= cost_q[lane] + step_q[lane];
        step_q[lane] <= step_q[lane] + (count64 <<< 1) - ((mag_q == '0) ? band_bin : '0) -
            ((mag_q + 5'd2 == offset_max) ? lane_t'(lambda) : '0);
      end
    end
  end

  function automatic offset_t lane_offset(input int lane, input logic [4:0] mag,
                                          input logic signed [SaoSumW-1:0] sum);
    return lane_negative(lane, sum) ? -offset_t'(mag) : offset_t'(mag);
  endfunction

  // Per component results
  cost_t [2:0][3:0] eo_cost_q;
  offset_t [2:0][3:0][3:0] eo_offset_q;
  cost_t [2:0] band_cost_q;
  logic [2:0][4:0] band_pos_q;
  offset_t [2:0][3:0] band_offset_q;

  cost_t window;
  always_comb begin
    window = '0;
    for (int i = 0; i < 4; i++) begin
      window = window + cost_t'(best_q[5'(pos_q[4:0]+5'(i))]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == DcBand) begin
      if (pos_q == '0) begin
        for (int e = 0; e < 4; e++) begin
          cost_t sum;
          sum = '0;
          for (int k = 0; k < 4; k++) begin
            sum = sum + cost_t'(best_q[SaoBands+4*e+k]);
            eo_offset_q[comp_q][e][k] <= lane_offset(
                SaoBands + 4 * e + k, best_mag_q[SaoBands+4*e+k], stat[SaoBands+4*e+k].total
            );
          end
          eo_cost_q[comp_q][e] <= sum;
        end
      end
      if (pos_q < 6'd32 && (pos_q == '0 || window < band_cost_q[comp_q])) begin
        band_cost_q[comp_q] <= window;
        band_pos_q[comp_q]  <= pos_q[4:0];
        for (int i = 0; i < 4; i++) begin
          logic [4:0] band;
          band = pos_q[4:0] + 5'(i);
          band_offset_q[comp_q][i] <= lane_offset(int'(band), best_mag_q[band], stat[band].total);
        end
      end
    end
  end

  // Type choice, candidates in the order off, band, edge classes 0 to 3
  function automatic cost_t type_bins(input int t, input cost_t lam);
    if (t == 0) return lam;
    if (t == 1) return lam <<< 1;
    return lam <<< 2;
  endfunction

  cost_t [NumTypes-1:0] luma_cost;
  cost_t [NumTypes-1:0] chroma_cost;
  logic [2:0] luma_type;
  logic [2:0] chroma_type;
  cost_t new_cost;
  sao_param_t new_param;

  always_comb begin
    cost_t best_luma;
    cost_t best_chroma;
    cost_t five_lambda;
    five_lambda = (lambda <<< 2) + lambda;
    for (int t = 0; t < NumTypes; t++) begin
      luma_cost[t]   = type_bins(t, lambda);
      chroma_cost[t] = type_bins(t, lambda);
      if (t == 1) begin
        luma_cost[t]   = luma_cost[t] + band_cost_q[0] + five_lambda;
        chroma_cost[t] = chroma_cost[t] + band_cost_q[1] + band_cost_q[2] + (five_lambda <<< 1);
      end else if (t >= 2) begin
        luma_cost[t]   = luma_cost[t] + eo_cost_q[0][t-2];
        chroma_cost[t] = chroma_cost[t] + eo_cost_q[1][t-2] + eo_cost_q[2][t-2];
      end
    end
    luma_type   = '0;
    chroma_type = '0;
    best_luma   = luma_cost[0];
    best_chroma = chroma_cost[0];
    for (int t = 1; t < NumTypes; t++) begin
      if (luma_cost[t] < best_luma) begin
        best_luma = luma_cost[t];
        luma_type = 3'(t);
      end
      if (chroma_cost[t] < best_chroma) begin
        best_chroma = chroma_cost[t];
        chroma_type = 3'(t);
      end
    end
    new_cost  = best_luma + best_chroma + (left_avail_i ? lambda : '0) + (up_avail_i ? lambda : '0);

    new_param = '0;
    for (int c = 0; c < 3; c++) begin
      logic [2:0] t;
      t = (c == 0) ? luma_type : chroma_type;
      if (t == 3'd1) begin
        new_param.comp[c].type_idx = SaoBand;
        new_param.comp[c].band_pos = band_pos_q[c];
        for (int i = 0; i < 4; i++) begin
          new_param.comp[c].offset[i] = band_offset_q[c][i];
        end
      end else if (t >= 3'd2) begin
        new_param.comp[c].type_idx = SaoEdge;
        new_param.comp[c].eo_class = 2'(t - 3'd2);
        for (int i = 0; i < 4; i++) begin
          new_param.comp[c].offset[i] = eo_offset_q[c][t-3'd2][i];
        end
      end
    end
  end

  // Merge candidates: distortion change of the neighbour's offsets on this
  // CTU's statistics, one component of one candidate per cycle
  sao_param_t new_param_q;
  cost_t new_cost_q;
  cost_t [1:0] merge_dist_q;
  logic merge_cand_q;

  cost_t comp_dist;
  always_comb begin
    sao_comp_t param;
    param = merge_cand_q ? up_i.comp[comp_q] : left_i.comp[comp_q];
    comp_dist = '0;
    for (int i = 0; i < 4; i++) begin
      int cat;
      logic signed [12:0] o;
      logic signed [12:0] square;
      logic signed [25:0] count_term;
      logic signed [28:0] sum_term;
      o = {{7{param.offset[i][5]}}, param.offset[i]};
      square = o * o;
      if (param.type_idx == SaoBand) begin
        cat = int'(5'(param.band_pos + 5'(i)));
      end else begin
        cat = SaoBands + 4 * int'(param.eo_class) + i;
      end
      count_term = 26'($signed({2'b0, stat[cat].count})) * 26'(square);
      sum_term   = 29'(stat[cat].total) * 29'(o);
      if (param.type_idx != SaoOff) begin
        comp_dist = comp_dist + cost_t'(count_term) - (cost_t'(sum_term) <<< 1);
      end
    end
  end

  // Sequencer
  sao_param_t param_q;
  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DcIdle;
      comp_q <= '0;
      mag_q <= '0;
      pos_q <= '0;
      merge_cand_q <= 1'b0;
      merge_dist_q <= '0;
      new_param_q <= '0;
      new_cost_q <= '0;
      param_q <= '0;
      done_q <= 1'b0;
    end else if (clear_i) begin
      state_q <= DcIdle;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        DcIdle: begin
          if (start_i) begin
            comp_q <= '0;
            if (sao_en_i) begin
              state_q <= DcInit;
            end else begin
              param_q <= '0;
              done_q  <= 1'b1;
            end
          end
        end

        DcInit: begin
          mag_q   <= '0;
          state_q <= DcWalk;
        end

        DcWalk: begin
          mag_q <= mag_q + 1'b1;
          if (mag_q == offset_max) begin
            pos_q   <= '0;
            state_q <= DcBand;
          end
        end

        DcBand: begin
          pos_q <= pos_q + 1'b1;
          if (pos_q == 6'd32) begin
            if (comp_q == 2'd2) begin
              state_q <= DcChoose;
            end else begin
              comp_q  <= comp_q + 1'b1;
              state_q <= DcInit;
            end
          end
        end

        DcChoose: begin
          new_param_q <= new_param;
          new_cost_q <= new_cost;
          merge_dist_q <= '0;
          merge_cand_q <= 1'b0;
          comp_q <= '0;
          state_q <= DcMerge;
        end

        DcMerge: begin
          merge_dist_q[merge_cand_q] <= merge_dist_q[merge_cand_q] + comp_dist;
          if (comp_q == 2'd2) begin
            comp_q <= '0;
            merge_cand_q <= 1'b1;
            if (merge_cand_q) begin
              state_q <= DcFinish;
            end
          end else begin
            comp_q <= comp_q + 1'b1;
          end
        end

        DcFinish: begin
          cost_t best;
          cost_t left_cost;
          cost_t up_cost;
          sao_param_t chosen;
          left_cost = (merge_dist_q[0] <<< 6) + lambda;
          up_cost = (merge_dist_q[1] <<< 6) + lambda + (left_avail_i ? lambda : '0);
          best = new_cost_q;
          chosen = new_param_q;
          if (left_avail_i && left_cost < best) begin
            best = left_cost;
            chosen = left_i;
            chosen.merge_left = 1'b1;
            chosen.merge_up = 1'b0;
          end
          if (up_avail_i && up_cost < best) begin
            chosen = up_i;
            chosen.merge_left = 1'b0;
            chosen.merge_up = 1'b1;
          end
          chosen.comp[2].type_idx = chosen.comp[1].type_idx;
          chosen.comp[2].eo_class = chosen.comp[1].eo_class;
          param_q <= chosen;
          done_q  <= 1'b1;
          state_q <= DcIdle;
        end

        default: state_q <= DcIdle;
      endcase
    end
  end

  assign param_o = param_q;
  assign done_o  = done_q;

  `ALR_ASSERT(decide_start_idle, start_i |-> state_q == DcIdle)
  `ALR_ASSERT(decide_offsets_in_range, done_q |-> !$isunknown(param_q))
  `ALR_ASSERT(decide_comp_range, comp_q < 2'd3)

endmodule
