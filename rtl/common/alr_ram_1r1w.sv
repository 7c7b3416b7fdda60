// Register file with one read and one write port, read data one cycle after
// the read enable. Arrays are tiled from the ASAP7 register-file macros by the
// rule of alr_ram_tiling.svh and built from flops otherwise.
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

  localparam int unsigned Bits = Width * Depth;
  localparam int unsigned IndexW = (Depth > 1) ? $clog2(Depth) : 1;

  // Macro shapes, area in units of 0.001 um2
  localparam int unsigned NumShapes = 3;

  function automatic int unsigned shape_depth(input int unsigned shape);
    unique case (shape)
      0:       return 32;
      1:       return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned shape_width(input int unsigned shape);
    unique case (shape)
      0:       return 46;
      default: return 64;
    endcase
  endfunction

  function automatic longint unsigned shape_area(input int unsigned shape);
    unique case (shape)
      0:       return 82413;
      1:       return 229324;
      default: return 275188;
    endcase
  endfunction

  `include "alr_ram_tiling.svh"

  if (!UseMacros) begin : g_flops
    logic [ Width-1:0] mem_q       [Depth];
    logic [IndexW-1:0] write_index;
    logic [IndexW-1:0] read_index;

    assign write_index = IndexW'(waddr_i);
    assign read_index  = IndexW'(raddr_i);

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
  end else begin : g_macro
    localparam int unsigned Tiling = best_tiling(Width, Depth);
    localparam int unsigned MainShape = Tiling / NumShapes;
    localparam int unsigned TailShape = Tiling % NumShapes;
    localparam int unsigned MainWidth = (Width / shape_width(MainShape)) * shape_width(MainShape);
    localparam int unsigned TailWidth = Width - MainWidth;

    for (genvar part = 0; part < 2; part++) begin : g_part
      localparam int unsigned Shape = (part == 0) ? MainShape : TailShape;
      localparam int unsigned Low = (part == 0) ? 0 : MainWidth;
      localparam int unsigned PartWidth = (part == 0) ? MainWidth : TailWidth;

      if (PartWidth > 0) begin : g_tile
        alr_ram_rf_macro #(
            .Width     (PartWidth),
            .Depth     (Depth),
            .AddrW     (AddrW),
            .MacroWidth(shape_width(Shape)),
            .MacroDepth(shape_depth(Shape))
        ) u_tile (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .we_i   (we_i),
            .waddr_i(waddr_i),
            .wdata_i(wdata_i[Low+:PartWidth]),
            .re_i   (re_i),
            .raddr_i(raddr_i),
            .rdata_o(rdata_o[Low+:PartWidth])
        );
      end
    end

    // The macros leave a read of the word being written undefined
    `ALR_ASSERT(ram_no_read_during_write, !(we_i && re_i && waddr_i == raddr_i))
  end

  `ALR_ASSERT(ram_waddr_range, we_i |-> 32'(waddr_i) < Depth)
  `ALR_ASSERT(ram_raddr_range, re_i |-> 32'(raddr_i) < Depth)

endmodule
