// =============================================================================
// hd_ram_macro_pkg.sv
// SRAM macro shapes and the tiling of a wrapper
// =============================================================================

package hd_ram_macro_pkg;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
    bit          masked;
  } macro_shape_t;

  // A wrapper is built from main columns of one macro shape and, where that
  // is smaller, the remaining bits in columns of a second shape. Every column
  // is as deep as the wrapper, in rows of macros.
  typedef struct packed {
    bit          flops;
    int unsigned main_cell;
    int unsigned main_cols;
    int unsigned rest_cell;
    int unsigned rest_cols;
    longint      area;
  } tiling_t;

  // ---------------------------------------------------------------------------
  // Macros of the PDK, areas in square microns from their LEF sizes
  // ---------------------------------------------------------------------------

  // A wrapper's case arms follow the index order below. The macros without a
  // bit mask are chosen only for a wrapper whose writes are never masked.
  localparam int unsigned ONE_PORT_SHAPES = 18;
  localparam int unsigned TWO_PORT_SHAPES = 10;

  function automatic macro_shape_t one_port_shape(input int unsigned index);
    case (index)
      0:       return '{depth: 64, width: 64, area: 50489, masked: 1'b1};
      1:       return '{depth: 256, width: 8, area: 17547, masked: 1'b1};
      2:       return '{depth: 256, width: 16, area: 28127, masked: 1'b1};
      3:       return '{depth: 256, width: 32, area: 49488, masked: 1'b1};
      4:       return '{depth: 256, width: 48, area: 70850, masked: 1'b1};
      5:       return '{depth: 256, width: 64, area: 93181, masked: 1'b1};
      6:       return '{depth: 512, width: 8, area: 26138, masked: 1'b1};
      7:       return '{depth: 512, width: 16, area: 45309, masked: 1'b1};
      8:       return '{depth: 512, width: 32, area: 79720, masked: 1'b1};
      9:       return '{depth: 512, width: 64, area: 150102, masked: 1'b1};
      10:      return '{depth: 1024, width: 8, area: 49419, masked: 1'b1};
      11:      return '{depth: 1024, width: 16, area: 79674, masked: 1'b1};
      12:      return '{depth: 1024, width: 32, area: 140183, masked: 1'b1};
      13:      return '{depth: 1024, width: 64, area: 263946, masked: 1'b1};
      14:      return '{depth: 2048, width: 64, area: 491634, masked: 1'b1};
      15:      return '{depth: 4096, width: 8, area: 146413, masked: 1'b1};
      16:      return '{depth: 4096, width: 16, area: 257609, masked: 1'b1};
      default: return '{depth: 8192, width: 32, area: 939915, masked: 1'b0};
    endcase
  endfunction

  function automatic macro_shape_t two_port_shape(input int unsigned index);
    case (index)
      0:       return '{depth: 256, width: 8, area: 38147, masked: 1'b1};
      1:       return '{depth: 256, width: 16, area: 57521, masked: 1'b1};
      2:       return '{depth: 256, width: 32, area: 96267, masked: 1'b1};
      3:       return '{depth: 512, width: 8, area: 57397, masked: 1'b1};
      4:       return '{depth: 512, width: 16, area: 88482, masked: 1'b1};
      5:       return '{depth: 512, width: 32, area: 150650, masked: 1'b1};
      6:       return '{depth: 1024, width: 16, area: 155154, masked: 1'b1};
      7:       return '{depth: 1024, width: 32, area: 264167, masked: 1'b1};
      8:       return '{depth: 64, width: 22, area: 39384, masked: 1'b0};
      default: return '{depth: 64, width: 32, area: 52621, masked: 1'b0};
    endcase
  endfunction

  function automatic macro_shape_t shape(input bit two_port, input int unsigned index);
    return two_port ? two_port_shape(index) : one_port_shape(index);
  endfunction

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------

  // The layout flow refuses larger arrays. The area of a flop bit, with its
  // write enable and its share of the read multiplexer, was measured on
  // arrays of 1 to 1.6 kbit mapped to the slow standard cells (75 to 92).
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned FLOP_BIT_AREA = 90;

  // ---------------------------------------------------------------------------
  // Choice
  // ---------------------------------------------------------------------------

  function automatic longint column_area(input bit two_port, input int unsigned index,
                                         input int unsigned depth);
    macro_shape_t candidate = shape(two_port, index);
    return longint'((depth + candidate.depth - 1) / candidate.depth) * longint'(candidate.area);
  endfunction

  function automatic int unsigned columns(input bit two_port, input int unsigned index,
                                          input int unsigned width);
    macro_shape_t candidate = shape(two_port, index);
    return (width + candidate.width - 1) / candidate.width;
  endfunction

  // The tiling of least area wins, flops where they are smaller still. On a
  // tie one shape wins over two, and the lower index wins. A depth limit
  // other than 0 leaves out deeper macros, which read later.
  function automatic bit allowed(input bit two_port, input bit masked, input int unsigned index,
                                 input int unsigned depth_max);
    if (masked && !shape(two_port, index).masked) return 1'b0;
    return depth_max == 0 || shape(two_port, index).depth <= depth_max;
  endfunction

  function automatic tiling_t choose(input bit two_port, input bit masked, input int unsigned width,
                                     input int unsigned depth, input int unsigned depth_max = 0);
    tiling_t     best;
    int unsigned count;
    longint      bits;
    count = two_port ? TWO_PORT_SHAPES : ONE_PORT_SHAPES;
    best = '0;
    best.area = -1;

    // one shape
    for (int unsigned i = 0; i < count; i++) begin
      longint area;
      if (!allowed(two_port, masked, i, depth_max)) begin
        continue;
      end
      area = longint'(columns(two_port, i, width)) * column_area(two_port, i, depth);
      if (best.area < 0 || area < best.area) begin
        best.main_cell = i;
        best.main_cols = columns(two_port, i, width);
        best.rest_cols = 0;
        best.area      = area;
      end
    end

    // full main columns and a second shape for the rest
    for (int unsigned i = 0; i < count; i++) begin
      if (!allowed(two_port, masked, i, depth_max)) begin
        continue;
      end
      for (int unsigned main = 1; main < columns(two_port, i, width); main++) begin
        int unsigned rest_width = width - main * shape(two_port, i).width;
        for (int unsigned j = 0; j < count; j++) begin
          longint area;
          if (!allowed(two_port, masked, j, depth_max)) begin
            continue;
          end
          area = longint'(main) * column_area(two_port, i, depth) +
              longint'(columns(two_port, j, rest_width)) * column_area(two_port, j, depth);
          if (area < best.area) begin
            best.main_cell = i;
            best.main_cols = main;
            best.rest_cell = j;
            best.rest_cols = columns(two_port, j, rest_width);
            best.area      = area;
          end
        end
      end
    end

    bits = longint'(width) * longint'(depth);
    if (bits <= FLOP_BITS_MAX && bits * FLOP_BIT_AREA <= best.area) begin
      best       = '0;
      best.flops = 1'b1;
      best.area  = bits * FLOP_BIT_AREA;
    end
    return best;
  endfunction

  // Bits held by the main columns, the rest going to the second shape
  function automatic int unsigned main_width(input bit two_port, input tiling_t tiling,
                                             input int unsigned width);
    if (tiling.rest_cols == 0) begin
      return width;
    end
    return tiling.main_cols * shape(two_port, tiling.main_cell).width;
  endfunction

endpackage
