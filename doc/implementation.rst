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
unit to standard cells as one flat netlist, times each unit, and then
times the default build of ``hd_top`` from the timing models of the units,
all at the slow corner (1.08 V, 125 C) against the 64 MHz clock. ``make pnr``
takes the units one at a time through the OpenROAD flow to a routed layout
at the slow and fast corners, and ``make gate`` runs the synthesized netlist
of the small build in simulation.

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
hierarchy, flattened and mapped. Flattening lets constants and unread
outputs of a sub-unit be removed across its boundary, which takes about a
fifth of the cells and flops out of the lane. ``hd_dwt`` keeps its
sub-units, because ``abc`` maps them in about a minute but had not mapped
the flattened unit after 45 minutes. Adders are built as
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
than 1.3 million, when ``hd_rate`` or ``hd_t2`` holds more than 90,000
cells or 15,000 flops, and when a macro budget of section 2.4 is missed. The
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

The results below are from ``make synth`` with four units at a time
(``SYNTH_JOBS=4``) on commit 00f50ec into an empty build folder, and from
``syn/synth.sh lane top`` on commit 44c3792, which changes only the lane,
into the same folder. Every other unit was synthesized from one elaboration
of commit 00f50ec. The run fails five budget checks (section 4.5). No setup
check fails.

4.2 Size
--------

The size of the default build by unit is listed below. Cells are standard
cells without the macros, and the lane row counts all sixteen lanes. The
glue of ``hd_top`` maps to no standard cell.

.. list-table::
   :header-rows: 1

One lane holds 52,873 cells, 6,332 flops and 22 macros.

4.3 Unit timing
---------------

The worst setup path of each unit at the slow corner is listed below with
the unit's worst hold slack. Depth counts the gate levels between the launch
and capture registers, without the buffers that the timing step inserted. A
path from ``rst_n`` or another port carries the input delay of the
constraints.

* - Unit
     - Instances
     - Cells
     - Flops
     - Macros
   * - ``hd_ctrl``
     - 1
     - 82,848
     - 16,392
     - 1
   * - ``hd_ingest``
     - 1
     - 28,393
     - 2,778
     - 12
   * - ``hd_dwt``
     - 1
     - 76,322
     - 9,349
     - 14
   * - ``hd_quant``
     - 1
     - 65,338
     - 14,745
     - 4
   * - ``hd_cbsched``
     - 1
     - 66,968
     - 12,810
     - 9
   * - ``hd_lane``
     - 16
     - 845,968
     - 101,312
     - 352
   * - ``hd_rate``
     - 1
     - 160,014
     - 21,337
     - 62
   * - ``hd_t2``
     - 1
     - 117,663
     - 16,947
     - 71
   * - ``hd_cs``
     - 1
     - 40,957
     - 9,161
     - 0
   * - ``hd_axi_rd_arb`` (port A)
     - 1
     - 667
     - 91
     - 0
   * - ``hd_axi_wr_arb`` (port A)
     - 1
     - 1,788
     - 505
     - 0
   * - ``hd_axi_rd_arb`` (port B)
     - 1
     - 667
     - 91
     - 0
   * - ``hd_axi_wr_arb`` (port B)
     - 1
     - 7,812
     - 928
     - 0
   * - Total
     - 28
     - 1,495,405
     - 206,446
     - 525

Every unit meets 64 MHz before placement. These margins hold no wire delay
beyond the wire-load model and no clock skew. The hold slack before the
clock tree is built is negative in every unit but ``hd_cs`` and the
arbiters, by up to 1.01 ns. It is left to hold repair in the layout flow
and does not fail the run.

4.4 Whole encoder
-----------------

The inter-unit paths of the whole encoder, timed from the unit models as
section 3.2 describes, meet the clock. The worst setup slack is +2.82 ns,
from ``g_lane_0_.u_lane/ctl.mq_active`` to ``u_ctrl/lane_mq_active[0]``,
and the other lanes' ``mq_active`` paths follow up to +4.97 ns. The
``fill_layer`` paths from ``u_rate`` to ``u_t2`` come next at +5.10 ns. The
worst hold slack is -0.97 ns and is left to hold repair as above. Names
with ``g_lane_0_`` stand for ``g_lane[0]``, because the timing models
rename interface and generate arrays that way.

4.5 Budget failures
-------------------

