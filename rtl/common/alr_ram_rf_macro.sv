// Array of one ASAP7 register-file macro shape (one read and one write port),
// with the read row select registered for the read data
module alr_ram_rf_macro #(
    parameter int unsigned Width      = 64,
    parameter int unsigned Depth      = 32,
    parameter int unsigned AddrW      = (Depth > 1) ? $clog2(Depth) : 1,
    parameter int unsigned MacroWidth = 46,
    parameter int unsigned MacroDepth = 32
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

  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowSelW = (Rows > 1) ? $clog2(Rows) : 1;

  logic [Rows-1:0][Cols*MacroWidth-1:0] row_rdata;
  logic [Cols*MacroWidth-1:0] wdata_wide;
  logic [RowSelW-1:0] write_row;
  logic [RowSelW-1:0] read_row;
  logic [MacroAddrW-1:0] macro_waddr;
  logic [MacroAddrW-1:0] macro_raddr;

  assign wdata_wide = (Cols * MacroWidth)'(wdata_i);
  if (Rows > 1) begin : g_row_sel
    assign write_row = RowSelW'(waddr_i >> MacroAddrW);
    assign read_row  = RowSelW'(raddr_i >> MacroAddrW);
  end else begin : g_one_row
    assign write_row = '0;
    assign read_row  = '0;
    if (AddrW > MacroAddrW) begin : g_spare_addr
      // Address bits above the macro's are zero, which the wrapper asserts
      logic unused_addr;
      assign unused_addr = ^{waddr_i[AddrW-1:MacroAddrW], raddr_i[AddrW-1:MacroAddrW]};
    end
  end
  assign macro_waddr = MacroAddrW'(waddr_i);
  assign macro_raddr = MacroAddrW'(raddr_i);

  // Mask level that writes a bit. The fake macros define no function, so
  // this is the convention of our macro models, and nothing outside this
  // module may depend on it. Every write is a whole word.
  localparam logic MaskWrite = 1'b1;

  // One macro of the array, by its library name
  `define ALR_RF_MACRO(name) \
        name u_ram ( \
            .rclk     (clk_i), \
            .ren_in   (ren), \
            .raddr_in (macro_raddr), \
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]), \
            .wclk     (clk_i), \
            .wen_in   (wen), \
            .waddr_in (macro_waddr), \
            .wdata_in (wdata_wide[c*MacroWidth+:MacroWidth]), \
            .wmask_in ({MacroWidth{MaskWrite}}) \
        );

  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic ren;
    logic wen;
    assign ren = re_i && (read_row == RowSelW'(r));
    assign wen = we_i && (write_row == RowSelW'(r));
    for (genvar c = 0; c < Cols; c++) begin : g_col
      if (MacroDepth == 32 && MacroWidth == 46) begin : g_32x46
        `ALR_RF_MACRO(fakeregfile_32x46)
      end else if (MacroDepth == 64 && MacroWidth == 64) begin : g_64x64
        `ALR_RF_MACRO(fakeregfile_64x64)
      end else if (MacroDepth == 128 && MacroWidth == 64) begin : g_128x64
        `ALR_RF_MACRO(fakeregfile_128x64)
      end else begin : g_unsupported
        $error("alr_ram_rf_macro: no ASAP7 register file of this shape");
      end
    end
  end

  `undef ALR_RF_MACRO

  if (Rows > 1) begin : g_row_mux
    logic [RowSelW-1:0] read_row_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_o = Width'(row_rdata[read_row_q]);
  end else begin : g_row_direct
    logic unused_rst;
    assign unused_rst = rst_ni;
    assign rdata_o = Width'(row_rdata[0]);
  end

endmodule
