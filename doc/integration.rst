=====================================
Hoddesdon-J2K Top-Level Integration
=====================================

1. Design
=========

``hd_top`` joins the units of the encoder and brings out the flat ports of
the interface datasheet. It contains no logic of its own apart from port
wiring and the tie-off of interface fields that no unit reads. Every unit
is connected through the SystemVerilog interfaces of ``rtl/if``, and every
unit receives ``clk``, ``rst_n`` and the common ``flush`` of ``hd_ctrl``.

The units and their instance names are listed below.

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Stage
   * - ``u_ctrl``
     - ``hd_ctrl``
     - all
   * - ``u_ingest``
     - ``hd_ingest``
     - front
   * - ``u_dwt``
     - ``hd_dwt``
     - front
   * - ``u_quant``
     - ``hd_quant``
     - front
   * - ``u_cbsched``
     - ``hd_cbsched``
     - coding
   * - ``g_lane[n].u_lane``
     - ``hd_lane`` (``hd_bpc``, ``hd_mq``, ``hd_rdhull``, ``hd_lane_wr``)
     - coding
   * - ``u_rate``
     - ``hd_rate``
     - rate
   * - ``u_t2``
     - ``hd_t2``
     - packet
   * - ``u_cs``
     - ``hd_cs``
     - packet
   * - ``u_a_rd_arb``, ``u_a_wr_arb``
     - ``hd_axi_rd_arb``, ``hd_axi_wr_arb``
     - port A
   * - ``u_b_rd_arb``, ``u_b_wr_arb``
     - ``hd_axi_rd_arb``, ``hd_axi_wr_arb``
     - port B

The parameters ``NUM_CODERS``, ``CB_MAX_LOG2`` and ``LEVELS_MAX`` of
``hd_top`` are passed to ``hd_ctrl``, ``hd_cbsched`` and the lanes. The lane
count also sets the client count of the port B write arbiter.

2. Interface Map
================

The interface instances of ``hd_top`` are listed below with the unit that
drives each one and the unit that receives it.

.. list-table::
   :header-rows: 1

   * - Instance
     - Type
     - Source
     - Destination
   * - ``apb``
     - ``hd_apb_if``
     - top ports
     - ``hd_ctrl``
   * - ``job_ingest``, ``job_dwt``, ``job_quant``, ``job_sched``
     - ``hd_job_if``
     - ``hd_ctrl``
     - ``hd_ingest``, ``hd_dwt``, ``hd_quant``, ``hd_cbsched``
   * - ``job_rate``, ``job_t2``, ``job_cs``
     - ``hd_job_if``
     - ``hd_ctrl``
     - ``hd_rate``, ``hd_t2``, ``hd_cs``
   * - ``done_front``
     - ``hd_done_if``
     - ``hd_quant``
     - ``hd_ctrl``
   * - ``done_coding``
     - ``hd_done_if``
     - ``hd_cbsched``
     - ``hd_ctrl``
   * - ``done_rate``
     - ``hd_done_if``
     - ``hd_rate``
     - ``hd_ctrl``
   * - ``done_packet``
     - ``hd_done_if``
     - ``hd_cs``
     - ``hd_ctrl``
   * - ``pix``
     - ``hd_pix_if``
     - ``hd_ingest``
     - ``hd_dwt``
   * - ``coef``
     - ``hd_coef_if``
     - ``hd_dwt``
     - ``hd_quant``
   * - ``rowrdy``
     - ``hd_rowrdy_if``
     - ``hd_quant``
     - ``hd_cbsched``
   * - ``lanes[n]``
     - ``hd_lane_if``
     - ``hd_cbsched``
     - lane *n*
   * - ``alloc``
     - ``hd_alloc_if``
     - ``hd_rate``
     - ``hd_t2``
   * - ``pkt``
     - ``hd_pkt_if``
     - ``hd_t2``
     - ``hd_cs``
   * - ``a_rd[0..1]``, ``a_wr[0]``
     - ``hd_axi_rd_if``, ``hd_axi_wr_if``
     - port A clients
     - port A arbiters
   * - ``b_rd[0..1]``, ``b_wr[0..NUM_CODERS]``
     - ``hd_axi_rd_if``, ``hd_axi_wr_if``
     - port B clients
     - port B arbiters