``make synth`` fails five checks, listed below. The lane, every macro
budget and the macro total are met.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
   * - ``hd_rate``, at most 90,000 cells
     - 160,014
   * - ``hd_rate``, at most 15,000 flops
     - 21,337
   * - ``hd_t2``, at most 90,000 cells
     - 117,663
   * - ``hd_t2``, at most 15,000 flops
     - 16,947
   * - Default build, at most 1.3 million cells
     - 1,495,405

4.6 Macro area
--------------

The macro area by unit, from the memory table of the same run, is listed
below. Units without a row hold no macro.

.. list-table::
   :header-rows: 1

   * - Unit
     - Macros
     - Macro area (mm²)
     - Budget (mm²)
   * - ``hd_ctrl``
     - 1
     - 0.26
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
     - 352
     - 23.26 (1.45 each)
     - 24 (1.5 each)
   * - ``hd_rate``
     - 62
     - 7.87
     - 8
   * - ``hd_t2``
     - 71
     - 4.94
     - 5
   * - Total
     - 525
     - 41.80
     - 45

5. Layout
=========

5.1 Flow
--------

``make pnr`` takes every unit (``PNR_UNITS`` in the Makefile) through the
stock OpenROAD flow of ``$FLOW_HOME`` on the ``ihp-sg13g2`` platform, one
unit at a time, and ``make pnr U=ingest`` takes one unit. The encoder is far
past 40,000 cells, so it is laid out unit by unit, and each unit is laid out
whole. The sixteen lanes share one netlist, so one lane layout stands for
all of them. Each run first synthesizes the unit with ``syn/synth.sh`` into
``build/syn_default`` (``B=small`` selects the small build and
``build/syn_small``), leaving the size and budget checks to ``make synth``,
and the flow starts from that netlist (``netlist.v`` of the unit, with its
ports split into bits), because the unit ports are SystemVerilog interfaces
that the flow cannot take as a top level. The flow's results are in
``build/pnr/default``.

Every unit uses the one configuration of ``syn/config.mk``, the power grid
of ``syn/pdn.tcl`` and the constraints of section 3.4, which give every port
apart from the clock separate minimum and maximum input or output delays.
The configuration lists the LEF, GDS and Liberty files of every macro from
``$PDK_ROOT`` at the slow, typical and fast corners. Its settings are listed
below.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Corners
     - slow (1.08 V, 125 C) and fast (1.32 V, -40 C)
   * - Core utilization
     - 30%, and 10% for the write arbiter of port B
   * - Placement density
     - 0.60
   * - Macro halo
     - 40 um
   * - Timing repair at the floorplan
     - none (``REMOVE_ABC_BUFFERS``)
   * - Hold repair margin
     - 0.1 ns beyond the clock uncertainty
   * - Buffers added by repair
     - at most 50% of the instances (``syn/repair.tcl``)
   * - Repair after global routing
     - none (``SKIP_INCREMENTAL_REPAIR``)
   * - Threads
     - every core of the machine (``NUM_CORES``, from ``nproc``)

Abc leaves the reset and other high-fanout nets unbuffered, and the flow
buffers them only at placement. A timing repair at the floorplan would see
slews of many nanoseconds (-28 ns of setup slack on ``hd_quant``), so it is
skipped and the first repair runs after placement. Hold checks carry the
clock uncertainty of 0.25 ns, and the repair adds 0.1 ns. The registers of
the AXI write arbiters nearly all face ports, and the ports' minimum input
delay of 0.5 ns leaves them about 0.05 ns short of hold after the clock
tree, so the arbiter of port A needs more hold buffers than the resizer's
default allowance of 20% of the instances. The incremental global route
after the repair of the routed design failed on ``hd_ingest`` inside
OpenROAD (``GRT-0183``, heap underflow in 3D maze routing), so that repair
is skipped, and the timing after the clock tree repair is checked again
from the extracted parasitics of the routed design. The write arbiter of
port B has 3,511 ports, more than the perimeter of a die at 30% utilization
holds at the default spacing of two tracks, so its die is sized for its
pins instead.

The macros bring ``VDD!``, ``VDDARRAY!`` and ``VSS!`` out on Metal4. The
power grid joins them to the core nets and reaches them with Metal5 stripes
across every macro, which connect to the TopMetal1 stripes of the core grid.

5.2 Unit sizes
--------------

