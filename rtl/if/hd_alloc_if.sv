// =============================================================================
// hd_alloc_if.sv
// Committed layer allocation from hd_rate to hd_t2
// =============================================================================

interface hd_alloc_if
  import hd_pkg::*;
();
  localparam int unsigned PARTS_MAX = LAYERS_MAX;
  localparam int unsigned PART_W = $clog2(PARTS_MAX + 1);

  logic                                  valid;
  logic                                  ready;
  hd_token_t                             tok;

  // per layer: every pass, or last hull point with slope at least threshold
  logic      [LAYERS_MAX-1:0]            every_pass;
  logic      [LAYERS_MAX-1:0][SLOPE_W:0] threshold;

  // exact packet bytes of each tile-part from the dry run
  logic      [    PART_W-1:0]            parts;
  logic      [ PARTS_MAX-1:0][     31:0] part_bytes;
  logic      [           7:0]            flags;

  logic                                  fill_valid;
  logic                                  fill_ready;
  logic      [           3:0]            fill_layer;
  logic      [     BLOCK_W-1:0]          fill_block;
  logic      [      PASS_W-1:0]          fill_passes;
  logic      [       LEN_W-1:0]          fill_bytes;

  modport src(
      output valid,
      input ready,
      output tok,
      output every_pass,
      output threshold,
      output parts,
      output part_bytes,
      output flags,
      output fill_valid,
      input fill_ready,
      output fill_layer,
      output fill_block,
      output fill_passes,
      output fill_bytes
  );

  modport dst(
      input valid,
      output ready,
      input tok,
      input every_pass,
      input threshold,
      input parts,
      input part_bytes,
      input flags,
      input fill_valid,
      output fill_ready,
      input fill_layer,
      input fill_block,
      input fill_passes,
      input fill_bytes
  );

  modport mon(
      input valid,
      input ready,
      input tok,
      input every_pass,
      input threshold,
      input parts,
      input part_bytes,
      input flags,
      input fill_valid,
      input fill_ready,
      input fill_layer,
      input fill_block,
      input fill_passes,
      input fill_bytes
  );
endinterface
