// Window allocation in both search rings. A window keeps the previous window's
// column groups and rows when it moves right by less than a window and up or
// down by at most RowMove rows, so only its new groups and new rows are
// fetched. Any other window, and any window while a ring holds more windows
// than its rows allow for, is fetched whole into a fresh run of slots.
`include "alr_assert.svh"

module alr_fetch_alloc
  import alr_pkg::*;
  import alr_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic frame_start_i,

    // Window of the CTU in S0, held while the request is up
    input logic request_i,
    input pos_t win_x_i,
    input pos_t win_y_i,

    // Ring state
    input logic [SlotW-1:0] ringa_wr_ptr_i,
    input logic [SlotW-1:0] ringa_free_i,
    input logic             ringa_newest_valid_i,
    input logic [SlotW-1:0] ringa_newest_base_i,
    input logic [      2:0] ringa_windows_i,
    input logic [SlotW-1:0] ringb_wr_ptr_i,
    input logic [SlotW-1:0] ringb_free_i,
    input logic             ringb_newest_valid_i,
    input logic [SlotW-1:0] ringb_newest_base_i,
    input logic [      2:0] ringb_windows_i,

    // Allocation in both rings
    output logic                  alloc_valid_o,
    output logic      [SlotW-1:0] alloc_base_a_o,
    output logic      [SlotW-1:0] alloc_base_b_o,
    output logic      [      2:0] alloc_phase_o,
    output logic      [SlotW-1:0] alloc_count_o,
    output logic                  alloc_reuse_o,
    output row_move_t             alloc_move_o,
    output row_move_t             alloc_chroma_move_o,

    // Groups of the window and the first group to fetch in every row
    output logic signed [GroupW-1:0] win_first_o,
    output logic signed [GroupW-1:0] win_last_o,
    output logic signed [GroupW-1:0] new_first_o
);

  logic                     prev_valid_q;
  pos_t                     prev_win_y_q;
  logic signed [GroupW-1:0] prev_first_q;
  logic signed [GroupW-1:0] prev_last_q;
  pos_t                     move;
  pos_t                     chroma_move;
  logic                     rows_kept;
  logic                     room_for_rows;
  logic                     reuse;
  logic signed [GroupW-1:0] new_span;
  logic        [ SlotW-1:0] new_count;
  logic        [ SlotW-1:0] shift;
  logic        [   SlotW:0] base_a_sum;
  logic        [   SlotW:0] base_b_sum;
  logic                     room;

  assign win_first_o = GroupW'(win_x_i >>> 3);
  assign win_last_o = GroupW'((win_x_i + pos_t'(WinWidth - 1)) >>> 3);

  // Rows: the move between the two windows, and in chroma between their halves
  assign move = win_y_i - prev_win_y_q;
  assign chroma_move = (win_y_i >>> 1) - (prev_win_y_q >>> 1);
  assign rows_kept = (move <= pos_t'(RowMove)) && (move >= -pos_t'(RowMove));

  // Each ring has rows for the moves of its later windows only
  assign room_for_rows = (ringa_windows_i <= 3'(RingALaterWindows)) &&
                         (ringb_windows_i <= 3'(RingBLaterWindows));

  // The run of slots must end with the window's last group, so a window that
  // ends before the previous one (13 groups after 14 from the same first
  // group) is fetched whole. Its last slot would miss the new rows otherwise.
  assign reuse = prev_valid_q && rows_kept && (win_first_o >= prev_first_q) &&
                 (win_first_o <= prev_last_q) && (win_last_o >= prev_last_q) &&
                 ringa_newest_valid_i && ringb_newest_valid_i && room_for_rows;
  assign new_first_o = reuse ? prev_last_q + 1'b1 : win_first_o;
  assign new_span = win_last_o - new_first_o + 1'b1;
  assign new_count = (new_span > 0) ? SlotW'(new_span) : '0;
  assign shift = SlotW'(win_first_o - prev_first_q);
  assign base_a_sum = (SlotW + 1)'(ringa_newest_base_i) + (SlotW + 1)'(shift);
  assign base_b_sum = (SlotW + 1)'(ringb_newest_base_i) + (SlotW + 1)'(shift);
  // One slot always stays free, so a full ring is never mistaken for an empty one
  assign room = (new_count < ringa_free_i) && (new_count < ringb_free_i);

  assign alloc_valid_o = request_i && room;
  assign alloc_phase_o = win_x_i[2:0];
  assign alloc_count_o = new_count;
  assign alloc_reuse_o = reuse;
  assign alloc_move_o = reuse ? row_move_t'(move) : '0;
  assign alloc_chroma_move_o = reuse ? row_move_t'(chroma_move) : '0;
  assign alloc_base_a_o = !reuse ? ringa_wr_ptr_i :
                          (base_a_sum >= (SlotW + 1)'(RingASlots)) ?
                          SlotW'(base_a_sum - (SlotW + 1)'(RingASlots)) : SlotW'(base_a_sum);
  assign alloc_base_b_o = !reuse ? ringb_wr_ptr_i :
                          (base_b_sum >= (SlotW + 1)'(RingBSlots)) ?
                          SlotW'(base_b_sum - (SlotW + 1)'(RingBSlots)) : SlotW'(base_b_sum);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
      prev_win_y_q <= '0;
      prev_first_q <= '0;
      prev_last_q  <= '0;
    end else if (clear_i) begin
      prev_valid_q <= 1'b0;
    end else if (alloc_valid_o) begin
      prev_valid_q <= 1'b1;
      prev_win_y_q <= win_y_i;
      prev_first_q <= win_first_o;
      prev_last_q  <= win_last_o;
    end else if (frame_start_i) begin
      prev_valid_q <= 1'b0;
    end
  end

  `ALR_ASSERT(
      move_fits,
      alloc_valid_o && reuse |-> (chroma_move <= pos_t'(RowMove / 2)) && (chroma_move >= -pos_t'(RowMove / 2)))
  `ALR_COVER(cover_reuse, alloc_valid_o && reuse)
  `ALR_COVER(cover_fresh, alloc_valid_o && !reuse && prev_valid_q)
  `ALR_COVER(cover_reuse_rows, alloc_valid_o && reuse && (move != '0))
  `ALR_COVER(cover_reuse_up, alloc_valid_o && reuse && (move < 0) && (new_count != '0))
  `ALR_COVER(
      cover_rows_too_far,
      alloc_valid_o && prev_valid_q && !rows_kept && (win_first_o >= prev_first_q) && (win_first_o <= prev_last_q))

endmodule
