// Synchronous FIFO that keeps its entries in a register file, with the same
// ports, count and timing as alr_fifo. The two oldest entries sit in a head
// stage of flops, which the RAM refills a cycle after a read, so the head is
// always a register and a pushed entry can be popped in the next cycle.
`include "alr_assert.svh"

module alr_fifo_ram #(
    parameter int unsigned Width  = 8,
    parameter int unsigned Depth  = 16,
    parameter int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              push_valid_i,
    output logic              push_ready_o,
    input  logic [ Width-1:0] push_data_i,
    output logic              pop_valid_o,
    input  logic              pop_ready_i,
    output logic [ Width-1:0] pop_data_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  logic [CountW-1:0] count_q;
  logic [CountW-1:0] ram_count_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [1:0][Width-1:0] head_q;
  logic [1:0] head_count_q;
  logic read_pending_q;
  logic [Width-1:0] ram_rdata;
  logic push;
  logic pop;
  logic [1:0] kept;
  logic direct;
  logic ram_write;
  logic ram_read;

  assign push_ready_o = (count_q != CountW'(Depth));
  assign pop_valid_o = (count_q != '0);
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;
  assign pop_data_o = head_q[0];
  assign count_o = count_q;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // A push goes straight to the head stage only when nothing older waits in
  // the RAM, and the RAM is read whenever the head stage has room
  assign kept = head_count_q - 2'(pop) + 2'(read_pending_q);
  assign direct = push && (ram_count_q == '0) && (kept < 2'd2);
  assign ram_write = push && !direct;
  assign ram_read = (ram_count_q != '0) && (kept < 2'd2);

  alr_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_write),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_data_i),
      .re_i   (ram_read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  // Pointers and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      ram_count_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      head_count_q <= '0;
      read_pending_q <= 1'b0;
    end else if (clear_i) begin
      count_q <= '0;
      ram_count_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      head_count_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      count_q <= count_q + CountW'(push) - CountW'(pop);
      ram_count_q <= ram_count_q + CountW'(ram_write) - CountW'(ram_read);
      if (ram_write) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (ram_read) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      head_count_q   <= kept + 2'(direct);
      read_pending_q <= ram_read;
    end
  end

  // Head stage: the entries left after a pop, then the RAM word that
  // arrives, then a direct push
  always_ff @(posedge clk_i) begin
    logic [1:0][Width-1:0] next;
    logic [1:0] fill;
    next = head_q;
    fill = head_count_q;
    if (pop) begin
      next[0] = head_q[1];
      fill = fill - 2'd1;
    end
    if (read_pending_q) begin
      next[fill[0]] = ram_rdata;
      fill = fill + 2'd1;
    end
    if (direct) begin
      next[fill[0]] = push_data_i;
    end
    head_q <= next;
  end

  `ALR_ASSERT(fifo_ram_no_overflow, push_valid_i && !push_ready_o |-> !push)
  `ALR_ASSERT(fifo_ram_count_range, count_q <= CountW'(Depth))
  `ALR_ASSERT(fifo_ram_split,
              count_q == CountW'(head_count_q) + CountW'(read_pending_q) + ram_count_q)
  // The head is a register whenever the FIFO holds anything
  `ALR_ASSERT(fifo_ram_head_ready, count_q != '0 |-> head_count_q != '0)
  `ALR_ASSERT(fifo_ram_head_range, head_count_q <= 2'd2)
  `ALR_ASSERT_KNOWN(fifo_ram_pop_valid_known, pop_valid_o)

endmodule
