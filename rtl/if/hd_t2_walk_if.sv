// =============================================================================
// hd_t2_walk_if.sv
// Precinct walk from the iterator to a contribution source
// =============================================================================

interface hd_t2_walk_if
  import hd_pkg::*;
  import hd_t2_pkg::*;
();
  logic                       valid;
  logic                       ready;
  hd_coder_op_e               op;

  // precinct-band, on BAND
  logic         [ CELL_W-1:0] width;
  logic         [ CELL_W-1:0] height;
  logic         [BLOCK_W-1:0] base;

  // block, on every other operation
  logic         [BLOCK_W-1:0] block;
  logic         [ CELL_W-1:0] x;
  logic         [ CELL_W-1:0] y;

  modport iter(
      output valid,
      input ready,
      output op,
      output width,
      output height,
      output base,
      output block,
      output x,
      output y
  );

  modport source(
      input valid,
      output ready,
      input op,
      input width,
      input height,
      input base,
      input block,
      input x,
      input y
  );

  modport mon(
      input valid,
      input ready,
      input op,
      input width,
      input height,
      input base,
      input block,
      input x,
      input y
  );
endinterface