``hd_ctrl`` also receives the ``busy`` and ``mq_active`` signals of every
lane for the performance counters. Their vectors are ``CODERS_MAX`` bits
wide, and the bits above ``NUM_CODERS`` are tied low.

Some interface fields are carried for monitors and unit testbenches but are
read by no unit at this level. They are gathered into one reduction in
``hd_top`` with a lint waiver, so that a field that loses its reader in a
later change is noticed. The fields are listed below.

.. list-table::
   :header-rows: 1

   * - Interface
     - Fields
   * - ``apb``
     - ``paddr[1:0]``, ``pprot``
   * - ``a_wr``, ``b_wr``
     - ``bresp[0]``, because ``EXOKAY`` counts as ``OKAY``
   * - ``done_*``
     - ``tok`` apart from the slot
   * - ``pix``
     - ``pair``, ``comp``, ``row_end``, ``comp_end``
   * - ``rowrdy``
     - ``seq``, ``block_row``
   * - ``alloc``
     - ``flags``
   * - ``pkt``
     - ``plan_tok``, ``part_start``

3. AXI Ports
============

Each port has one read and one write arbiter. A client sits at the arbiter
index equal to its AXI ID, except ``hd_cs``, which is the last write client
of port B and uses ID 16 through ``hd_axi_pkg::port_b_write_id_map``. The
clients are listed below.

.. list-table::
   :header-rows: 1

   * - Port
     - Channel
     - Index
     - ID
     - Client
     - Outstanding
   * - A
     - read
     - 0
     - 0
     - ``hd_ingest``
     - 8
   * - A
     - read
     - 1
     - 1
     - ``hd_cbsched`` block fetch
     - 8
   * - A
     - write
     - 0
     - 0
     - ``hd_quant``
     - 8
   * - B
     - read
     - 0
     - 0
     - ``hd_rate``
     - 8
   * - B
     - read
     - 1
     - 1
     - ``hd_t2``
     - 8
   * - B
     - write
     - 0 to ``NUM_CODERS`` - 1
     - 0 to ``NUM_CODERS`` - 1
     - lane *n*
     - 4
   * - B
     - write
     - ``NUM_CODERS``
     - 16
     - ``hd_cs``
     - 4

The arbiters drive ``SIZE``, ``BURST``, ``LOCK``, ``CACHE``, ``PROT`` and
``QOS`` of every burst, so a client presents only address, length and data.

4. Flush and Error Paths
========================

Each arbiter reports error responses and its idle state to ``hd_ctrl`` on
one index of ``axi_err_valid``, ``axi_err_id`` and ``axi_idle``. The indexes
are listed below.

.. list-table::
   :header-rows: 1

   * - Index
     - Arbiter
     - Result of an error
   * - 0
     - ``u_a_rd_arb``
     - ``AXI_A_READ``
   * - 1
     - ``u_a_wr_arb``
     - ``AXI_A_WRITE``
   * - 2
     - ``u_b_rd_arb``
     - ``AXI_B_READ``
   * - 3
     - ``u_b_wr_arb``
     - ``AXI_B_WRITE``

An abort raises ``flush``, which reaches every unit and all four arbiters in
the same clock. The arbiters then grant no new burst to the ports. A unit
keeps an address it already offers until it is taken, delivers the beats of
every write burst whose address was taken, and drops everything else. The
arbiters accept each address offered during the flush without issuing it
and answer it themselves, with zero read data or a write response of
``OKAY``, after the client's real responses. ``hd_ctrl`` holds ``flush``
until all four ``axi_idle`` bits are high, writes the status entries of the
aborted tiles, checks the ports again and halts the queue. A completion
with a result other than ``OK`` on any ``done_*`` interface starts the same
sequence. A unit added later must follow the same rules, or a flush can
leave a port waiting for beats that never come.

5. File Lists
=============

``rtl/hd_top.f`` lists the synthesizable sources in dependency order:
packages, interfaces, library, arbiters, then the units stage by stage and
``hd_top`` last. ``rtl/hd_chk.f`` lists every bound checker and its ``bind``
file, and is compiled after ``rtl/hd_top.f`` by tests only.

6. Verification
===============

