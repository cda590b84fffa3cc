================================
Hoddesdon-J2K Implementation
================================

1. Design
=========

The encoder is implemented in the IHP SG13G2 130 nm process with its
standard cells and SRAM macros. Every RAM of the design is an instance of
``hd_ram_1p`` or ``hd_ram_2p``. In simulation both wrappers hold a
behavioural array. In synthesis the macro ``HD_MACROS`` is defined, and every
wrapper is built from the PDK macros of least area, or kept in flops where
flops take less area still and the array holds at most 4,096 bits.
Simulation never defines ``HD_MACROS``, so every test runs the behavioural
arrays.

``make synth`` elaborates the whole encoder once, synthesizes each distinct
unit to standard cells with its hierarchy kept, times each unit, and then
times the default build of ``hd_top`` from the timing models of the units,
all at the slow corner (1.08 V, 125 C) against the 64 MHz clock. ``make pnr``
takes one synthesized unit through the OpenROAD flow at the slow and fast
corners.

2. SRAM mapping
===============

2.1 Macro choice
----------------

For each wrapper the tiling of least total area is chosen from the macros
below. A tiling is either one macro shape in as many columns as the width
needs, or full columns of one shape with the remaining bits in columns of a
second shape. Every column is as deep as the wrapper, in rows of macros.
The array is kept in flops instead when it holds at most 4,096 bits, the
limit of the layout flow, and its flops take no more area than that tiling.
A flop bit is counted at 90 square microns, which was measured on arrays of
1 to 1.6 kbit mapped to the slow standard cells (75 to 92 square microns
with the write enables and the read multiplexer). On a tie one shape wins
over two, and the shape listed first wins. The shapes, their areas from the
LEF sizes, the flop figure and the choice are kept once, in
``hd_ram_macro_pkg``, whose index order the case arms of the tiling modules
follow.

The macros that can be chosen are listed below.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macros with a bit mask (words x bits)
     - Macros without a bit mask
   * - ``hd_ram_1p``
     - 64x64, 256x8/16/32/48/64, 512x8/16/32/64, 1024x8/16/32/64,
       2048x64, 4096x8/16
     - 8192x32
   * - ``hd_ram_2p``
     - 256x8/16/32, 512x8/16/32, 1024x16/32
     - 64x22, 64x32

The write mask of a wrapper drives the bit mask of its macros. A macro
without a bit mask is chosen only for a wrapper whose parameter ``MASKED``
is 0, which its user sets where every write is a whole word. Such a wrapper
ignores its write mask in simulation too, so a masked write to it fails the
tests rather than only the silicon. ``MASKED`` is 1 by default.

2.2 Tiling
----------

``hd_ram_1p`` and ``hd_ram_2p`` instantiate one tiling module
(``hd_ram_1p_macro``, ``hd_ram_2p_macro``) for the main columns and, where
the tiling has a second shape, another for the upper bits (``g_rest``).
Within a tiling module the low address bits select the word in every macro
and the high bits select the macro row. Only the selected row has ``A_MEN``
(or ``B_MEN``) asserted. The row of the last read is registered and selects
the read data, so the output holds between reads as the behavioural array
does. Unused upper data and mask bits of the last macro column are tied
low. ``A_DLY`` is tied high as the macro datasheet requires, and every BIST
input is tied low.

``hd_ram_1p`` drives port A of a one-port macro with ``A_REN`` set to the
inverse of ``we``, so a write leaves the read data unchanged. ``hd_ram_2p``
writes through port A and reads through port B of a two-port macro.

2.3 Read and write of one address
---------------------------------

When ``hd_ram_2p`` reads and writes one address in one clock, the read
returns the old word. This is the behaviour of the PDK's two-port model, and
every caller forwards the new word itself. The macro datasheet does not
specify a collision of its two ports, so the rule rests on the model.

2.4 Memory table and macro budget
---------------------------------

``make memories`` lists every memory of the default build with its macros
and checks the macro area of each unit against its budget, from an
elaboration alone that takes a few seconds (``B=small`` and ``B=mid`` select
the other builds). It elaborates ``hd_top`` with slang with ``HD_MACROS`` and
``HD_MEMORY_TABLE`` defined. Under ``HD_MEMORY_TABLE`` every wrapper and
``hd_fifo`` reports its instance path, depth, width and whether it is kept
in flops, and every tiling module reports its macro shape and count.
``syn/memories.py`` takes the area of each macro from the size in its LEF
file under ``$PDK_ROOT`` and prints, for every unit, each memory with its
port count, depth, width, macros and their area, then the macro area of
every unit against its budget. Yosys cannot elaborate the report lines, so
synthesis never defines ``HD_MEMORY_TABLE``.

