================================
Hoddesdon-J2K Implementation
================================

1. Design
=========

The encoder is implemented in the IHP SG13G2 130 nm process with its
standard cells and SRAM macros. Every RAM of the design is an instance of
``hd_ram_1p`` or ``hd_ram_2p``. In simulation both wrappers hold a
behavioural array. In synthesis the macro ``HD_MACROS`` is defined, and every
wrapper whose array holds more than 4,096 bits is built from PDK macros
instead. Smaller arrays stay in flops. Simulation never defines
``HD_MACROS``, so every test runs the behavioural arrays.

``make synth`` elaborates the whole encoder once, synthesizes each distinct
unit to standard cells with its hierarchy kept, times each unit, and then
assembles and times the default build of ``hd_top`` from the unit netlists,
all at the slow corner (1.08 V, 125 C) against the 64 MHz clock. ``make pnr``
takes one synthesized unit through the OpenROAD flow at the slow and fast
corners.

2. SRAM mapping
===============

2.1 Macro choice
----------------

The wrappers use only the macros with a bit mask, so that the write mask of
the wrapper drives ``A_BM`` directly. The one-port 8192x32 macro and the
two-port 64x22 and 64x32 macros have no bit mask and are not used. For each
wrapper the macro shape with the smallest total area is chosen, counting
every macro of the tiled array, and the array is tiled in width and depth.
The shapes, their areas and the choice are kept once, in
``hd_ram_macro_pkg``, which both tiling modules use. The case arms of each
tiling module follow the shape index of that package.

The macros that can be chosen are listed below.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macro shapes (words x bits)
   * - ``hd_ram_1p``
     - 64x64, 256x8/16/32/48/64, 512x8/16/32/64, 1024x8/16/32/64,
       2048x64, 4096x8/16
   * - ``hd_ram_2p``
     - 256x8/16/32, 512x8/16/32, 1024x16/32

2.2 Tiling
----------

The low address bits select the word in every macro and the high bits select
the macro row. Only the selected row has ``A_MEN`` (or ``B_MEN``) asserted.
The row of the last read is registered and selects the read data, so the
output holds between reads as the behavioural array does. Unused upper data
and mask bits of the last macro column are tied low. ``A_DLY`` is tied high
as the macro datasheet requires, and every BIST input is tied low.

``hd_ram_1p`` drives port A of a one-port macro with ``A_REN`` set to the
inverse of ``we``, so a write leaves the read data unchanged. ``hd_ram_2p``
writes through port A and reads through port B of a two-port macro.

2.3 Read and write of one address
---------------------------------

When ``hd_ram_2p`` reads and writes one address in one clock, the read
returns the old word. This is the behaviour of the PDK's two-port model, and
every caller forwards the new word itself. The macro datasheet does not
specify a collision of its two ports, so the rule rests on the model.

2.4 Mapped memories
-------------------

The memories of the default build that are mapped to macros are listed
below. Every other wrapper instance holds 4,096 bits or fewer and is built
from flops.

.. list-table::
   :header-rows: 1

   * - Instance
     - Count
     - Bits x address bits
     - Macro
     - Macros each
   * - ``g_lane[*].u_lane.u_bpc.g_bank[*].u_coef``
     - 128
     - 128 x 7
     - 1P 256x64
     - 2
   * - ``g_lane[*].u_lane.u_rdhull.u_dists``
     - 16
     - 38 x 8
     - 2P 256x16
     - 3
   * - ``g_lane[*].u_lane.u_rdhull.u_stack``
     - 16
     - 136 x 8
     - 2P 256x32
     - 5
   * - ``u_ctrl.u_queue.u_desc_ram``
     - 1
     - 32 x 10
     - 2P 1024x32
     - 1
   * - ``u_ingest.g_lane[*].u_lane.u_buffer``
     - 3
     - 128 x 6
     - 2P 256x32
     - 4
   * - ``u_dwt.u_lift`` line state and row buffer
     - 7
     - 64 x 10
     - 2P 1024x32
     - 2
   * - ``u_quant.u_writer.g_bank[*].u_bank``
     - 4
     - 32 x 8
     - 2P 256x32
     - 1
   * - ``u_cbsched.u_band_table``
     - 1
     - 35 x 8
     - 2P 256x16
     - 3
   * - ``u_cbsched.u_blk_store``
     - 1
     - 196 x 5
     - 2P 256x32
     - 7
   * - ``u_rate`` and ``u_t2`` block state (``u_engine.u_blocks``)
     - 2
     - 83 x 12
     - 2P 1024x32
     - 12
   * - ``u_rate`` and ``u_t2`` tag-tree nodes (``u_engine.u_hdr.u_nodes``)
     - 2
     - 24 x 13
     - 1P 4096x8
     - 6
   * - ``u_rate`` and ``u_t2`` segments (``u_engine.u_block.u_segments``)
     - 2
     - 32 x 8
     - 2P 256x32
     - 1

