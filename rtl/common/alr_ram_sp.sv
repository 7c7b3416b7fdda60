// Single-port RAM, read data one cycle after the enable. Arrays of up to
// 4,096 bits are flops; larger ones are tiled from ASAP7 single-port macros
// chosen by depth. Macros have no write mask, so a partial write is a
// read-modify-write in the owning unit.
`include "alr_assert.svh"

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

  localparam int unsigned Bits = Width * Depth;
  localparam int unsigned IndexW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam bit UseFlops = (Bits <= 4096);

  // Macro shape by depth
  localparam int unsigned MacroDepth = (Depth <= 64) ? 64 :
                                       (Depth <= 128) ? 128 :
                                       (Depth <= 256) ? 256 : 2048;
  localparam int unsigned MacroWidth = (Depth <= 64) ? 256 :
                                       (Depth <= 128) ? 64 :
                                       (Depth <= 256) ? ((Width > 64) ? 256 : 32) : 39;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowSelW = (Rows > 1) ? $clog2(Rows) : 1;

  if (UseFlops) begin : g_flops
    logic [Width-1:0] mem_q [Depth];
    logic [IndexW-1:0] index;

    assign index = IndexW'(addr_i);

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[index] <= wdata_i;
        end else begin
          rdata_o <= mem_q[index];
        end
      end
    end
  end else begin : g_macro
    logic [Rows-1:0][Cols*MacroWidth-1:0] row_rdata;
    logic [Cols*MacroWidth-1:0] wdata_wide;
    logic [RowSelW-1:0] row_sel;
    logic [MacroAddrW-1:0] macro_addr;

    assign wdata_wide = (Cols * MacroWidth)'(wdata_i);
    if (Rows > 1) begin : g_row_sel
      assign row_sel = RowSelW'(addr_i >> MacroAddrW);
    end else begin : g_one_row
      assign row_sel = '0;
    end
    assign macro_addr = MacroAddrW'(addr_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        alr_ram_macro #(
            .Width(MacroWidth),
            .Depth(MacroDepth)
        ) u_macro (
            .clk_i  (clk_i),
            .ce_i   (en_i && (row_sel == RowSelW'(r))),
            .we_i   (we_i),
            .addr_i (macro_addr),
            .wdata_i(wdata_wide[c*MacroWidth+:MacroWidth]),
            .rdata_o(row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    if (Rows > 1) begin : g_row_mux
      logic [RowSelW-1:0] row_sel_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          row_sel_q <= '0;
        end else if (en_i && !we_i) begin
          row_sel_q <= row_sel;
        end
      end

      assign rdata_o = Width'(row_rdata[row_sel_q]);
    end else begin : g_row_direct
      assign rdata_o = Width'(row_rdata[0]);
    end
  end

  `ALR_ASSERT(ram_addr_range, en_i |-> 32'(addr_i) < Depth)

endmodule
