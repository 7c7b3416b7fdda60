// Single-port RAM, read data one cycle after the enable. Arrays are tiled from
// the ASAP7 single-port macros by the rule of alr_ram_tiling.svh and built from
// flops otherwise. We take the tiling with the fewest macros and, among those,
// the least macro area, where the last few bits of the word may sit in a
// narrower macro of another shape. Macros have no write mask, so a partial
// write is a read-modify-write in the owning unit.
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

  // Macro shapes, area in units of 0.001 um2
  localparam int unsigned NumShapes = 15;

  function automatic int unsigned shape_depth(input int unsigned shape);
    unique case (shape)
      0, 1, 2, 3, 4, 5: return 64;
      6:                return 32;
      7:                return 128;
      8, 9, 10, 11, 12: return 256;
      13:               return 512;
      default:          return 2048;
    endcase
  endfunction

  function automatic int unsigned shape_width(input int unsigned shape);
    unique case (shape)
      0:       return 20;
      1:       return 21;
      2:       return 22;
      3:       return 25;
      4:       return 28;
      5:       return 256;
      6:       return 46;
      7:       return 64;
      8:       return 32;
      9:       return 34;
      10:      return 64;
      11:      return 128;
      12:      return 256;
      13:      return 8;
      default: return 39;
    endcase
  endfunction

  function automatic longint unsigned shape_area(input int unsigned shape);
    unique case (shape)
      0:       return 53748;
      1:       return 56435;
      2:       return 59122;
      3:       return 67185;
      4:       return 75247;
      5:       return 1517411;
      6:       return 61810;
      7:       return 343985;
      8:       return 343985;
      9:       return 365484;
      10:      return 687971;
      11:      return 1375941;
      12:      return 2751883;
      13:      return 171993;
      default: return 3353857;
    endcase
  endfunction

  `include "alr_ram_tiling.svh"

  if (!UseMacros) begin : g_flops
    logic [ Width-1:0] mem_q [Depth];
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
        alr_ram_macro #(
            .Width     (PartWidth),
            .Depth     (Depth),
            .AddrW     (AddrW),
            .MacroWidth(shape_width(Shape)),
            .MacroDepth(shape_depth(Shape))
        ) u_tile (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .en_i   (en_i),
            .we_i   (we_i),
            .addr_i (addr_i),
            .wdata_i(wdata_i[Low+:PartWidth]),
            .rdata_o(rdata_o[Low+:PartWidth])
        );
      end
    end
  end

  `ALR_ASSERT(ram_addr_range, en_i |-> 32'(addr_i) < Depth)

endmodule