The directed test ``dv/unit/smoke`` drives ``hd_top`` through its flat ports
with every bound checker compiled in. Each port is served by an in-order
AXI memory model with a read latency of 40 clocks, a write response 4 clocks
after the last beat and, with ``+stall``, random ``READY`` and ``VALID``
gaps on every channel. A write becomes visible at its response, so a read
that overtakes its write returns old data. Registers are accessed at the
offsets of ``sw/hd_regs.h`` through DPI-C.

A case writes a source image, sets ``WORK_BASE`` and ``SLOT_SIZE``, submits
one descriptor per tile and polls ``STAT_INFO`` under a cycle watchdog. It
checks every status entry, joins the tile outputs, checks that they start
with SOC and SIZ and end with EOC, writes them to ``build/smoke`` and decodes
them with ffmpeg. Every decoded sample must equal its source. The plusarg
``+trace`` prints the sample, coefficient, block-row, lane and packet
streams and every stage hand-off, and a watchdog expiry prints the
handshake state of every stage.

The cases are listed below. Every tile is lossless with 5/3, one layer,
LRCP, guard bits of 2 and one precinct per resolution.

.. list-table::
   :header-rows: 1

   * - Test
     - Image
   * - ``smoke_gray8``
     - 8 x 8, one component, 8 bits, one level, 4 x 4 blocks
   * - ``smoke_gray16_l2``
     - 16 x 16, 8 bits, two levels, 4 x 4 blocks
   * - ``smoke_rct16``
     - 16 x 16, three components with RCT, two levels, 4 x 4 blocks
   * - ``smoke_gray12_l3``
     - 32 x 24, 12 bits, three levels, 8 x 8 blocks
   * - ``smoke_odd_origin``
     - 13 x 11 at image origin (3, 5), two levels
   * - ``smoke_one_sample``
     - 1 x 1, one level
   * - ``smoke_signed16``
     - 24 x 20, signed 16 bits, two levels, 8 x 4 blocks
   * - ``smoke_rct12_l5``
     - 64 x 64, three components with RCT, 12 bits, five levels, 32 x 32
       blocks
   * - ``smoke_style_all``
     - 32 x 32, 10 bits, all six code-block style flags
   * - ``smoke_bypass``
     - 32 x 32, 12 bits, bypass only
   * - ``smoke_tiles_2x2``
     - 32 x 24 image in four tiles, submitted together
   * - ``smoke_tiles_rct``
     - 40 x 16 image with RCT in three tiles
   * - ``smoke_stall_rct16``, ``smoke_stall_tiles_2x2``
     - As above with 30% random stalls on every AXI channel
   * - ``smoke_four_comps``
     - 20 x 12, four components, RCT on the first three, 4 x 8 blocks
   * - ``smoke_block64``
     - 128 x 64, one level, 64 x 64 blocks

7. Results
==========

The commands below were run on the default build.

.. code-block:: text

   verilator --lint-only -Wall rtl/lint/waivers.vlt -f rtl/hd_top.f --top-module hd_top
   slang --top hd_top -f rtl/hd_top.f
   make elab
   python3 scripts/run_tests.py --only smoke

The lint and elaboration runs were repeated with ``-GNUM_CODERS=4
-GCB_MAX_LOG2=4 -GLEVELS_MAX=1``. The outcomes are listed below.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - Verilator lint, both builds
     - Clean once the package waiver pattern matches relative paths
       (``*rtl/pkg/*``). With the committed pattern seven unused package
       constants of ``hd_pkg`` are reported.
   * - slang, both builds
     - Clean
   * - Yosys elaboration, both builds
     - ``check -assert`` and the latch selection pass. The undriven-net
       search of ``make elab`` reports cell ports tied to x, which are the
       clock inputs of asynchronous memory read ports and the padding of
       constant lookup tables indexed past their end, not undriven nets.
   * - ``smoke_gray8`` to ``smoke_tiles_rct``
     - Pass, decoded bit for bit by ffmpeg
   * - ``smoke_stall_rct16``, ``smoke_stall_tiles_2x2``
     - Pass. The stalled three-component tile finished in the same clock
       count as the unstalled one, so the effect of ``+stall`` is not yet
       confirmed.
   * - ``smoke_four_comps``
     - Fails. The rate stage takes the tile and never completes it.
   * - ``smoke_block64``
     - Fails. A port A read burst breaks the burst rule of the read
       arbiter checker.

The cases were run from the test binary one by one. The small build was
not simulated. No synthesis, timing or gate-level run has been
made of ``hd_top``.
