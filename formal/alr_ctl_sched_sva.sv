// Token flow and bank ownership properties of the slot scheduler
module alr_ctl_sched_sva
  import alr_pkg::*;
  import alr_ctl_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     clear_i,
    input logic                     frame_start_i,
    input logic       [CtuColW-1:0] ctu_cols_i,
    input logic       [CtuRowW-1:0] ctu_rows_i,
    input logic                     slot_start_o,
    input token_vec_t               tokens_o,
    input logic                     fetch_done_i,
    input logic                     ime_done_i,
    input logic                     intra_done_i,
    input logic                     rc_done_i,
    input logic                     md_done_i,
    input logic                     lf_done_i,
    input logic                     cabac_done_i,
    input logic                     tail_done_o
);

  // Tokens of the previous cycle
  token_vec_t tokens_prev_q;
  logic       clear_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tokens_prev_q <= '0;
      clear_prev_q  <= 1'b0;
    end else begin
      tokens_prev_q <= tokens_o;
      clear_prev_q  <= clear_i;
    end
  end

  // Picture walk as the pipeline should see it
  logic                 frame_open_q;
  logic [  CtuColW-1:0] cols_q;
  logic [  CtuRowW-1:0] rows_q;
  logic [  CtuColW-1:0] expect_x_q;
  logic [  CtuRowW-1:0] expect_y_q;
  logic [  CtuIdxW-1:0] expect_idx_q;
  logic [  CtuIdxW-1:0] total;
  logic                 entry;
  logic [NumStages-1:0] stage_enter;

  assign total = CtuIdxW'(cols_q) * CtuIdxW'(rows_q);
  assign entry = slot_start_o && tokens_o[0].valid;

  always_comb begin
    for (int s = 0; s < NumStages; s++) begin
      stage_enter[s] = slot_start_o && tokens_o[s].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_open_q <= 1'b0;
      cols_q       <= '0;
      rows_q       <= '0;
      expect_x_q   <= '0;
      expect_y_q   <= '0;
      expect_idx_q <= '0;
    end else if (clear_i) begin
      frame_open_q <= 1'b0;
    end else if (frame_start_i) begin
      frame_open_q <= 1'b1;
      cols_q       <= ctu_cols_i;
      rows_q       <= ctu_rows_i;
      expect_x_q   <= '0;
      expect_y_q   <= '0;
      expect_idx_q <= '0;
    end else begin
      if (tail_done_o) begin
        frame_open_q <= 1'b0;
      end
      if (entry) begin
        expect_idx_q <= expect_idx_q + 1'b1;
        if (expect_x_q == cols_q - 1'b1) begin
          expect_x_q <= '0;
          expect_y_q <= expect_y_q + 1'b1;
        end else begin
          expect_x_q <= expect_x_q + 1'b1;
        end
      end
    end
  end

  // Next coding index expected in each stage
  logic [NumStages-1:0][CtuIdxW-1:0] stage_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_next_q <= '0;
    end else if (clear_i || frame_start_i) begin
      stage_next_q <= '0;
    end else begin
      for (int s = 0; s < NumStages; s++) begin
        if (stage_enter[s]) begin
          stage_next_q[s] <= stage_next_q[s] + 1'b1;
        end
      end
    end
  end

  // Done reports since the slot pulse
  logic [          2:0] s1_seen_q;
  logic [NumStages-1:0] seen_q;
  logic [          2:0] s1_seen_now;
  logic [NumStages-1:0] done_now;
  logic [NumStages-1:0] held_prev;

  assign s1_seen_now = s1_seen_q | {rc_done_i, intra_done_i, ime_done_i};
  assign done_now = {cabac_done_i, lf_done_i, md_done_i, &s1_seen_now, fetch_done_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_seen_q <= '0;
      seen_q    <= '0;
    end else if (clear_i || slot_start_o) begin
      s1_seen_q <= '0;
      seen_q    <= '0;
    end else begin
      s1_seen_q <= s1_seen_now;
      seen_q    <= seen_q | done_now;
    end
  end

  always_comb begin
    for (int s = 0; s < NumStages; s++) begin
      held_prev[s] = tokens_prev_q[s].valid;
    end
  end

  // Entry in raster order, with flags that match the position. The bank fields
  // are checked by the ownership properties below.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic entry_ok(input ctu_token_t token, input logic [CtuColW-1:0] x,
                                    input logic [CtuRowW-1:0] y, input logic [CtuIdxW-1:0] idx,
                                    input logic [CtuColW-1:0] cols,
                                    input logic [CtuIdxW-1:0] count);
    return (token.ctu_x == x) && (token.ctu_y == y) && (token.ctu_idx == idx) &&
           (idx < count) && (token.row_first == (x == '0)) &&
           (token.row_last == (x == cols - 1'b1)) && (token.frame_first == (idx == '0)) &&
           (token.frame_last == (idx == count - 1'b1));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Bank fields of two stages differ whenever both hold a CTU
  function automatic logic apart2(input logic valid_a, input logic valid_b,
                                  input logic [1:0] bank_a, input logic [1:0] bank_b);
    return !(valid_a && valid_b) || (bank_a != bank_b);
  endfunction

  function automatic logic src_apart(input token_vec_t t);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < 4; i++) begin
      for (int j = i + 1; j < 4; j++) begin
        ok &= apart2(t[i].valid, t[j].valid, t[i].src_bank, t[j].src_bank);
      end
    end
    return ok;
  endfunction

  function automatic logic sres_apart(input token_vec_t t);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < 3; i++) begin
      for (int j = i + 1; j < 3; j++) begin
        ok &= apart2(t[i].valid, t[j].valid, t[i].sres_bank, t[j].sres_bank);
      end
    end
    return ok;
  endfunction

  function automatic logic syn_apart(input token_vec_t t);
    logic ok;
    ok = 1'b1;
    for (int i = 2; i < 5; i++) begin
      for (int j = i + 1; j < 5; j++) begin
        ok &= apart2(t[i].valid, t[j].valid, t[i].syn_bank, t[j].syn_bank);
      end
    end
    return ok;
  endfunction

  function automatic logic banks_in_range(input token_vec_t t);
    logic ok;
    ok = 1'b1;
    for (int s = 0; s < NumStages; s++) begin
      ok &= !t[s].valid || ((t[s].sres_bank < 2'(SresBanks)) && (t[s].syn_bank < 2'(SynBanks)));
    end
    return ok;
  endfunction

  // Token flow
  sched_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slot_start_o || clear_prev_q || (tokens_o == tokens_prev_q));

  sched_shift :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !slot_start_o || (tokens_o[NumStages-1:1] == tokens_prev_q[NumStages-2:0]));

  sched_slot_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_start_o || frame_open_q);

  sched_entry_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !entry || entry_ok(
      tokens_o[0], expect_x_q, expect_y_q, expect_idx_q, cols_q, total
  ));

  sched_done_before_leave :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !slot_start_o || ((held_prev & ~seen_q) == '0));

  sched_frame_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !tail_done_o ||
                   (frame_open_q && (expect_idx_q == total) &&
                    (stage_next_q == {NumStages{total}})));

  for (genvar s = 0; s < NumStages; s++) begin : g_stage
    sched_stage_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !stage_enter[s] || (tokens_o[s].ctu_idx == stage_next_q[s]));
  end

  // Bank ownership
  sched_bank_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) banks_in_range(tokens_o));

  sched_src_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) src_apart(tokens_o));

  sched_sres_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sres_apart(tokens_o));

  sched_rec_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apart2(
      tokens_o[2].valid,
      tokens_o[3].valid,
      {
        1'b0, tokens_o[2].rec_bank
      },
      {
        1'b0, tokens_o[3].rec_bank
      }
  ));

  sched_syn_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) syn_apart(tokens_o));

  sched_sao_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apart2(
      tokens_o[3].valid,
      tokens_o[4].valid,
      {
        1'b0, tokens_o[3].sao_bank
      },
      {
        1'b0, tokens_o[4].sao_bank
      }
  ));

  sched_frame_done_cover :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tail_done_o && (total > 5));

endmodule

bind alr_ctl_sched alr_ctl_sched_sva u_sched_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (clear_i),
    .frame_start_i(frame_start_i),
    .ctu_cols_i   (ctu_cols_i),
    .ctu_rows_i   (ctu_rows_i),
    .slot_start_o (slot_start_o),
    .tokens_o     (tokens_o),
    .fetch_done_i (fetch_done_i),
    .ime_done_i   (ime_done_i),
    .intra_done_i (intra_done_i),
    .rc_done_i    (rc_done_i),
    .md_done_i    (md_done_i),
    .lf_done_i    (lf_done_i),
    .cabac_done_i (cabac_done_i),
    .tail_done_o  (tail_done_o)
);