The size of every unit, its port count after the ports are split into bits,
and the state of its layout are listed below. Cells are from the netlists
that the layout runs synthesized from the RTL of commit 5e6435d (the lane
before its reduction, ``hd_rate`` and ``hd_t2`` before their memory and
logic changes), except the AXI write arbiters, which were synthesized on
commit 4c949ee. Section 5.4 gives the results.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Ports
     - Layout in this revision's runs
   * - ``hd_ctrl``
     - 82,849
     - 22,235
     - stopped at the floorplan, not laid out
   * - ``hd_ingest``
     - 28,405
     - 3,370
     - in detailed routing at the end of the run
   * - ``hd_dwt``
     - 76,322, hierarchy kept
     - 3,293
     - in global routing at the end of the run
   * - ``hd_quant``
     - 65,342
     - 3,500
     - global routing failed with congestion
   * - ``hd_cbsched``
     - 66,977
     - 9,672
     - stopped in placement, not laid out
   * - ``hd_lane``
     - 61,045
     - 589
     - stopped in detailed routing (lane before its reduction)
   * - ``hd_rate``
     - 176,243
     - 4,232
     - stopped at the floorplan, not laid out
   * - ``hd_t2``
     - 137,611
     - 4,837
     - stopped in placement, not laid out
   * - ``hd_cs``
     - 40,957
     - 4,040
     - global routing failed with congestion, twice
   * - ``hd_axi_rd_arb`` (ports A and B)
     - 667
     - 562
     - routed, passes
   * - ``hd_axi_wr_arb`` (port A)
     - 1,788
     - 423
     - routed, passes
   * - ``hd_axi_wr_arb`` (port B)
     - 7,812
     - 3,511
     - routed, passes

The units exchange whole job descriptors, so ``hd_ctrl`` and ``hd_cbsched``
have far more ports than a die at 30% utilization holds on its perimeter at
two tracks a pin (about 10,700 and 11,300 places). Their layouts need a die
sized for the pins, as for the write arbiter of port B, or narrower unit
ports, and neither was tried.

5.3 Reports
-----------

After extraction the flow's final step runs ``syn/signoff.tcl``, which
writes ``6_signoff.rpt`` beside the flow's reports. It holds the number of
signal nets and of those without a wire (a net with fewer than two pins is
not counted), the cell, core and die area, and the worst setup and hold
slack at each corner from the extracted parasitics. ``syn/pnr_report.py``
reads it and the router's violation count (``5_2_route.json``), prints one
line a unit, and fails on a missing or stale report, a line it does not
parse, an unrouted net, a router DRC violation and a negative slack.
``make pnr`` fails when the flow fails on any unit.

5.4 Results
-----------

