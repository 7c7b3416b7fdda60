// Single-port RAM, read data one cycle after the enable. An array is tiled
// from ASAP7 single-port macros when it holds more than 4,096 bits, or at
// least 1,024 bits that fill at least half of the macro bits taken, and is
// built from flops otherwise. We take the tiling with the fewest macros and,
// among those, the least macro area, where the last few bits of the word may
// sit in a narrower macro of another shape. Macros have no write mask, so a
// partial write is a read-modify-write in the owning unit.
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

  function automatic int unsigned macros_for(input int unsigned shape, input int unsigned width,
                                             input int unsigned depth);
    return ((depth + shape_depth(shape) - 1) / shape_depth(shape)) *
        ((width + shape_width(shape) - 1) / shape_width(shape));
  endfunction

  // Count in the upper bits, so fewer macros always win over less area
  function automatic longint unsigned tiling_cost(input int unsigned count,
                                                  input longint unsigned area);
    return (longint'(count) << 40) + area;
  endfunction

  // Best tiling as {main shape, tail shape}. The main shape takes the whole
  // macros that fit in the word and the tail shape the bits left over.
  function automatic int unsigned best_tiling(input int unsigned width, input int unsigned depth);
    longint unsigned best_cost, cost, main_area, tail_area;
    int unsigned best, full, rest, main_count, tail_count;
    best_cost = '1;
    best = 0;
    for (int unsigned main_shape = 0; main_shape < NumShapes; main_shape++) begin
      full = width / shape_width(main_shape);
      rest = width - full * shape_width(main_shape);
      main_count = full * ((depth + shape_depth(main_shape) - 1) / shape_depth(main_shape));
      for (int unsigned tail_shape = 0; tail_shape < NumShapes; tail_shape++) begin
        tail_count = (rest == 0) ? 0 : macros_for(tail_shape, rest, depth);
        main_area = longint'(main_count) * shape_area(main_shape);
        tail_area = longint'(tail_count) * shape_area(tail_shape);
        cost = tiling_cost(main_count + tail_count, main_area + tail_area);
        if (cost < best_cost) begin
          best_cost = cost;
          best = main_shape * NumShapes + tail_shape;
        end
      end
    end
    return best;
  endfunction

  // Bits of every macro the tiling takes
  function automatic longint unsigned tiling_bits(input int unsigned width,
                                                  input int unsigned depth);
    int unsigned tiling, main_shape, tail_shape, main_width;
    longint unsigned bits;
    tiling = best_tiling(width, depth);
    main_shape = tiling / NumShapes;
    tail_shape = tiling % NumShapes;
    main_width = (width / shape_width(main_shape)) * shape_width(main_shape);
    bits = longint'(macros_for(main_shape, main_width, depth)) *
        shape_width(main_shape) * shape_depth(main_shape);
    if (width > main_width) begin
      bits += longint'(macros_for(tail_shape, width - main_width, depth)) *
          shape_width(tail_shape) * shape_depth(tail_shape);
    end
    return bits;
  endfunction

  localparam bit UseMacros = (Bits > 4096) ||
      ((Bits >= 1024) && (2 * longint'(Bits) >= tiling_bits(Width, Depth)));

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
