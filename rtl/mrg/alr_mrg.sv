// Merge and AMVP list builder and skip check. A request carries one PU with
// its five spatial neighbours and the six co-located entries; the lists come
// out two cycles later, and a new request can be taken every cycle. In the
// last refreshed CTU column the entry that a decoder could fill from
// unrefreshed co-located motion is marked blocked. The skip check keeps the
// cheapest in-window, unblocked merge candidate of the five SATD results that
// alr_md forwards in index order and flags it when it passes AZB.
`include "alr_assert.svh"

module alr_mrg
  import alr_pkg::*;
  import alr_mrg_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       clear_i,
    input frame_cfg_t cfg_i,

    input  logic     req_valid_i,
    input  mrg_req_t req_i,
    output logic     res_valid_o,
    output mrg_res_t res_o,

    input  logic      skip_start_i,
    input  skip_cfg_t skip_cfg_i,
    input  logic      skip_stat_valid_i,
    input  fme_stat_t skip_stat_i,
    output logic      skip_done_o,
    output skip_res_t skip_res_o
);

  // Reset release
  logic rst_n;

  alr_rst_sync #(
      .Stages(1)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Stage 1: availability, pruning and the temporal entry
  logic       excl_a1;
  logic       excl_b1;
  logic       avail_a0;
  logic       avail_a1;
  logic       avail_b0;
  logic       avail_b1;
  logic       avail_b2;
  logic [4:0] flag;
  mv_t  [4:0] nbr_mv;

  assign excl_a1 = req_i.part_idx && (req_i.part inside {PartNx2N, PartnLx2N, PartnRx2N});
  assign excl_b1 = req_i.part_idx && (req_i.part inside {Part2NxN, Part2NxnU, Part2NxnD});

  always_comb begin
    for (int n = 0; n < 5; n++) begin
      nbr_mv[n] = req_i.nbr[n].mv;
    end
    avail_a0 = req_i.nbr[NbrA0].avail;
    avail_a1 = req_i.nbr[NbrA1].avail && !excl_a1;
    avail_b0 = req_i.nbr[NbrB0].avail;
    avail_b1 = req_i.nbr[NbrB1].avail && !excl_b1;
    avail_b2 = req_i.nbr[NbrB2].avail;

    flag[NbrA1] = avail_a1;
    flag[NbrB1] = avail_b1 && !(avail_a1 && nbr_mv[NbrB1] == nbr_mv[NbrA1]);
    flag[NbrB0] = avail_b0 && !(avail_b1 && nbr_mv[NbrB0] == nbr_mv[NbrB1]);
    flag[NbrA0] = avail_a0 && !(avail_a1 && nbr_mv[NbrA0] == nbr_mv[NbrA1]);
    flag[NbrB2] = avail_b2 && !(avail_a1 && nbr_mv[NbrB2] == nbr_mv[NbrA1]) &&
        !(avail_b1 && nbr_mv[NbrB2] == nbr_mv[NbrB1]) &&
        !(flag[NbrA0] && flag[NbrA1] && flag[NbrB0] && flag[NbrB1]);
  end

  // Spatial merge candidates packed in the order A1, B1, B0, A0, B2
  mv_t  [3:0] spatial_d;
  logic [2:0] num_spatial_d;

  always_comb begin
    nbr_idx_e order[5];
    order = '{NbrA1, NbrB1, NbrB0, NbrA0, NbrB2};
    spatial_d = '0;
    num_spatial_d = '0;
    for (int k = 0; k < 5; k++) begin
      if (flag[order[k]] && num_spatial_d < 3'd4) begin
        spatial_d[num_spatial_d[1:0]] = nbr_mv[order[k]];
        num_spatial_d = num_spatial_d + 1'b1;
      end
    end
  end

  // Co-located entry: bottom-right inside the CTU row, else the centre
  logic [5:0] br_x;
  logic [5:0] br_y;
  logic       ctr_x16;
  logic       ctr_y16;
  logic       br_inside;
  logic [2:0] br_idx;
  logic [2:0] ctr_idx;
  logic       col_avail_d;
  mv_t        col_mv_d;

  assign br_x = 6'(req_i.x) + req_i.w;
  assign br_y = 6'(req_i.y) + req_i.h;
  assign ctr_x16 = 5'(req_i.x + 5'(req_i.w >> 1)) >= 5'd16;
  assign ctr_y16 = 5'(req_i.y + 5'(req_i.h >> 1)) >= 5'd16;
  assign br_inside = !br_y[5] &&
      ((req_i.pic_x + PicDimW'(br_x)) < req_i.width) &&
      ((req_i.pic_y + PicDimW'(br_y)) < req_i.height);
  assign br_idx = br_x[5] ? (3'd4 + 3'(br_y[4])) : {1'b0, br_y[4], br_x[4]};
  assign ctr_idx = {1'b0, ctr_y16, ctr_x16};

  always_comb begin
    col_avail_d = 1'b0;
    col_mv_d = '0;
    if (req_i.tmvp) begin
      if (br_inside && req_i.col[br_idx].avail) begin
        col_avail_d = 1'b1;
        col_mv_d = req_i.col[br_idx].mv;
      end else if (req_i.col[ctr_idx].avail) begin
        col_avail_d = 1'b1;
        col_mv_d = req_i.col[ctr_idx].mv;
      end
    end
  end

  // Bottom-right sample tried by the decoder at or right of the refresh edge
  logic               refresh_on;
  logic [PicDimW-1:0] refresh_edge_x;
  logic               ctu_refreshed;
  logic               temporal_blocked_d;

  assign refresh_on = (cfg_i.slice_type == SliceP) && (cfg_i.refresh_width != '0);
  assign refresh_edge_x = PicDimW'({cfg_i.refresh_col, 5'd0});
  assign ctu_refreshed = req_i.pic_x < refresh_edge_x;
  assign temporal_blocked_d = req_i.tmvp && refresh_on && ctu_refreshed && br_inside &&
      ((req_i.pic_x + PicDimW'(br_x)) >= refresh_edge_x);

  // AMVP spatial predictors, no PU 1 exclusions
  logic avail_amvp_a_d;
  logic avail_amvp_b_d;
  mv_t  amvp_a_d;
  mv_t  amvp_b_d;

  always_comb begin
    avail_amvp_a_d = req_i.nbr[NbrA0].avail || req_i.nbr[NbrA1].avail;
    amvp_a_d = req_i.nbr[NbrA0].avail ? nbr_mv[NbrA0] : nbr_mv[NbrA1];
    avail_amvp_b_d = req_i.nbr[NbrB0].avail || req_i.nbr[NbrB1].avail || req_i.nbr[NbrB2].avail;
    amvp_b_d = req_i.nbr[NbrB0].avail ? nbr_mv[NbrB0] :
        req_i.nbr[NbrB1].avail ? nbr_mv[NbrB1] : nbr_mv[NbrB2];
  end

  logic       stage1_valid_q;
  mv_t  [3:0] spatial_q;
  logic [2:0] num_spatial_q;
  logic       col_avail_q;
  mv_t        col_mv_q;
  logic       temporal_blocked_q;
  logic       avail_amvp_a_q;
  logic       avail_amvp_b_q;
  mv_t        amvp_a_q;
  mv_t        amvp_b_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
    end else if (clear_i) begin
      stage1_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= req_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      spatial_q <= spatial_d;
      num_spatial_q <= num_spatial_d;
      col_avail_q <= col_avail_d;
      col_mv_q <= col_mv_d;
      temporal_blocked_q <= temporal_blocked_d;
      avail_amvp_a_q <= avail_amvp_a_d;
      avail_amvp_b_q <= avail_amvp_b_d;
      amvp_a_q <= amvp_a_d;
      amvp_b_q <= amvp_b_d;
    end
  end

  // Stage 2: list assembly
  mrg_res_t res_d;

  always_comb begin
    logic [2:0] count;
    mv_t        first;
    logic       amvp_next;

    res_d = '0;
    amvp_next = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (3'(k) < num_spatial_q) begin
        res_d.merge[k] = spatial_q[k];
      end
    end
    count = num_spatial_q;
    // The count is checked because before the first request it holds its start
    // value, and Verilator writes an element past the list over the variables
    // that follow res_d in its model
    if (col_avail_q && count < 3'(NumMergeCand)) begin
      res_d.merge[count] = col_mv_q;
    end
    if (temporal_blocked_q && count < 3'(NumMergeCand)) begin
      res_d.merge_block[count] = 1'b1;
    end

    // A missing A takes B's value, so one present vector goes first
    first = avail_amvp_a_q ? amvp_a_q : amvp_b_q;
    if (avail_amvp_a_q && avail_amvp_b_q && (amvp_a_q != amvp_b_q)) begin
      res_d.amvp[0] = amvp_a_q;
      res_d.amvp[1] = amvp_b_q;
    end else begin
      if (avail_amvp_a_q || avail_amvp_b_q) begin
        res_d.amvp[0] = first;
        amvp_next = 1'b1;
      end
      if (col_avail_q) begin
        res_d.amvp[amvp_next] = col_mv_q;
      end
      if (temporal_blocked_q) begin
        res_d.amvp_block[amvp_next] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_o <= 1'b0;
    end else if (clear_i) begin
      res_valid_o <= 1'b0;
    end else begin
      res_valid_o <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage1_valid_q) begin
      res_o <= res_d;
    end
  end

  // Skip check over the five candidates. The list checked is the one that
  // comes out with skip_start_i, so its mask is taken from the result register.
  // The mask is padded to eight entries so that every index is in range.
  logic [ 7:0] skip_block_q;
  logic [ 2:0] stat_idx_q;
  logic        have_best_q;
  logic [ 2:0] best_idx_q;
  logic [31:0] best_cost_q;
  logic [23:0] best_satd_q;
  logic        skip_last_q;
  logic        have_first_q;
  logic [ 2:0] first_idx_q;
  logic [31:0] cand_cost;
  logic [ 2:0] index_bits;

  assign index_bits = (stat_idx_q == 3'd4) ? 3'd4 : stat_idx_q + 3'd1;
  assign cand_cost = 32'(skip_stat_i.satd) +
      32'((32'(skip_cfg_i.ime_lambda) * 32'(index_bits)) >> 4);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      skip_block_q <= '0;
      stat_idx_q   <= '0;
      have_best_q  <= 1'b0;
      best_idx_q   <= '0;
      best_cost_q  <= '0;
      best_satd_q  <= '0;
      skip_last_q  <= 1'b0;
      have_first_q <= 1'b0;
      first_idx_q  <= '0;
    end else if (clear_i || skip_start_i) begin
      skip_block_q <= (skip_start_i && !clear_i) ? 8'(res_o.merge_block) : '0;
      stat_idx_q   <= '0;
      have_best_q  <= 1'b0;
      best_idx_q   <= '0;
      best_cost_q  <= '0;
      best_satd_q  <= '0;
      skip_last_q  <= 1'b0;
      have_first_q <= 1'b0;
      first_idx_q  <= '0;
    end else begin
      skip_last_q <= 1'b0;
      if (skip_stat_valid_i) begin
        stat_idx_q  <= stat_idx_q + 3'd1;
        skip_last_q <= (stat_idx_q == 3'(NumMergeCand - 1));
        if (skip_stat_i.in_window && !skip_block_q[stat_idx_q] &&
            (!have_best_q || cand_cost < best_cost_q)) begin
          have_best_q <= 1'b1;
          best_idx_q  <= stat_idx_q;
          best_cost_q <= cand_cost;
          best_satd_q <= skip_stat_i.satd;
        end

        // Lowest usable index, the frame-bit guard's forced skip
        if (skip_stat_i.in_window && !skip_block_q[stat_idx_q] && !have_first_q) begin
          have_first_q <= 1'b1;
          first_idx_q  <= stat_idx_q;
        end
      end
    end
  end

  assign skip_done_o = skip_last_q;
  assign skip_res_o.usable = have_best_q;
  assign skip_res_o.best = best_idx_q;
  assign skip_res_o.first = first_idx_q;
  assign skip_res_o.azb = have_best_q && (best_satd_q < skip_cfg_i.azb_limit);

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.width, cfg_i.height, cfg_i.ctu_cols, cfg_i.ctu_rows,
                           cfg_i.conf_right, cfg_i.conf_bottom, cfg_i.fmt, cfg_i.bit_depth,
                           cfg_i.idr, cfg_i.poc, cfg_i.frame_num, cfg_i.init_qp, cfg_i.min_qp,
                           cfg_i.max_qp, cfg_i.rc_mode, cfg_i.aq_en, cfg_i.roi_en,
                           cfg_i.qg_depth, cfg_i.rc_frame_bits, cfg_i.rc_ctu_bits,
                           cfg_i.rc_peak_bits, cfg_i.sao_en, cfg_i.dbk_en, cfg_i.amp_en,
                           cfg_i.tmvp_en, cfg_i.stream_en, cfg_i.ring_en, cfg_i.src_y_base,
                           cfg_i.src_c_base, cfg_i.src_stride, cfg_i.ref_y_base,
                           cfg_i.ref_c_base, cfg_i.rec_y_base, cfg_i.rec_c_base,
                           cfg_i.rec_stride, cfg_i.mv_rd_base, cfg_i.mv_wr_base,
                           cfg_i.mv_stride, cfg_i.roi_base, cfg_i.roi_stride, cfg_i.ring_base,
                           cfg_i.ring_size, cfg_i.ring_restart, skip_stat_i.mv,
                           skip_stat_i.cost};

  `ALR_ASSERT(mrg_skip_count, skip_stat_valid_i |-> stat_idx_q < 3'(NumMergeCand))
  `ALR_ASSERT(mrg_spatial_count, stage1_valid_q |-> num_spatial_q < 3'(NumMergeCand))
  `ALR_ASSERT_KNOWN(mrg_req_valid_known, req_valid_i)
  `ALR_ASSERT_KNOWN(mrg_res_known, res_valid_o ? res_o : '0)
  `ALR_COVER(mrg_cover_azb, skip_done_o && skip_res_o.azb)
  `ALR_COVER(mrg_cover_col, stage1_valid_q && col_avail_q)
  `ALR_COVER(mrg_cover_blocked, stage1_valid_q && temporal_blocked_q)
  `ALR_ASSERT(mrg_block_one_entry, res_valid_o |-> $onehot0(res_o.merge_block) && $onehot0
                                   (res_o.amvp_block))

endmodule
