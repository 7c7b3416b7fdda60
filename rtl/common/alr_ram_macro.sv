// Selects the ASAP7 single-port macro of the given shape
module alr_ram_macro #(
    parameter int unsigned Width = 256,
    parameter int unsigned Depth = 64,
    parameter int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  if (Depth == 64 && Width == 256) begin : g_64x256
    fakeram7_64x256 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (Depth == 128 && Width == 64) begin : g_128x64
    fakeram7_128x64 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (Depth == 256 && Width == 256) begin : g_256x256
    fakeram7_256x256 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (Depth == 256 && Width == 32) begin : g_256x32
    fakeram7_256x32 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (Depth == 2048 && Width == 39) begin : g_2048x39
    fakeram7_2048x39 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else begin : g_unsupported
    $error("alr_ram_macro: no ASAP7 macro of this shape");
  end

endmodule
