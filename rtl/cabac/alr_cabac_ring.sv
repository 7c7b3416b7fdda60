// Stream ring writer. Bytes of the output words are gathered into one
// 16-byte line at a time, and each line goes out as a single-beat write with
// strobes when it is full or a NAL unit ends. Bytes are placed only while the
// ring keeps one 16-byte slot free, and the write pointer moves when the
// write response of a line returns. After an error response the pointer stays
// at the failed line, the rest of the picture is dropped, and writing starts
// again there with the next picture. A picture with another ring base or size
// restarts the ring with both pointers at 0.
`include "alr_assert.svh"

module alr_cabac_ring
  import alr_pkg::*;
  import alr_cabac_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                clear_i,
    input logic                enable_i,
    input logic [AxiAddrW-1:0] base_i,
    input logic [        31:0] size_i,
    input logic                restart_i,
    input logic [        31:0] rdptr_i,

    input  logic      head_valid_i,
    input  out_word_t head_i,
    output logic      word_done_o,

    output logic                req_valid_o,
    input  logic                req_ready_i,
    output mem_wr_req_t         req_o,
    output logic                beat_valid_o,
    input  logic                beat_ready_i,
    output mem_wr_beat_t        beat_o,
    input  logic                resp_valid_i,
    input  logic                resp_err_i,
    output logic         [31:0] wrptr_o,
    output logic                err_o,

    output logic row_evt_o,
    output logic idle_o
);

  localparam int unsigned MaxLines = 8;

  typedef struct packed {
    logic [4:0] bytes;
    logic       row_end;
    logic       wrap;
  } line_rec_t;

  // Ring in use and its restart
  logic         [          AxiAddrW-1:0]      base_q;
  logic         [                  31:0]      size_q;
  logic                                       restart;

  // Write pointers and free space
  logic         [                  31:0]      issue_ptr_q;
  logic         [                  31:0]      wrptr_q;
  logic signed  [                  33:0]      space_q;
  logic                                       placed_q;
  logic         [                   3:0]      consumed_q;

  // Line being gathered
  logic         [                  15:0][7:0] line_data_q;
  logic         [                  15:0]      line_strb_q;
  logic         [          AxiAddrW-1:0]      line_addr_q;
  logic         [          AxiAddrW-1:0]      issue_addr_q;
  logic         [                   4:0]      line_bytes_q;

  // Line on offer to the write client
  logic                                       req_valid_q;
  logic                                       beat_valid_q;
  mem_wr_req_t                                req_q;
  mem_wr_beat_t                               beat_q;
  logic                                       issue_free;

  // Lines whose response is outstanding
  logic                                       rec_push;
  line_rec_t                                  rec_in;
  logic                                       rec_ready;
  logic                                       rec_valid;
  line_rec_t                                  rec_out;
  // The FIFO fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [$clog2(MaxLines+1)-1:0]      rec_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Placement of the head word's next bytes
  logic         [                   3:0]      offset;
  logic         [                   4:0]      avail;
  logic         [                   4:0]      room;
  logic         [                   4:0]      take;
  logic                                       finishing;
  logic                                       closing;
  logic                                       place;
  logic         [                  31:0]      ptr_next;
  logic                                       ptr_wrap;
  logic         [                  31:0]      issue_to_end_q;
  logic         [                  31:0]      rdptr_q;
  logic         [                  15:0][7:0] data_new;
  logic         [                  15:0]      strb_new;
  logic         [          AxiAddrW-1:0]      addr_new;

  // Write error state
  logic                                       failed_q;
  logic                                       resp_err;
  logic                                       drop;
  logic                                       resume;

  // The configuration changes only at a picture start, so a base or size that
  // differs from last cycle's marks the first cycle of a restarting picture.
  // After a soft reset the pointers are already 0 and restart_i is low.
  assign restart = restart_i && ((base_i != base_q) || (size_i != size_q));

  assign issue_free = !req_valid_q && !beat_valid_q;
  assign offset = issue_ptr_q[3:0];
  assign avail = 5'(head_i.count) - 5'(consumed_q);
  assign room = 5'd16 - 5'(offset);
  assign take = (avail < room) ? avail : room;
  assign finishing = (5'(consumed_q) + take == 5'(head_i.count));
  assign closing = (5'(offset) + take == 5'd16) || (finishing && head_i.nal_last);
  assign place = enable_i && head_valid_i && !placed_q && !failed_q &&
                 (space_q >= 34'(take)) && (!closing || (issue_free && rec_ready)) && !clear_i;
  // A line never crosses the end of the ring, so a placement that reaches the
  // end wraps to 0. The distance to the end is a register, which is fresh
  // because placements are at least two cycles apart.
  assign ptr_wrap = (issue_to_end_q == 32'(take));
  assign ptr_next = ptr_wrap ? 32'd0 : issue_ptr_q + 32'(take);
  // Line addresses come from registers, so no adder sits behind the strobes
  assign addr_new = (line_strb_q == '0) ? issue_addr_q : line_addr_q;

  always_comb begin
    data_new = line_data_q;
    strb_new = line_strb_q;
    for (int j = 0; j < 16; j++) begin
      if ((5'(j) >= 5'(offset)) && (5'(j) < 5'(offset) + take)) begin
        data_new[j] = head_i.data[8*(3'(4'(j)-offset+consumed_q))+:8];
        strb_new[j] = 1'b1;
      end
    end
  end

  // Once a line has failed, words are dropped until the next picture starts
  // with an empty response queue. Dropping also waits for that queue, so row
  // events stay in order.
  assign resp_err = resp_valid_i && rec_valid && resp_err_i;
  assign resume = enable_i && head_valid_i && failed_q && head_i.au_first &&
                  (consumed_q == '0) && !rec_valid && issue_free && !clear_i;
  assign drop = enable_i && head_valid_i && failed_q && !(head_i.au_first && (consumed_q == '0)) &&
                !rec_valid && issue_free && !clear_i;

  assign word_done_o = (place && finishing) || drop;
  assign rec_push = place && closing;
  assign rec_in = '{
          bytes: line_bytes_q + take,
          row_end: finishing && head_i.row_end,
          wrap: ptr_wrap
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      size_q <= '0;
      issue_ptr_q <= '0;
      issue_to_end_q <= '0;
      rdptr_q <= '0;
      space_q <= '0;
      placed_q <= 1'b0;
      consumed_q <= '0;
      line_data_q <= '0;
      line_strb_q <= '0;
      line_addr_q <= '0;
      issue_addr_q <= '0;
      line_bytes_q <= '0;
      req_valid_q <= 1'b0;
      beat_valid_q <= 1'b0;
      req_q <= '0;
      beat_q <= '0;
      failed_q <= 1'b0;
    end else if (clear_i) begin
      base_q <= base_i;
      size_q <= size_i;
      issue_ptr_q <= '0;
      issue_to_end_q <= '0;
      rdptr_q <= '0;
      space_q <= '0;
      placed_q <= 1'b0;
      consumed_q <= '0;
      line_data_q <= '0;
      line_strb_q <= '0;
      line_bytes_q <= '0;
      req_valid_q <= 1'b0;
      beat_valid_q <= 1'b0;
      failed_q <= 1'b0;
    end else if (restart) begin
      // The pointer copy and the space lag RING_RDPTR, so they restart with the
      // pointers. Space stays 0 until it is computed from the new pointers.
      base_q <= base_i;
      size_q <= size_i;
      issue_ptr_q <= '0;
      issue_to_end_q <= size_i;
      issue_addr_q <= base_i;
      rdptr_q <= '0;
      space_q <= '0;
      placed_q <= 1'b0;
    end else begin
      base_q <= base_i;
      size_q <= size_i;

      // The space check reads registers, so placement waits a cycle after each use
      placed_q <= place;
      issue_to_end_q <= size_q - issue_ptr_q;
      issue_addr_q <= base_q + AxiAddrW'({issue_ptr_q[31:4], 4'd0});
      // Both cases of (issue - rdptr) mod size side by side, to keep one adder deep
      // The read pointer is taken a cycle late, which only understates the space
      rdptr_q <= rdptr_i;
      if (issue_ptr_q >= rdptr_q) begin
        space_q <= signed'({2'b00, size_q}) - 34'sd16 - signed'({2'b00, issue_ptr_q}) +
            signed'({2'b00, rdptr_q});
      end else begin
        space_q <= signed'({2'b00, rdptr_q}) - signed'({2'b00, issue_ptr_q}) - 34'sd16;
      end

      if (req_valid_q && req_ready_i) req_valid_q <= 1'b0;
      if (beat_valid_q && beat_ready_i) beat_valid_q <= 1'b0;

      if (place) begin
        issue_ptr_q <= ptr_next;
        consumed_q  <= finishing ? 4'd0 : consumed_q + 4'(take);
        if (closing) begin
          req_valid_q <= 1'b1;
          beat_valid_q <= 1'b1;
          req_q.addr <= addr_new;
          req_q.len <= '0;
          beat_q.data <= data_new;
          beat_q.strb <= strb_new;
          beat_q.last <= 1'b1;
          line_data_q <= '0;
          line_strb_q <= '0;
          line_bytes_q <= '0;
        end else begin
          line_data_q  <= data_new;
          line_strb_q  <= strb_new;
          line_addr_q  <= addr_new;
          line_bytes_q <= line_bytes_q + take;
        end
      end

      // Write error: forget the line being gathered, which lies past the failed one
      if (drop) begin
        consumed_q <= '0;
      end
      if (resp_err) begin
        failed_q <= 1'b1;
        line_strb_q <= '0;
        line_bytes_q <= '0;
      end
      if (resume) begin
        failed_q <= 1'b0;
        placed_q <= 1'b1;
        issue_ptr_q <= wrptr_q;
      end
    end
  end

  alr_fifo #(
      .Width($bits(line_rec_t)),
      .Depth(MaxLines)
  ) u_lines (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(rec_push),
      .push_ready_o(rec_ready),
      .push_data_i (rec_in),
      .pop_valid_o (rec_valid),
      .pop_ready_i (resp_valid_i),
      .pop_data_o  (rec_out),
      .count_o     (rec_count)
  );

  // Write pointer, moved by returning responses in request order
  logic [31:0] wrptr_sum;

  assign wrptr_sum = rec_out.wrap ? 32'd0 : wrptr_q + 32'(rec_out.bytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrptr_q <= '0;
    end else if (clear_i || restart) begin
      wrptr_q <= '0;
    end else if (resp_valid_i && rec_valid && !resp_err_i && !failed_q) begin
      wrptr_q <= wrptr_sum;
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o = req_q;
  assign beat_valid_o = beat_valid_q;
  assign beat_o = beat_q;
  assign wrptr_o = wrptr_q;
  assign err_o = resp_err;
  assign row_evt_o = (resp_valid_i && rec_valid && rec_out.row_end) || (drop && head_i.row_end);
  assign idle_o = (line_strb_q == '0) && issue_free && !rec_valid && (consumed_q == '0);

  `ALR_ASSERT_HANDSHAKE(ring_req, req_valid_o, req_ready_i, req_o, clk_i, rst_ni, clear_i)
  `ALR_ASSERT_HANDSHAKE(ring_beat, beat_valid_o, beat_ready_i, beat_o, clk_i, rst_ni, clear_i)
  `ALR_ASSERT(ring_resp_expected, resp_valid_i |-> rec_valid)
  `ALR_ASSERT(ring_ptr_range, enable_i && size_q != '0 |-> issue_ptr_q < size_q && wrptr_q < size_q)
  `ALR_ASSERT(ring_restart_idle, restart |-> idle_o && !head_valid_i)
  `ALR_ASSERT(ring_restart_zero, restart |=> issue_ptr_q == '0 && wrptr_q == '0 && space_q == '0)
  `ALR_ASSERT(ring_no_overfill, place |-> space_q >= 34'(take))
  `ALR_ASSERT(ring_line_aligned, req_valid_o |-> req_o.addr[3:0] == '0)
  `ALR_COVER(ring_full_stall, enable_i && head_valid_i && space_q < 34'(take))
  `ALR_ASSERT(ring_no_place_failed, failed_q |-> !place)
  `ALR_ASSERT(ring_drop_resume_apart, !(drop && resume))
  `ALR_COVER(ring_error_resp, resp_valid_i && resp_err_i)
  `ALR_COVER(ring_resume, resume)
  `ALR_COVER(ring_restart, restart && enable_i)

endmodule