The default build holds 463 macros, 384 of them in the sixteen lanes.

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
unbuffered, and the buffered netlist is written out for the whole-encoder
run. There is no placement, so the clock is ideal and wires come from the
wire-load model. Only setup and hold checks at data pins are reported. The
reset is synchronous and enters every flop through its data logic, so it is
timed with the data.

3.2 Whole encoder
-----------------

The default build has about three million cells, most of them in sixteen
identical lanes, which is more than one Yosys run can map within the memory
of one build machine. The whole encoder is therefore assembled rather than
mapped flat. The glue logic of ``hd_top`` is mapped with every unit as a
black box, and each black box is renamed to the netlist of its unit, so the
sixteen lanes all instantiate the one lane netlist. The lanes differ only in
``LANE_ID``, which no lane logic reads. OpenSTA then links the glue with the
buffered unit netlists into the flat encoder of about three million cells
and times it against the same constraints, with the unit ports as internal
nets. Every path between units is timed through both units' logic, and the
top-level ports carry the port delays of the constraints.

Cell counts, flops, macros and area of the whole encoder are summed from the
units, with the lane counted sixteen times. Cells are standard cells only,
and SRAM macros are counted apart, as the logic budget requires.

3.3 Reports
-----------

The script fails when a tool, the PDK or a macro library is missing, when a
unit fails to synthesize or time, when a report section or a statistics
file is missing, when any unit or the assembled encoder has negative setup
slack, and when a lane holds more than 60,000 cells or the default build more
than 1.3 million. The results are in ``build/syn``, one folder a unit and
``top`` for the assembled encoder, with ``summary.txt`` beside them. The
summary lists each unit with its worst setup path, the encoder by unit with
the budget checks, and the worst setup path to each of the 40 worst
endpoints of the encoder.

Every unit folder holds ``subunits.txt``, the cells, flops, macros and area
of every sub-unit of the unit, indented by level, with instances of a
generate loop summed on one line (``g_bank[*].u_coef``). The summary repeats
the table of the lane.

A subset of units can be given on the command line (``syn/synth.sh lane
cs``), and ``top`` runs the assembly from the unit netlists already in the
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

4.1 Runs
--------

Two runs are reported. The first is the flat unit run of ``make synth`` on
the working tree of commit 2839e60 with uncommitted unit changes, as
elaborated at 12:56 UTC on 20 December 2026, before the hierarchy was kept
and before the whole-encoder assembly existed. Sections 4.2 to 4.4 give its
results. The netlist of ``g_lane[0]`` stood for all sixteen lanes there as
well.

The second is the hierarchical run of ``syn/synth.sh`` with the assembly, on
a copy of commit e69599e, elaborated once at 16:31 UTC on 20 December 2026
(``SYNTH_REUSE=elab``). Its units ran in two processes side by side, one
starting with the lane. Section 4.5 gives the units that had finished when
this document was written. The assembly of ``hd_top`` needs every unit and
had not run.

4.2 Size
--------

