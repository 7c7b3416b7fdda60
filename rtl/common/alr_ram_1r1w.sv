// Register file with one read and one write port, read data one cycle after
// the read enable. ASAP7 has no macro with separate read and write addresses,
// so this is always built from flops and must stay small.
`include "alr_assert.svh"

module alr_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 16,
    parameter int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned IndexW = (Depth > 1) ? $clog2(Depth) : 1;

  logic [Width-1:0] mem_q [Depth];
  logic [IndexW-1:0] write_index;
  logic [IndexW-1:0] read_index;

  assign write_index = IndexW'(waddr_i);
  assign read_index = IndexW'(raddr_i);

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[write_index] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= mem_q[read_index];
    end
  end

  `ALR_ASSERT(ram_waddr_range, we_i |-> 32'(waddr_i) < Depth)
  `ALR_ASSERT(ram_raddr_range, re_i |-> 32'(raddr_i) < Depth)

endmodule
