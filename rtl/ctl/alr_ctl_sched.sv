// CTU slot scheduler. It holds the token of each of the five stages and starts
// the next slot in the cycle after every stage holding a valid token has
// reported done. CTUs of a picture enter stage 0 in raster order while their
// row has a credit, and otherwise a bubble enters so that the CTUs in flight
// keep moving. Bank fields count modulo their bank count per CTU entering.
`include "alr_assert.svh"

module alr_ctl_sched
  import alr_pkg::*;
  import alr_ctl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic clear_i,

    // Picture
    input logic               frame_start_i,
    input logic [CtuColW-1:0] ctu_cols_i,
    input logic [CtuRowW-1:0] ctu_rows_i,
    input logic [RowCntW-1:0] rows_ready_i,

    // Slots
    output logic       slot_start_o,
    output token_vec_t tokens_o,
    input  logic       fetch_done_i,
    input  logic       ime_done_i,
    input  logic       intra_done_i,
    input  logic       rc_done_i,
    input  logic       md_done_i,
    input  logic       lf_done_i,
    input  logic       cabac_done_i,

    // Status
    output logic                tail_done_o,
    output logic                slot_len_valid_o,
    output logic [SlotLenW-1:0] slot_len_o,
    output logic [ CtuRowW-1:0] next_row_o
);

  // Tokens and stage state
  token_vec_t                 tokens_q;
  logic                       slot_start_q;
  logic                       slot_open_q;
  logic       [NumStages-1:0] done_q;
  logic       [          2:0] s1_done_q;
  logic       [ SlotLenW-1:0] slot_cnt_q;

  // Picture walk
  logic                       walking_q;
  logic       [  CtuColW-1:0] last_col_q;
  logic       [  CtuRowW-1:0] last_row_q;
  logic       [  CtuColW-1:0] next_x_q;
  logic       [  CtuRowW-1:0] next_y_q;
  logic       [  CtuIdxW-1:0] next_idx_q;

  // Bank counters
  logic       [          1:0] src_bank_q;
  logic       [          1:0] sres_bank_q;
  logic                       rec_bank_q;
  logic       [          1:0] syn_bank_q;
  logic                       sao_bank_q;

  // Stage done
  logic       [          2:0] s1_done_now;
  logic       [NumStages-1:0] done_in;
  logic       [NumStages-1:0] done_now;
  logic       [NumStages-1:0] stage_clear;
  logic                       slot_complete;
  logic                       between_slots;
  logic                       can_enter;
  logic                       in_flight;
  logic                       advance;
  ctu_token_t                 new_token;

  assign s1_done_now = s1_done_q | {rc_done_i, intra_done_i, ime_done_i};
  assign done_in = {cabac_done_i, lf_done_i, md_done_i, &s1_done_now, fetch_done_i};

  always_comb begin
    for (int s = 0; s < NumStages; s++) begin
      done_now[s] = done_q[s] || done_in[s];
      stage_clear[s] = !tokens_q[s].valid || done_now[s];
    end
  end

  assign slot_complete = slot_open_q && (&stage_clear);
  assign between_slots = !slot_open_q || slot_complete;

  // Next slot
  assign can_enter = walking_q && (rows_ready_i > RowCntW'(next_y_q));
  always_comb begin
    in_flight = 1'b0;
    for (int s = 0; s < NumStages - 1; s++) begin
      in_flight |= tokens_q[s].valid;
    end
  end
  // A soft reset stops the slots at its own edge, but the tokens stay until the
  // units' clear a cycle later, so a unit that finished just before the edge
  // still reports done against its token.
  assign advance = between_slots && (can_enter || in_flight) && !soft_reset_i;

  always_comb begin
    new_token = '0;
    if (can_enter) begin
      new_token.valid = 1'b1;
      new_token.ctu_x = next_x_q;
      new_token.ctu_y = next_y_q;
      new_token.ctu_idx = next_idx_q;
      new_token.row_first = (next_x_q == '0);
      new_token.row_last = (next_x_q == last_col_q);
      new_token.frame_first = (next_idx_q == '0);
      new_token.frame_last = (next_x_q == last_col_q) && (next_y_q == last_row_q);
      new_token.src_bank = src_bank_q;
      new_token.sres_bank = sres_bank_q;
      new_token.rec_bank = rec_bank_q;
      new_token.syn_bank = syn_bank_q;
      new_token.sao_bank = sao_bank_q;
    end
  end

  // Slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tokens_q <= '0;
      slot_start_q <= 1'b0;
      slot_open_q <= 1'b0;
      done_q <= '0;
      s1_done_q <= '0;
      slot_cnt_q <= '0;
    end else if (clear_i) begin
      tokens_q <= '0;
      slot_start_q <= 1'b0;
      slot_open_q <= 1'b0;
      done_q <= '0;
      s1_done_q <= '0;
      slot_cnt_q <= '0;
    end else begin
      slot_start_q <= advance;
      if (advance) begin
        tokens_q <= {tokens_q[NumStages-2:0], new_token};
        slot_open_q <= 1'b1;
        done_q <= '0;
        s1_done_q <= '0;
        slot_cnt_q <= '0;
      end else begin
        if (slot_complete) begin
          slot_open_q <= 1'b0;
        end
        done_q <= done_now;
        s1_done_q <= s1_done_now;
        if (!(&slot_cnt_q)) begin
          slot_cnt_q <= slot_cnt_q + 1'b1;
        end
      end
    end
  end

  // Picture walk and banks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q <= 1'b0;
      last_col_q <= '0;
      last_row_q <= '0;
      next_x_q <= '0;
      next_y_q <= '0;
      next_idx_q <= '0;
      src_bank_q <= '0;
      sres_bank_q <= '0;
      rec_bank_q <= 1'b0;
      syn_bank_q <= '0;
      sao_bank_q <= 1'b0;
    end else if (soft_reset_i || clear_i) begin
      walking_q <= 1'b0;
      last_col_q <= '0;
      last_row_q <= '0;
      next_x_q <= '0;
      next_y_q <= '0;
      next_idx_q <= '0;
      src_bank_q <= '0;
      sres_bank_q <= '0;
      rec_bank_q <= 1'b0;
      syn_bank_q <= '0;
      sao_bank_q <= 1'b0;
    end else if (frame_start_i) begin
      walking_q  <= 1'b1;
      last_col_q <= ctu_cols_i - 1'b1;
      last_row_q <= ctu_rows_i - 1'b1;
      next_x_q   <= '0;
      next_y_q   <= '0;
      next_idx_q <= '0;
    end else if (advance && can_enter) begin
      if (new_token.frame_last) begin
        walking_q <= 1'b0;
      end
      if (new_token.row_last) begin
        next_x_q <= '0;
        next_y_q <= next_y_q + 1'b1;
      end else begin
        next_x_q <= next_x_q + 1'b1;
      end
      next_idx_q  <= next_idx_q + 1'b1;
      src_bank_q  <= src_bank_q + 1'b1;
      sres_bank_q <= (sres_bank_q == 2'(SresBanks - 1)) ? '0 : sres_bank_q + 1'b1;
      rec_bank_q  <= !rec_bank_q;
      syn_bank_q  <= (syn_bank_q == 2'(SynBanks - 1)) ? '0 : syn_bank_q + 1'b1;
      sao_bank_q  <= !sao_bank_q;
    end
  end

  assign slot_start_o = slot_start_q;
  assign tokens_o = tokens_q;
  assign tail_done_o = slot_complete && !clear_i && tokens_q[NumStages-1].valid &&
                       tokens_q[NumStages-1].frame_last;
  assign slot_len_valid_o = slot_complete && !clear_i;
  assign slot_len_o = slot_cnt_q;
  assign next_row_o = next_y_q;

  // Stage protocol
  `ALR_ASSERT(sched_done_needs_token_s0, fetch_done_i |-> tokens_q[0].valid && slot_open_q)
  `ALR_ASSERT(sched_done_needs_token_s2, md_done_i |-> tokens_q[2].valid && slot_open_q)
  `ALR_ASSERT(sched_done_needs_token_s3, lf_done_i |-> tokens_q[3].valid && slot_open_q)
  `ALR_ASSERT(sched_done_needs_token_s4, cabac_done_i |-> tokens_q[4].valid && slot_open_q)
  `ALR_ASSERT(sched_s1_done_needs_token,
              (ime_done_i || intra_done_i || rc_done_i) |-> tokens_q[1].valid && slot_open_q)
  `ALR_ASSERT(
      sched_no_done_at_start,
      slot_start_q |-> !(fetch_done_i || ime_done_i || intra_done_i || rc_done_i || md_done_i || lf_done_i || cabac_done_i))
  `ALR_ASSERT(sched_done_once, (done_q & done_in & 5'b11101) == '0)
  `ALR_ASSERT(sched_s1_done_once, (s1_done_q & {rc_done_i, intra_done_i, ime_done_i}) == '0)

  // Token order: each stage holds the CTU after the one in the next stage
  for (genvar s = 0; s < NumStages - 1; s++) begin : g_order
    `ALR_ASSERT(sched_token_order,
                tokens_q[s].valid && tokens_q[s+1].valid && !tokens_q[s].frame_first |->
                tokens_q[s].ctu_idx == tokens_q[s+1].ctu_idx + 1'b1)
  end
  `ALR_ASSERT(
      sched_slot_has_ctu,
      slot_start_q |-> |{tokens_q[0].valid, tokens_q[1].valid, tokens_q[2].valid, tokens_q[3].valid, tokens_q[4].valid})
  `ALR_ASSERT(sched_tokens_stable, !advance && !clear_i |=> $stable(tokens_q))
  `ALR_ASSERT(sched_bank_range, sres_bank_q < 2'(SresBanks) && syn_bank_q < 2'(SynBanks))
  `ALR_COVER(sched_bubble, advance && !can_enter && in_flight)
  `ALR_COVER(
      sched_full,
      advance && (&{tokens_q[0].valid, tokens_q[1].valid, tokens_q[2].valid, tokens_q[3].valid}) && can_enter)

endmodule