The macro budgets of the default build are listed below. The other units
have no budget of their own and count towards the total.

.. list-table::
   :header-rows: 1

   * - Unit
     - Macro area budget (mm²)
   * - ``hd_lane``, each of sixteen
     - 1.5
   * - ``hd_rate``
     - 8
   * - ``hd_t2``
     - 5
   * - ``hd_dwt``
     - 4
   * - Default build
     - 45

The target fails when slang or the PDK is missing, when a report line is
not understood, when a macro area in ``hd_ram_macro_pkg`` differs from its
LEF, when the lanes differ, when a wrapper keeps more than 4,096 bits in
flops and when a budget is missed. A FIFO of more than 4,096 bits is listed
as a note only, because Yosys does not infer a memory from its register
vector and the flow accepts it.

3. Synthesis and timing
=======================

3.1 Unit flow
-------------

``make synth`` runs ``syn/synth.sh``. The script elaborates ``hd_top`` from
``rtl/hd_top.f``, ``hd_ram_macro_pkg`` and the two macro tiling modules with
Yosys and ``read_slang``, keeping the hierarchy, with the Liberty views of
the macros loaded as black boxes. Each unit is then taken from that
hierarchy and mapped with its sub-units kept as modules. Adders are built as
Kogge-Stone carry trees, flops are mapped with ``dfflibmap`` and the logic
with ``abc`` at a 15,625 ps target, all against the slow standard-cell
Liberty. A unit that holds a flop array of more than 4,096 bits fails,
because the layout flow refuses it.

Each unit netlist is timed flat in OpenROAD with the slow Liberty files of
the cells and macros. Gain-based buffering (``repair_design
-pre_placement``) runs first, because ``abc`` leaves high-fanout nets
unbuffered, and the timing model of the buffered netlist is written out for
the whole-encoder run. There is no placement, so the clock is ideal and wires come from the
wire-load model. Only setup and hold checks at data pins are reported. The
reset is synchronous and enters every flop through its data logic, so it is
timed with the data.

3.2 Whole encoder
-----------------

The default build has more than two million cells, most of them in
sixteen identical lanes. Neither one Yosys run nor one flat OpenSTA run of that
netlist fits the memory of one build machine, so the whole encoder is timed
hierarchically. The glue logic of ``hd_top`` is mapped with every unit as a
black box, and each black box is renamed to its unit, so the sixteen lanes
all instantiate the one lane cell. The lanes differ only in ``LANE_ID``,
which no lane logic reads.

After its own timing, every unit netlist is reduced to an extracted timing
model (``write_timing_model``) at the slow corner. The model holds a setup
and hold check for every input bit that reaches a register, a clock to
output delay for every output bit driven by a register or a macro, and a
delay for every combinational path from an input to an output, with the
port delays of the constraints removed. OpenSTA then times the glue with
these models in place of the units, against the same constraints at the
ports of ``hd_top``. Every path that crosses a unit boundary is therefore
timed from its launch register in one unit to its capture register in
another, through any combinational path of a unit between them. Paths
inside a unit are covered by that unit's own timing. The nets between units
have no wire load, because nothing is placed.

Cell counts, flops, macros and area of the whole encoder are summed from the
units, with the lane counted sixteen times. Cells are standard cells only,
and SRAM macros are counted apart, as the logic budget requires.

3.3 Reports
-----------

The script fails when a tool, the PDK or a macro library is missing, when a
unit fails to synthesize or time, when a report section or a statistics
file is missing, when any unit or the assembled encoder has negative setup
slack, when a lane holds more than 60,000 cells or the default build more
than 1.3 million, and when a macro budget of section 2.4 is missed. The
results are in ``build/syn``, one folder a unit and ``top`` for the
assembled encoder, with ``summary.txt`` beside them. The
summary lists each unit with its worst setup path, the encoder by unit with
the budget checks, and the worst setup path to each of the 40 worst
endpoints of the assembled encoder. A unit whose timing model is missing
fails the run.

Every run also writes the memory table of ``make memories`` to
``memories.txt`` and prints, for every unit, its cells, flops, macros and
macro area followed by its memories, with the depth, width, macros chosen
and macro area of each, and then the macro area of every unit against its
budget. With ``top`` it gives the macro total of the default build against
45 mm². The run fails when a unit's netlist holds another number of macros
than its memory table, and when a macro budget is missed.

