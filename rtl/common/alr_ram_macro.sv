// Array of one ASAP7 single-port macro shape, Rows deep and Cols wide, with
// the row select registered for the read data
module alr_ram_macro #(
    parameter int unsigned Width      = 256,
    parameter int unsigned Depth      = 64,
    parameter int unsigned AddrW      = (Depth > 1) ? $clog2(Depth) : 1,
    parameter int unsigned MacroWidth = 256,
    parameter int unsigned MacroDepth = 64
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowSelW = (Rows > 1) ? $clog2(Rows) : 1;

  logic [Rows-1:0][Cols*MacroWidth-1:0] row_rdata;
  logic [Cols*MacroWidth-1:0] wdata_wide;
  logic [RowSelW-1:0] row_sel;
  logic [MacroAddrW-1:0] macro_addr;

  assign wdata_wide = (Cols * MacroWidth)'(wdata_i);
  if (Rows > 1) begin : g_row_sel
    assign row_sel = RowSelW'(addr_i >> MacroAddrW);
  end else begin : g_one_row
    assign row_sel = '0;
    if (AddrW > MacroAddrW) begin : g_spare_addr
      // Address bits above the macro's are zero, which the wrapper asserts
      logic unused_addr;
      assign unused_addr = ^addr_i[AddrW-1:MacroAddrW];
    end
  end
  assign macro_addr = MacroAddrW'(addr_i);

  // One macro of the array, by its library name
  `define ALR_RAM_MACRO(name) \
        name u_ram ( \
            .clk    (clk_i), \
            .ce_in  (ce), \
            .we_in  (we_i), \
            .addr_in(macro_addr), \
            .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]), \
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth]) \
        );

  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic ce;
    assign ce = en_i && (row_sel == RowSelW'(r));
    for (genvar c = 0; c < Cols; c++) begin : g_col
      if (MacroDepth == 64 && MacroWidth == 20) begin : g_64x20
        `ALR_RAM_MACRO(fakeram_64x20)
      end else if (MacroDepth == 64 && MacroWidth == 21) begin : g_64x21
        `ALR_RAM_MACRO(fakeram7_64x21)
      end else if (MacroDepth == 64 && MacroWidth == 22) begin : g_64x22
        `ALR_RAM_MACRO(fakeram_64x22)
      end else if (MacroDepth == 64 && MacroWidth == 25) begin : g_64x25
        `ALR_RAM_MACRO(fakeram7_64x25)
      end else if (MacroDepth == 64 && MacroWidth == 28) begin : g_64x28
        `ALR_RAM_MACRO(fakeram7_64x28)
      end else if (MacroDepth == 64 && MacroWidth == 256) begin : g_64x256
        `ALR_RAM_MACRO(fakeram7_64x256)
      end else if (MacroDepth == 32 && MacroWidth == 46) begin : g_32x46
        `ALR_RAM_MACRO(fakeram_32x46)
      end else if (MacroDepth == 128 && MacroWidth == 64) begin : g_128x64
        `ALR_RAM_MACRO(fakeram7_128x64)
      end else if (MacroDepth == 256 && MacroWidth == 32) begin : g_256x32
        `ALR_RAM_MACRO(fakeram7_256x32)
      end else if (MacroDepth == 256 && MacroWidth == 34) begin : g_256x34
        `ALR_RAM_MACRO(fakeram7_256x34)
      end else if (MacroDepth == 256 && MacroWidth == 64) begin : g_256x64
        `ALR_RAM_MACRO(fakeram_256x64)
      end else if (MacroDepth == 256 && MacroWidth == 128) begin : g_256x128
        `ALR_RAM_MACRO(fakeram_256x128)
      end else if (MacroDepth == 256 && MacroWidth == 256) begin : g_256x256
        `ALR_RAM_MACRO(fakeram7_256x256)
      end else if (MacroDepth == 512 && MacroWidth == 8) begin : g_512x8
        `ALR_RAM_MACRO(fakeram_512x8)
      end else if (MacroDepth == 2048 && MacroWidth == 39) begin : g_2048x39
        `ALR_RAM_MACRO(fakeram7_2048x39)
      end else begin : g_unsupported
        $error("alr_ram_macro: no ASAP7 macro of this shape");
      end
    end
  end

  `undef ALR_RAM_MACRO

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
    logic unused_rst;
    assign unused_rst = rst_ni;
    assign rdata_o = Width'(row_rdata[0]);
  end

endmodule
