// =============================================================================
// hd_t2_hdr_if.sv
// Header bytes and packet sizes from the header coder
// =============================================================================

interface hd_t2_hdr_if
  import hd_pkg::*;
();
  // header bytes of the real run, byte 0 in data[7:0]
  logic                  valid;
  logic                  ready;
  logic [AXI_DATA_W-1:0] data;
  logic [           4:0] count;

  // one pulse a packet, after its last header byte
  logic                  done;
  // not every sink needs the packet index or the size before stuffing
  /* verilator lint_off UNUSEDSIGNAL */
  logic [          15:0] packet;
  logic [          31:0] plain;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [          31:0] bytes;

  // nothing in flight
  logic                  idle;

  modport coder(
      output valid,
      input ready,
      output data,
      output count,
      output done,
      output packet,
      output bytes,
      output plain,
      output idle
  );

  modport sink(
      input valid,
      output ready,
      input data,
      input count,
      input done,
      input packet,
      input bytes,
      input plain,
      input idle
  );

  modport mon(
      input valid,
      input ready,
      input data,
      input count,
      input done,
      input packet,
      input bytes,
      input plain,
      input idle
  );
endinterface