Every unit folder holds ``subunits.txt``, the cells, flops, macros and area
of every sub-unit of the unit, indented by level, with instances of a
generate loop summed on one line (``g_bank[*].u_coef``). The summary repeats
the table of the lane.

A subset of units can be given on the command line (``syn/synth.sh lane
cs``), and ``top`` runs the assembly from the unit models already in the
build folder. One unit runs at a time by default (``SYNTH_JOBS``), and each
tool run is held to 8 GB of virtual memory (``SYNTH_MEMORY_KB``). With
``SYNTH_REUSE=elab`` the last elaboration is kept, and with
``SYNTH_REUSE=netlist`` the existing netlists are only timed again.

3.4 Constraints
---------------

The constraints of ``syn/hd_syn.sdc`` are listed below. They serve both the
synthesis timing and the layout flow.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock period
     - 15.625 ns on ``clk``
   * - Clock uncertainty
     - 0.25 ns
   * - Input and output delay, maximum
     - 3.125 ns (a fifth of the period)
   * - Input and output delay, minimum
     - 0.5 ns
   * - Input drive
     - ``sg13g2_buf_4``
   * - Output load
     - 0.02 pF

A unit's ports face registers or short logic in the neighbouring unit, so a
fifth of the period is left on the far side of every port.

4. Results
==========

4.1 Run
-------

The results below are from one run of ``make synth`` on commit 375fdc6
(``375fdc629e8e5789a589807f633f92fe960ada46``) into an empty build folder,
with two units at a time (``SYNTH_JOBS=2``). Every unit was synthesized and
timed from one elaboration, and the whole encoder was then timed from the
unit models. The run took one hour, of which ``hd_rate`` and ``hd_t2`` took
22 to 24 minutes each. It ends with a failure, because the lane and the
default build are over their cell budgets (section 4.5). No setup check
fails.

4.2 Size
--------

The size of the default build by unit is listed below. Cells are standard
cells without the macros, the area includes the macros, and the lane row
counts all sixteen lanes. The glue of ``hd_top`` maps to no standard cell.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Flops
     - Macros
     - Area (mm²)
   * - ``hd_ctrl``
     - 1
     - 83,482
     - 16,430
     - 1
     - 1.76
   * - ``hd_ingest``
     - 1
     - 22,677
     - 2,705
     - 12
     - 1.51
   * - ``hd_dwt``
     - 1
     - 59,940
     - 9,359
     - 14
     - 4.71
   * - ``hd_quant``
     - 1
     - 63,919
     - 14,967
     - 4
     - 1.74
   * - ``hd_cbsched``
     - 1
     - 70,947
     - 14,485
     - 10
     - 2.16
   * - ``hd_lane``
     - 16
     - 1,259,040
     - 145,824
     - 592
     - 62.34
   * - ``hd_rate``
     - 1
     - 217,910
     - 35,795
     - 207
     - 32.35
   * - ``hd_t2``
     - 1
     - 200,277
     - 36,987
     - 61
     - 16.36
   * - ``hd_cs``
     - 1
     - 40,833
     - 9,165
     - 0
     - 0.81
   * - ``hd_axi_rd_arb`` (port A)
     - 1
     - 667
     - 91
     - 0
     - 0.01
   * - ``hd_axi_wr_arb`` (port A)
     - 1
     - 1,440
     - 417
     - 0
     - 0.03
   * - ``hd_axi_rd_arb`` (port B)
     - 1
     - 667
     - 91
     - 0
     - 0.01
   * - ``hd_axi_wr_arb`` (port B)
     - 1
     - 6,940
     - 829
     - 0
     - 0.10
   * - Total
     - 28
     - 2,028,739
     - 287,145
     - 901
     - 123.89

One lane holds 78,690 cells, 9,114 flops and 37 macros. Most of the macro
area of ``hd_rate`` is in its slot and record stores (88 macros, 13.0 mm²)
and the level memories of its header coder (95 macros, 13.1 mm²).

4.3 Unit timing
---------------