The size of each unit is listed below. The area includes the macros.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Area (mm²)
   * - ``hd_ctrl``
     - 77,222
     - 13,603
     - 1
     - 1.56
   * - ``hd_ingest``
     - 23,372
     - 2,650
     - 12
     - 1.51
   * - ``hd_dwt``
     - 59,990
     - 8,847
     - 14
     - 4.67
   * - ``hd_quant``
     - 47,174
     - 9,525
     - 4
     - 1.31
   * - ``hd_cbsched``
     - 65,026
     - 12,724
     - 10
     - 2.02
   * - ``hd_lane``
     - 175,324
     - 25,827
     - 24
     - 5.08
   * - ``hd_rate``
     - 89,119
     - 17,838
     - 19
     - 5.83
   * - ``hd_t2``
     - 83,880
     - 17,484
     - 19
     - 5.76
   * - ``hd_cs``
     - 41,201
     - 9,160
     - 0
     - 0.81
   * - ``hd_axi_rd_arb`` (port A)
     - 264
     - 57
     - 0
     - 0.00
   * - ``hd_axi_wr_arb`` (port A)
     - 1,626
     - 397
     - 0
     - 0.03
   * - ``hd_axi_rd_arb`` (port B)
     - 264
     - 57
     - 0
     - 0.00
   * - ``hd_axi_wr_arb`` (port B)
     - 5,522
     - 473
     - 0
     - 0.08

Summed over the units with sixteen lanes, the default build holds about
3.3 million cells and 463 macros in 105 mm². The lanes take 81 mm² of it.

4.3 Timing
----------

The worst setup path of each unit at the slow corner is listed below. Depth counts the gate levels between the launch and capture registers, without the buffers that the timing step inserted.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Slack (ns)
     - Depth
   * - ``hd_ctrl``
     - ``lane_busy[0]``
     - ``u_regs.perf_coding[31]``
     - 3.59
     - 39
   * - ``hd_ingest``
     - ``walk_beat_addr[6]``
     - ``walk_beat_addr[31]``
     - 8.51
     - 27
   * - ``hd_dwt``
     - ``u_lift.u_row_buffer`` macro
     - ``u_lift.u_vert_a.p2_sum[65]``
     - 1.61
     - 37
   * - ``hd_quant``
     - ``u_bands.rect_index[0]``
     - ``u_bands.rects[49]``
     - 2.96
     - 44
   * - ``hd_cbsched``
     - ``u_dispatch_order.rd_ptr[1]``
     - ``u_expand.band_box_q[35]``
     - 4.83
     - 48
   * - ``hd_lane``
     - ``u_rdhull.u_dists`` macro
     - ``u_rdhull.state[3]``
     - -0.07
     - 52
   * - ``hd_rate``
     - ``u_engine.job_q[538]``
     - ``u_engine.u_iter.pos_y[0]``
     - -15.91
     - 124
   * - ``hd_t2``
     - ``u_engine.job_q[400]``
     - ``u_engine.u_iter.pos_y[9]``
     - -15.02
     - 121
   * - ``hd_cs``
     - ``pkt.count[4]``
     - ``pkt.ready``
     - 5.05
     - 18
   * - ``hd_axi_rd_arb`` (port A)
     - ``flush``
     - ``client[1].arready``
     - 7.86
     - 6
   * - ``hd_axi_wr_arb`` (port A)
     - ``client[0].awvalid``
     - ``client[0].awready``
     - 8.41
     - 3
   * - ``hd_axi_rd_arb`` (port B)
     - ``flush``
     - ``client[1].arready``
     - 7.86
     - 6
   * - ``hd_axi_wr_arb`` (port B)
     - ``m_awready``
     - ``client[16].awready``
     - 4.52
     - 21

Three units have negative setup slack, so ``make synth`` fails. The hold
slack before the clock tree is built is negative in most units by up to
0.95 ns. It is left to hold repair in the layout flow and does not fail the
run.

A read from a macro arrives 5.2 ns after the clock at the slow corner
(``RM_IHPSG13_2P_256x16``), so a path that starts at a macro output has about
10 ns for its logic.

4.4 Failing paths
-----------------

