// Window of three rows of the work store for the SAO statistics and the
// write-back, luma rows or rows of Cb and Cr. A row takes five cycles to read,
// two words a cycle, into a fill buffer while the reader works on the window.
// When the reader advances, the window moves down by one row and the next row
// starts to fill. Rows past the bottom of the store read as zero.
`include "alr_assert.svh"

module alr_lf_window
  import alr_pkg::*;
  import alr_lf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Reader
    input  logic                       start_i,
    input  logic                       chroma_i,
    input  logic [5:0]                 first_i,
    input  logic                       advance_i,
    output logic                       ready_o,
    output logic [5:0]                 center_o,
    output pix_t [2:0][  LumaSpan-1:0] rows_luma_o,
    output pix_t [2:0][ChromaSpan-1:0] rows_cb_o,
    output pix_t [2:0][ChromaSpan-1:0] rows_cr_o,

    // Work store words, a cycle after the request
    output logic       rd_o,
    output logic       rd_chroma_o,
    output logic [5:0] rd_row_o,
    output logic [2:0] rd_pair_o,
    input  pix_t [7:0] rd_data_i
);

  localparam int unsigned Lanes = 4 * RowWords;

  pix_t [      2:0][Lanes-1:0] win_q;
  pix_t [Lanes-1:0]            fill_q;
  logic [      1:0]            count_q;
  logic                        fill_valid_q;
  logic                        consumed_q;
  logic [      5:0]            center_q;
  logic                        chroma_q;
  logic [      5:0]            span;

  // Fetch of the row in the fill buffer
  logic [      5:0]            fetch_row_q;
  logic [      2:0]            fetch_pair_q;
  logic                        fetch_busy_q;
  logic                        arrive_q;
  logic [      2:0]            arrive_pair_q;
  logic                        arrive_zero_q;

  logic                        shift;
  logic                        issue;
  logic [      5:0]            issue_row;
  logic [      2:0]            issue_pair;

  // The next row starts in the cycle the window moves, so its first words
  // land after the fill buffer has been copied
  assign shift = fill_valid_q && (count_q != 2'd3 || consumed_q);
  assign issue = fetch_busy_q || shift;
  assign issue_row = fetch_busy_q ? fetch_row_q : fetch_row_q + 6'd1;
  assign issue_pair = fetch_busy_q ? fetch_pair_q : 3'd0;

  assign span = chroma_q ? 6'(ChromaSpan) : 6'(LumaSpan);
  assign rd_o = issue && !start_i && (issue_row < span);
  assign rd_chroma_o = chroma_q;
  assign rd_row_o = issue_row;
  assign rd_pair_o = issue_pair;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q       <= '0;
      fill_valid_q  <= 1'b0;
      consumed_q    <= 1'b0;
      center_q      <= '0;
      chroma_q      <= 1'b0;
      fetch_row_q   <= '0;
      fetch_pair_q  <= '0;
      fetch_busy_q  <= 1'b0;
      arrive_q      <= 1'b0;
      arrive_pair_q <= '0;
      arrive_zero_q <= 1'b0;
    end else if (clear_i) begin
      count_q      <= '0;
      fill_valid_q <= 1'b0;
      consumed_q   <= 1'b0;
      fetch_busy_q <= 1'b0;
      arrive_q     <= 1'b0;
    end else if (start_i) begin
      count_q      <= '0;
      fill_valid_q <= 1'b0;
      consumed_q   <= 1'b0;
      center_q     <= first_i - 6'd3;
      chroma_q     <= chroma_i;
      fetch_row_q  <= first_i - 6'd1;
      fetch_pair_q <= '0;
      fetch_busy_q <= 1'b1;
      arrive_q     <= 1'b0;
    end else begin
      if (advance_i) begin
        consumed_q <= 1'b1;
      end

      // Fetch, five pairs of words per row
      arrive_q      <= issue;
      arrive_pair_q <= issue_pair;
      arrive_zero_q <= (issue_row >= span);
      if (issue) begin
        fetch_row_q  <= issue_row;
        fetch_pair_q <= issue_pair + 3'd1;
        fetch_busy_q <= (issue_pair != 3'(RowPairs - 1));
      end
      if (arrive_q && arrive_pair_q == 3'(RowPairs - 1)) begin
        fill_valid_q <= 1'b1;
      end

      // Window moves down
      if (shift) begin
        fill_valid_q <= 1'b0;
        center_q     <= center_q + 6'd1;
        if (count_q != 2'd3) begin
          count_q <= count_q + 2'd1;
        end else begin
          consumed_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (arrive_q) begin
      for (int i = 0; i < 8; i++) begin
        fill_q[8*arrive_pair_q+i] <= arrive_zero_q ? '0 : rd_data_i[i];
      end
    end
    if (shift && !start_i) begin
      win_q <= {fill_q, win_q[2], win_q[1]};
    end
  end

  assign ready_o  = (count_q == 2'd3) && !consumed_q;
  assign center_o = center_q;

  // A chroma word holds two Cb samples and then the two Cr samples
  always_comb begin
    for (int i = 0; i < 3; i++) begin
      for (int c = 0; c < LumaSpan; c++) begin
        rows_luma_o[i][c] = win_q[i][c+Lanes-LumaSpan];
      end
      for (int c = 0; c < ChromaSpan; c++) begin
        rows_cb_o[i][c] = win_q[i][4*(c/2)+c%2];
        rows_cr_o[i][c] = win_q[i][4*(c/2)+2+c%2];
      end
    end
  end

  `ALR_ASSERT(window_advance_ready, advance_i |-> ready_o)
  `ALR_ASSERT(window_fill_order, arrive_q && arrive_pair_q == '0 |-> !fill_valid_q)
  `ALR_COVER(window_reader_waits, count_q == 2'd3 && consumed_q && !fill_valid_q)

endmodule