The worst setup path of each unit at the slow corner is listed below with
the unit's worst hold slack. Depth counts the gate levels between the launch
and capture registers, without the buffers that the timing step inserted. A
path from ``rst_n`` or another port carries the input delay of the
constraints.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Setup slack (ns)
     - Depth
     - Hold slack (ns)
   * - ``hd_ctrl``
     - ``front_job[2606]``
     - ``u_seq/slot_layout[510]``
     - 5.45
     - 49
     - -0.75
   * - ``hd_ingest``
     - ``rst_n``
     - ``job.ready``
     - 8.65
     - 3
     - -0.71
   * - ``hd_dwt``
     - ``u_lift/u_row_buffer`` macro
     - ``u_lift/u_vert_a/p2_sum[65]``
     - 2.10
     - 29
     - -0.82
   * - ``hd_quant``
     - ``setup_comp[0]``
     - ``u_bands/rects[38]``
     - 2.49
     - 46
     - -0.68
   * - ``hd_cbsched``
     - ``u_dispatch_order/rd_ptr[1]``
     - ``ready_rows[389]``
     - 3.77
     - 56
     - -0.95
   * - ``hd_lane``
     - ``u_bpc/g_bank[6].u_coef`` macro
     - ``u_bpc/save_max[4]``
     - 3.33
     - 22
     - -0.93
   * - ``hd_rate``
     - ``u_source/u_slots/g_slot[1].u_slot`` macro
     - ``sweep_packets[15]``
     - 0.32
     - 43
     - -0.65
   * - ``hd_t2``
     - ``u_engine/u_hdr/u_pack/p_beat[163]``
     - ``u_engine/u_hdr/u_pack/acc[0]``
     - 0.53
     - 53
     - -0.78
   * - ``hd_cs``
     - ``offset[1]``
     - ``pkt.ready``
     - 6.99
     - 21
     - 0.15
   * - ``hd_axi_rd_arb`` (port A)
     - ``m_rid[2]``
     - ``client[1].rdata[100]``
     - 7.75
     - 4
     - 0.17
   * - ``hd_axi_wr_arb`` (port A)
     - ``m_bid[4]``
     - ``client[0].bresp[0]``
     - 8.33
     - 4
     - 0.18
   * - ``hd_axi_rd_arb`` (port B)
     - ``m_rid[2]``
     - ``client[1].rdata[100]``
     - 7.75
     - 4
     - 0.17
   * - ``hd_axi_wr_arb`` (port B)
     - ``flush``
     - ``client[9].awready``
     - 4.46
     - 23
     - 0.17

Every unit meets 64 MHz before placement. The smallest margins are in
``hd_rate`` and ``hd_t2``. The ``hd_rate`` path starts at a read of the slot
store, which arrives 7.1 ns after the clock, and runs through ``u_source``
into the packet count of ``u_tally``. The ``hd_t2`` path stays
inside the header packer. Both margins hold no wire delay beyond the
wire-load model and no clock skew.

The hold slack before the clock tree is built is negative in every unit
but ``hd_cs`` and the arbiters, by up to 0.95 ns. It is left to hold repair
in the layout flow and does not fail the run. A read from a macro arrives
5.2 ns (``RM_IHPSG13_1P_256x48``) to 7.4 ns (``RM_IHPSG13_2P_1024x32``)
after the clock on the worst paths of this run, so a path that starts at a
macro output has about 8 to 10 ns for its logic.

4.4 Whole encoder
-----------------

The inter-unit paths of the whole encoder, timed from the unit models as
section 3.2 describes, meet the clock. The worst setup slack is 5.19 ns and
no inter-unit path fails. The worst hold slack is -0.89 ns, from
``u_cbsched/lanes_0_.fill_data[0]`` to ``g_lane_0_.u_lane/ctl.fill_data[0]``
against a hold time of 0.96 ns inside the lane model, and is left to hold
repair as above. The worst setup paths to the endpoints with the least
slack are listed below. A name is the unit pin that the path leaves or
enters.

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack (ns)
   * - ``g_lane_0_.u_lane/ctl.mq_active``
     - ``u_ctrl/lane_mq_active[0]``
     - 5.19
   * - ``u_cs/done.result[42]``
     - ``pslverr`` (port)
     - 6.23
   * - ``b_awready`` (port)
     - ``g_lane_9_.u_lane/axi.awready``
     - 6.28
   * - ``u_rate/alloc.fill_layer[3]``
     - ``u_t2/alloc.fill_layer[3]``
     - 6.34
   * - ``u_cs/done.result[42]``
     - ``u_ctrl/done_packet.result[42]``
     - 6.38
   * - ``u_t2/pkt.count[1]``
     - ``u_t2/pkt.ready``
     - 6.47

