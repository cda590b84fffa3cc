// =============================================================================
// hd_ram_macro_pkg.sv
// SRAM macro shapes and the choice of one
// =============================================================================

package hd_ram_macro_pkg;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } macro_shape_t;

  // ---------------------------------------------------------------------------
  // Bit-masked macros of the PDK, areas in square microns
  // ---------------------------------------------------------------------------

  // The one-port 8192x32 and the two-port 64-word macros have no bit mask and
  // are left out. A wrapper's case arms follow the index order below.
  localparam int unsigned ONE_PORT_SHAPES = 17;
  localparam int unsigned TWO_PORT_SHAPES = 8;

  function automatic macro_shape_t one_port_shape(input int unsigned index);
    case (index)
      0:       return '{depth: 64, width: 64, area: 50489};
      1:       return '{depth: 256, width: 8, area: 17547};
      2:       return '{depth: 256, width: 16, area: 28127};
      3:       return '{depth: 256, width: 32, area: 49488};
      4:       return '{depth: 256, width: 48, area: 70850};
      5:       return '{depth: 256, width: 64, area: 93181};
      6:       return '{depth: 512, width: 8, area: 26138};
      7:       return '{depth: 512, width: 16, area: 45309};
      8:       return '{depth: 512, width: 32, area: 79720};
      9:       return '{depth: 512, width: 64, area: 150102};
      10:      return '{depth: 1024, width: 8, area: 49419};
      11:      return '{depth: 1024, width: 16, area: 79674};
      12:      return '{depth: 1024, width: 32, area: 140183};
      13:      return '{depth: 1024, width: 64, area: 263946};
      14:      return '{depth: 2048, width: 64, area: 491634};
      15:      return '{depth: 4096, width: 8, area: 146413};
      default: return '{depth: 4096, width: 16, area: 257609};
    endcase
  endfunction

  function automatic macro_shape_t two_port_shape(input int unsigned index);
    case (index)
      0:       return '{depth: 256, width: 8, area: 38147};
      1:       return '{depth: 256, width: 16, area: 57521};
      2:       return '{depth: 256, width: 32, area: 96267};
      3:       return '{depth: 512, width: 8, area: 57397};
      4:       return '{depth: 512, width: 16, area: 88482};
      5:       return '{depth: 512, width: 32, area: 150650};
      6:       return '{depth: 1024, width: 16, area: 155154};
      default: return '{depth: 1024, width: 32, area: 264167};
    endcase
  endfunction

  function automatic macro_shape_t shape(input bit two_port, input int unsigned index);
    return two_port ? two_port_shape(index) : one_port_shape(index);
  endfunction

  // ---------------------------------------------------------------------------
  // Choice
  // ---------------------------------------------------------------------------

  // The shape with the smallest total area wins, counting every macro of the
  // array tiled in width and depth. The lower index wins a tie.
  function automatic int unsigned cheapest(input bit two_port, input int unsigned width,
                                           input int unsigned depth);
    int unsigned best = 0;
    longint      best_area = -1;
    int unsigned shapes = two_port ? TWO_PORT_SHAPES : ONE_PORT_SHAPES;
    for (int unsigned i = 0; i < shapes; i++) begin
      macro_shape_t candidate = shape(two_port, i);
      int unsigned  cols = (width + candidate.width - 1) / candidate.width;
      int unsigned  rows = (depth + candidate.depth - 1) / candidate.depth;
      longint       area = longint'(cols * rows) * longint'(candidate.area);
      if (best_area < 0 || area < best_area) begin
        best      = i;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
