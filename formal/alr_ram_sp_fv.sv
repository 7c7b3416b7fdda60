// Single-port RAM stand-in for proofs that do not depend on stored data
module alr_ram_sp #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    parameter int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // Read data is left undriven, so the proof takes it as a free value every cycle
  logic [Width-1:0] free_data;

  assign rdata_o = free_data;

endmodule
