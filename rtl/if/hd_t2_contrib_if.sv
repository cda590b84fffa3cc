// =============================================================================
// hd_t2_contrib_if.sv
// Code-block contributions into the packet header coder
// =============================================================================

interface hd_t2_contrib_if
  import hd_pkg::*;
  import hd_t2_pkg::*;
();
  logic                                    valid;
  logic                                    ready;
  hd_coder_op_e                            op;
  logic                                    trial;

  // packet, on OPEN and CLOSE
  logic                                    sop;
  logic                                    eph;
  logic                                    nonempty;
  // the coder numbers packets itself, and the bound checker compares
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [         15:0]            packet;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [          4:0]            layer;

  // precinct-band, on BAND
  logic         [   CELL_W-1:0]            width;
  logic         [   CELL_W-1:0]            height;
  logic         [  BLOCK_W-1:0]            base;

  // block position, on LAYOUT, MARK and CODE
  logic         [   CELL_W-1:0]            x;
  logic         [   CELL_W-1:0]            y;

  // contribution head, on the first beat of CODE
  logic                                    first;
  logic                                    last;
  logic                                    included;
  logic         [   PASS_W-1:0]            new_passes;
  logic         [  PLANE_W-1:0]            zero_planes;
  // at most LBLOCK_MAX, which the coder's bound checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [          4:0]            lblock;
  logic         [          4:0]            lblock_need;
  /* verilator lint_on UNUSEDSIGNAL */

  // codeword segments of the beat, oldest in entry 0
  logic         [    SEG_W-1:0]            seg_count;
  logic         [SEGS_BEAT-1:0][LEN_W-1:0] seg_length;
  logic         [SEGS_BEAT-1:0][      2:0] seg_log2;

  modport source(
      output valid,
      input ready,
      output op,
      output trial,
      output sop,
      output eph,
      output nonempty,
      output packet,
      output layer,
      output width,
      output height,
      output base,
      output x,
      output y,
      output first,
      output last,
      output included,
      output new_passes,
      output zero_planes,
      output lblock,
      output lblock_need,
      output seg_count,
      output seg_length,
      output seg_log2
  );

  modport coder(
      input valid,
      output ready,
      input op,
      input trial,
      input sop,
      input eph,
      input nonempty,
      input packet,
      input layer,
      input width,
      input height,
      input base,
      input x,
      input y,
      input first,
      input last,
      input included,
      input new_passes,
      input zero_planes,
      input lblock,
      input lblock_need,
      input seg_count,
      input seg_length,
      input seg_log2
  );

  modport mon(
      input valid,
      input ready,
      input op,
      input trial,
      input sop,
      input eph,
      input nonempty,
      input packet,
      input layer,
      input width,
      input height,
      input base,
      input x,
      input y,
      input first,
      input last,
      input included,
      input new_passes,
      input zero_planes,
      input lblock,
      input lblock_need,
      input seg_count,
      input seg_length,
      input seg_log2
  );
endinterface