The worst path leaves a lane register 3.8 ns after the clock and meets a
setup time of 6.4 ns inside ``hd_ctrl``, with no glue logic between. The
path from ``u_t2/pkt.count`` to ``u_t2/pkt.ready`` passes through a
combinational path of ``hd_cs``. The paths of the other lanes and the other
``b_awready`` endpoints follow with slacks up to 6.9 ns. Names with
``g_lane_0_`` stand for ``g_lane[0]``, because the timing models rename
interface and generate arrays that way.

4.5 Budget failures
-------------------

``make synth`` fails two checks, both on size. The largest contributors are
listed below.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Largest parts
   * - Lane, at most 60,000 cells
     - 78,690
     - Three pass engines (33,504 cells), the rest of the bit-plane coder
       (19,451), MQ coder (11,054), hull unit (7,504), writer (6,609)
   * - Default build, at most 1.3 million cells
     - 2,028,739
     - Sixteen lanes (1,259,040), ``hd_rate`` (217,910), ``hd_t2``
       (200,277)

The header coders (106,608 cells in ``hd_rate`` and 113,399 in ``hd_t2``)
and precinct geometry (29,870 cells each) are the largest parts of the rate
and packet stages.

4.6 Later unit runs
-------------------

After that run the packet stage got its read-ahead pipeline and the rate
stage its one-packet fill trials. Both units were synthesized again alone
with ``syn/synth.sh`` at the slow corner, with the results below. The whole
encoder was not timed again from these two netlists.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Setup slack (ns)
     - Hold slack (ns)
   * - ``hd_rate``
     - 219,855
     - not recorded
     - 0.48
     - -0.65
   * - ``hd_t2``
     - 207,548
     - 39,109
     - 0.53
     - -0.75

4.7 Macro area
--------------

The area column of section 4.2 holds standard cells and macros together.
The macro area alone, from ``make memories`` on the design after the lane's
hull memories, the descriptor RAM and the ingest buffers were reshaped, is
listed below by unit. Units without a row hold no macro.

.. list-table::
   :header-rows: 1

   * - Unit
     - Macros
     - Macro area (mm²)
     - Budget (mm²)
   * - ``hd_ctrl``
     - 1
     - 0.14
     -
   * - ``hd_ingest``
     - 12
     - 0.63
     -
   * - ``hd_dwt``
     - 14
     - 3.70
     - 4
   * - ``hd_quant``
     - 4
     - 0.39
     -
   * - ``hd_cbsched``
     - 9
     - 0.75
     -
   * - ``hd_lane``, sixteen
     - 512
     - 36.01 (2.25 each)
     - 24 (1.5 each)
   * - ``hd_rate``
     - 152
     - 25.00
     - 8
   * - ``hd_t2``
     - 61
     - 12.92
     - 5
   * - Total
     - 765
     - 79.54
     - 45

The lane, ``hd_rate``, ``hd_t2`` and the total miss their budgets. In a lane
the coefficient banks of ``hd_bpc`` take 1.70 mm² and its stripe summary
0.15 mm², against 0.40 mm² in ``hd_rdhull``. In ``hd_rate`` and ``hd_t2``
most of the area is in two-port memories of 4,096 words (block state,
slots, records and the level 0 tag-tree nodes), which cost about 8 square
microns a bit against about 4 for the large one-port macros. Before the
reshaping the same elaboration gave 901 macros and 90.04 mm².

5. Layout
=========

``syn/config.mk`` and ``syn/pdn.tcl`` configure the OpenROAD flow of
``$FLOW_HOME`` for one unit, chosen by ``HD_UNIT`` (``quant`` by default).
The flow starts from the netlist of ``make synth`` (``netlist.v`` of the
unit, with its sub-units as modules and its ports split into bits), because
the unit ports are SystemVerilog interfaces that the flow cannot take as a
top level. The
configuration lists the LEF, GDS and Liberty files of every bit-masked macro
from ``$PDK_ROOT`` at the slow, typical and fast corners, runs the slow and
fast corners, and keeps a hold margin of 0.2 ns.

The macros bring ``VDD!``, ``VDDARRAY!`` and ``VSS!`` out on Metal4. The
power grid joins them to the core nets and reaches them with Metal5 stripes
across every macro, which connect to the TopMetal1 stripes of the core grid.

The floorplan step was started once on ``hd_ingest``. It read the netlist
and the macros, but its timing repair stayed at a worst slack of -4.25 ns
and the run was stopped before the power grid was built. That path was not
analysed. No unit has been placed or routed, so no layout result is reported
here.
