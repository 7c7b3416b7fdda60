// Register file with one read and one write port, read data one cycle after
// the read enable. The array is tiled from the ASAP7 register-file macros when
// it holds more than 4,096 bits, or at least 1,024 bits that fill at least half
// of the macro bits taken, and is built from flops otherwise. Tiling follows
// alr_ram_sp: fewest macros, then least area, with a narrower tail shape.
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

  function automatic int unsigned macros_for(input int unsigned shape, input int unsigned width,
                                             input int unsigned depth);
    return ((depth + shape_depth(shape) - 1) / shape_depth(shape)) *
        ((width + shape_width(shape) - 1) / shape_width(shape));
  endfunction

  function automatic longint unsigned tiling_cost(input int unsigned count,
                                                  input longint unsigned area);
    return (longint'(count) << 40) + area;
  endfunction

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
    logic [ Width-1:0] mem_q      [Depth];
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
