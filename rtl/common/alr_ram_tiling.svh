// Tiling of a RAM wrapper's array from macro shapes, included inside the
// wrapper after its NumShapes, shape_depth, shape_width and shape_area. An
// array takes macros above 4,096 bits, and from 1,024 bits when it fills at
// least half of the bits of the macros its tiling takes.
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
function automatic longint unsigned tiling_bits(input int unsigned width, input int unsigned depth);
  int unsigned tiling, main_shape, tail_shape, main_width;
  longint unsigned bits;
  tiling = best_tiling(width, depth);
  main_shape = tiling / NumShapes;
  tail_shape = tiling % NumShapes;
  main_width = (width / shape_width(main_shape)) * shape_width(main_shape);
  bits = longint'(macros_for(main_shape, main_width, depth)) * shape_width(main_shape) *
      shape_depth(main_shape);
  if (width > main_width) begin
    bits += longint'(macros_for(tail_shape, width - main_width, depth)) * shape_width(tail_shape) *
        shape_depth(tail_shape);
  end
  return bits;
endfunction

localparam bit UseMacros = (Bits > 4096) || ((Bits >= 1024) && (2 * longint'(Bits) >= tiling_bits(
    Width, Depth
)));