The routed units are listed below, each from ``make pnr U=<unit>`` (or the
same flow run on that unit's netlist) with the configuration of this
revision. The read arbiters were synthesized from commit 5e6435d and the
write arbiters from commit 4c949ee, whose arbiter RTL is that of this
revision. Slack is in nanoseconds from the extracted parasitics of the
routed design.

.. list-table::
   :header-rows: 1

   * - Unit
     - Nets
     - Unrouted
     - DRC
     - Setup slow
     - Hold slow
     - Setup fast
     - Hold fast
     - Die (mm²)
   * - ``hd_axi_rd_arb`` (port A)
     - 1,766
     - 0
     - 0
     - +5.642
     - +0.116
     - +7.741
     - +0.090
     - 0.047
   * - ``hd_axi_wr_arb`` (port A)
     - 3,887
     - 0
     - 0
     - +8.103
     - +0.163
     - +8.723
     - +0.094
     - 0.157
   * - ``hd_axi_rd_arb`` (port B)
     - 1,766
     - 0
     - 0
     - +5.642
     - +0.116
     - +7.741
     - +0.090
     - 0.047
   * - ``hd_axi_wr_arb`` (port B)
     - 18,340
     - 0
     - 0
     - +3.411
     - +0.149
     - +7.850
     - +0.068
     - 1.207

Every net of these units is routed, the router reports no DRC violation,
and every setup and hold slack is positive at both corners. Before the
change of its RTL, the write arbiter of port B missed setup at the slow
corner by 0.185 ns. Its worst path ran from the port's AWREADY through the
round-robin search of seventeen clients to every client's AWREADY, across a
die sized for 3,511 pins. The arbiter now drives each client's AWREADY from
a register and passes taken addresses to the port through a three-entry
queue, so no combinational path joins a port input to a client output. Its
worst path is now from ``flush`` into a register.

The other units did not pass in this revision's runs, as listed below.
Nine units were run side by side with the RTL work of the same session on
one eight-core machine, so every step took two to three times its
unloaded time.

.. list-table::
   :header-rows: 1

   * - Unit
     - Result
   * - ``hd_cs``
     - Global routing ended with congestion (``GRT-0116``). With the
       default pin placement the overflow was 195, in Metal5 and Metal3
       beside the pins of the job descriptor, which the pin placer had
       gathered on 450 um of the east edge. With the pins kept three
       tracks apart the overflow rose to 714, in a hot spot at the top
       right corner, so that setting was dropped.
   * - ``hd_quant``
     - Global routing ended with congestion, an overflow of 3,586, mostly
       in Metal4, over the macro that the macro placer put at the top left
       corner. The placer aligned only 6 of the 368 pins of each macro of
       the unit with the routing grid (``MPL-0002``).
   * - ``hd_ingest``
     - Detailed routing was in its first pass, with about 28,700
       violations, at the end of the session.
   * - The lane
     - Detailed routing of the lane before its reduction was stopped in its
       first pass, with about 25,800 violations, when the reduced lane was
       merged. The reduced lane was not laid out.
   * - ``hd_dwt``
     - In global routing at the end of the session.
   * - ``hd_ctrl``, ``hd_cbsched``
     - Stopped before pin placement, because their 22,235 and 9,672 ports
       do not fit the perimeter of a die at 30% utilization (section 5.2).
   * - ``hd_rate``, ``hd_t2``
     - Stopped in the floorplan and in placement, to leave the machine to
       the smaller units. They were not laid out.

6. Gate-level runs
==================

6.1 Netlist
-----------

``make gate`` synthesizes the small build with ``syn/synth.sh`` into
``build/syn_small`` and joins the netlist of the ``hd_top`` glue with the
netlist of every unit (``hier.v``, before ports are split) into one netlist
of ``hd_top`` in ``build/gate``, about 1.03 million cells with the four lanes.
The synthesis is skipped while its netlists are newer than its elaboration
and the elaboration is newer than the RTL. Its summary applies the default
build's budgets, so its verdict is logged and the run goes on when every
netlist is present. ``syn/gate.sh reset`` or ``syn/gate.sh test`` runs one
of the two steps below.

The standard cells are simulated with the PDK's own models
(``libs.ref/sg13g2_stdcell/verilog``), and the SRAM macros with the models
of ``dv/gate/hd_gate_sram.sv``, which are written under the PDK's macro
names. A macro model writes the masked bits of a word, reads on ``MEN`` and
``REN``, returns the old word when one port reads a word that the other
writes in the same clock, and starts with every word unknown.

6.2 Reset from unknown state
----------------------------

Icarus runs the whole netlist with ``-gno-specify``, from unknown values in
every flop and macro word (``dv/gate/tb_gate_reset.sv``). The testbench
holds ``rst_n`` low for eight clocks with every input idle, then high for 64
clocks, and samples the outputs half a clock after each rising edge. After
the first edge of reset it checks that ``pready``, ``pslverr``, ``irq`` and
every AXI ``VALID`` and ``READY`` output are low and that ``prdata`` is
zero. After reset it checks that these outputs are known, and that the ID,
address, length and ``WLAST`` of a channel are known while its ``VALID`` is
high.

6.3 Top-level test
------------------

Verilator took 2.6 GB and 276 seconds to translate the 83,483-cell netlist
of ``hd_ctrl`` alone, so the whole netlist of the small build does not fit
one build. The top-level test therefore runs the glue and the units of
``GATE_UNITS`` at gate level and every other unit as the word-level netlist
of the same elaboration (Yosys ``proc``, before any mapping). Those netlists
have the same ports and the same SRAM macros, which the same models
simulate. The testbench is the small build's top-level testbench, unchanged.
It passes parameters that the netlist no longer has, and the missing
parameters are waived. The default test is ``r1_2x2`` (``GATE_TEST``), a
lossless 2 x 2 tile whose codestream is compared byte for byte with the
model and decoded by ffmpeg.

6.4 Results
-----------

The reset step passed on the whole netlist of the small build
(``make gate`` on commit f8ffc53, whose RTL is that of commit f8ab09b). The
Icarus compiler took up to 11.4 GB for the netlist of about 1.03 million
cells, and the run 4.3 GB. No control output was unknown or outside its
reset value in any of the 71 clocks checked.

The top-level test has not run. Its build was started twice. With
``hd_cs``, ``hd_ingest`` and the four AXI arbiters at gate level, Verilator
wrote 891 MB of C++ in 408 files, of which 7 had compiled after three
minutes on two jobs. With the arbiters alone it wrote 754 MB, and the
compiler processes of its two largest units had reached 3.5 GB and 6.2 GB
after seven minutes. Both builds were stopped, because neither could finish
in the time that was left.