The failing paths are listed below with the change they need in the RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Path
     - Change
   * - ``hd_t2``, ``hd_rate``
     - ``hd_t2_iter`` finds the smallest precinct step (``step_x``,
       ``step_y``) with a serial compare over every component and resolution
       of the job, then shifts ``pos_y`` by it, compares with ``ty1`` and
       loads ``pos_y``. About 120 gate levels, slack -15.0 ns and -15.9 ns.
     - The steps depend on the job alone, so they are computed once when the
       job is taken and held in registers.
   * - ``hd_lane``
     - In ``hd_rdhull`` state ``ST_FETCH``, the read data of ``u_dists``
       is shifted by its plane, added to ``dist_acc`` and compared with the
       hull top to choose the next state. 52 gate levels after a 5.2 ns
       macro read, slack -0.07 ns.
     - The read word (or the shifted pass distortion) is registered, and the
       sum and compare move to the next clock.

4.5 Hierarchical run
--------------------

The units of the hierarchical run that had finished are listed below.
Cells are standard cells without the macros, and the area includes the
macros. The first three rows are commit e69599e, and the last two are
``hd_quant`` and ``hd_cbsched`` with the band-table banks, the dispatch
during the band walk and the lane overlap described in the unit documents,
synthesized the same way from that commit with those changes.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Area (mm²)
     - Worst setup slack (ns)
   * - ``hd_lane``
     - 198,138
     - 27,664
     - 24
     - 5.46
     - 0.27
   * - ``hd_ctrl``
     - 77,672
     - 13,645
     - 1
     - 1.57
     - not reached
   * - ``hd_axi_rd_arb`` (port A)
     - 264
     - 57
     - 0
     - 0.00
     - 7.86
   * - ``hd_quant`` with the changes
     - 63,919
     - 14,967
     - 4
     - 1.74
     - 2.49
   * - ``hd_cbsched`` with the changes
     - 70,908
     - 14,476
     - 10
     - 2.16
     - 3.77

Keeping the hierarchy costs the lane about 13% of its cells (198,138
against 175,300 standard cells flat), because constants and unused outputs
are no longer propagated across sub-unit boundaries. ``hd_ctrl`` grows by
less than 1%. ``hd_quant`` grows by about 5,400 flops for the second bank of
its band and ROI rectangle tables, which are held in flops.

The sub-units of the lane are listed below, from ``subunits.txt``. They show
where the lane's cells go against its budget of 60,000.

.. list-table::
   :header-rows: 1

   * - Sub-unit
     - Instances
     - Cells
     - Flops
     - Macros
   * - ``u_bpc.g_pass[*].u_pass``
     - 3
     - 71,198
     - 4,644
     - 0
   * - ``u_bpc.g_bank[*].u_eta`` (state memory in flops)
     - 8
     - 50,951
     - 10,320
     - 0
   * - ``u_bpc.u_summary``
     - 1
     - 13,454
     - 3,264
     - 0
   * - rest of ``u_bpc``
     - 1
     - 17,472
     - 443
     - 16
   * - ``u_rdhull``
     - 1
     - 22,725
     - 4,443
     - 8
   * - ``u_mq``
     - 1
     - 12,192
     - 1,734
     - 0
   * - ``u_wr``
     - 1
     - 9,779
     - 2,639
     - 0
   * - ``hd_lane`` own logic
     - 1
     - 367
     - 177
     - 0

The worst setup path of the lane starts at the read of ``u_rdhull.u_dists``
and ends at ``u_rdhull.state[3]``, 51 gate levels, and now meets the clock
by 0.27 ns. Its hold slack before the clock tree is -0.92 ns, left to hold
repair as in section 4.3.

The whole-encoder figures (cells, flops and macros of the default build by
unit, and the worst paths between units) need every unit and were not
reached. The flow was checked on its parts: the glue of ``hd_top`` maps to
no standard cell with its 28 unit instances as black boxes, and OpenSTA
links the glue with a buffered unit netlist and times the paths through it.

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
