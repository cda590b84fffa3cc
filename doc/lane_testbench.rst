==================================
Hoddesdon-J2K Lane Testbench
==================================

1. Design
=========

The lane testbench drives one assembled ``hd_lane`` (``hd_bpc``, ``hd_mq``,
``hd_rdhull`` and the port B writer) through its ports only: the
``hd_lane_if`` bundle, the ``hd_axi_wr_if`` write client, ``flush`` and
``rst_n``. It is written from the interface and encoder specifications and
the lane's port list. Expected code bytes, pass tables and completion records
come from the lane-level entry of the reference model ``hd_model_pkg``
(``code_lane_block``), never from the RTL.

The testbench is a set of plain classes in the package ``lane_tb_pkg``. One
loop in the environment runs every clock. It drives all testbench outputs in
the low phase of the clock and samples all signals 1 ns later, so every
handshake is decided on the values that the next rising edge will see and no
process races the RTL. Each class owns its own seeded xorshift generator, so
a change in the stall settings does not move the stimulus. A test line is
reproduced exactly by its ``+seed``.

The lane is built with ``CB_MAX_LOG2`` of 6 and ``LANE_ID`` of 3. The bound
checkers of the lane's units (``hd_bpc_chk``, ``hd_bpc_pass_chk``,
``hd_mq_chk``, ``hd_mq_code_chk``, ``hd_rdhull_chk`` and ``hd_lane_wr_chk``)
are compiled in, and the runner passes ``+verilator+rand+reset+2`` so every
test starts from random register and memory contents.

2. Components
=============

The files of the testbench are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Content
   * - ``tb_lane_tb.sv``
     - Top module ``tb_lane_tb``: clock, the lane and the environment
   * - ``lane_tb_sys_if.sv``
     - Clock, reset and flush bundle
   * - ``lane_tb_rand.svh``
     - Seeded xorshift generator
   * - ``lane_tb_case.svh``
     - One block: dispatch record, block-buffer words, model results and
       the expected pass table
   * - ``lane_tb_gen.svh``
     - Generator of shapes, data, planes, bands, ROI, style flags,
       addresses and areas; calls the model for every block
   * - ``lane_tb_probe.svh``
     - MQ replay, derived from the model's MQ class, that finds a carry into
       0xFF at a termination
   * - ``lane_tb_ends.svh``
     - MQ and raw replay, derived from the model's MQ class, that sorts
       pass and segment ends on 0xFF (section 3.5)
   * - ``lane_tb_axi.svh``
     - AXI write slave with a sparse byte memory, random ``AWREADY``,
       ``WREADY`` and response latency, and long ``AWREADY`` stalls
   * - ``lane_tb_env.svh``
     - Driver, monitor, scoreboard, flush and reset control, watchdog
   * - ``files.f``, ``tests.list``
     - Verilator file list and the test lines

3. Stimulus
===========

3.1 Blocks
----------

A block is filled while ``ctl.idle`` is high, one beat of four words a clock
with random gaps, and then started with its ``hd_blk_t`` record. The next
block is filled as soon as ``idle`` rises, so its fill overlaps the end of the
previous block in the MQ coder and writer. Words beyond the block width in
each row carry random values, which the lane must never read.

The block parameters are drawn as listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Parameter
     - Values
   * - Size
     - Every nominal size from 4 x 4 to 64 x 64, partial widths and heights,
       one-sample rows and columns and a single sample; ``xcb`` at least the
       width exponent, sometimes one above it
   * - Data
     - All zero, full-scale noise, one bright pixel at full scale, a smooth
       ramp with small noise, sparse noise (6% of samples)
   * - Mb
     - 1 to 30, every value in the sweep and plane tests
   * - Band
     - LL, HL, LH and HH, with a level and the band's log weight from the
       model's tables (9/7 weights include a random step term)
   * - ROI
     - A random rectangle of the block flagged, s from Mb to min(31, 50 - Mb)
       with Mb at most 25, so every background magnitude is below 2^s
   * - Style
     - Default (0) unless the test selects one flag, a random combination,
       or all 64 combinations in block order
   * - Code area
     - The bound of the encoder specification for the block's size and
       planes, or a random multiple of 16 below a third of it when a small
       area is asked for
   * - Addresses
     - Fresh code and table regions for every block, half of them starting
       one to six beats below a 4 KB boundary

3.2 Carry into 0xFF at termination
----------------------------------

The carry test searches small noisy blocks (1 to 8 samples a side, Mb 2 to
10) with the default style, terminate-all, and terminate-all with context
reset in turn. Each block is coded by the model, and its recorded symbol
stream is replayed through ``lane_tb_probe``, which follows the FLUSH
procedure and counts byte-outs in which a carry turns the buffered byte from
0xFE into 0xFF. The first block with such an event is sent to the lane,
followed by random blocks. Seed 7 finds one after 194 blocks (a 3 x 5 LH
block, Mb 5, terminate-all) in under a second. A search that
finds nothing within ``+carry_tries`` blocks fails the test.

3.3 ROI at the Largest Shift
----------------------------

In ``roi_max`` mode even blocks are full-scale noise with Mb 19 to 25, the
whole block flagged as ROI, and s = min(31, 50 - Mb), so Mb + s reaches 50
and the block codes up to 148 passes. Every fourth block is 64 x 64. Odd
blocks are all zero, with no one bit and no pass.

3.4 Large Block Under a Long Stall
----------------------------------

In ``t4`` mode every sixth block is a 64 x 64 noise block with Mb 8 to 14,
and the blocks between are 4 x 4 to 8 x 8. When ``mq_active`` has counted
90% of a large block's pairs, the slave holds ``AWREADY`` low for 3,000 to
6,000 clocks, so the large block's last code bytes and its pass table wait
while the small blocks behind it are filled, started and coded. The lane
may hold two blocks at once, and completions must come in start order.

3.5 Pass and Segment Ends on 0xFF
---------------------------------

In ``ff`` mode small noisy blocks (1 to 16 samples a side) are coded by the
model and their symbol streams replayed through ``lane_tb_ends`` until every
kind of end chosen by ``+ff_kinds`` has turned up. The first block of each
kind is sent to the lane, in kind order, followed by random blocks. Bypass
is forced for the raw kinds, predictable termination is forced or barred as
the kind needs, and the other flags are random. A kind that has not turned
up after ``+ff_tries`` blocks fails the test. The kinds are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Bit
     - End
   * - 0
     - MQ pass inside a segment whose N_p + 3 lands on 0xFF, so its length
       is cut by one
   * - 1
     - MQ pass inside a segment that ends with 0xFF in byte B
   * - 2
     - FLUSH whose last byte 0xFF is dropped
   * - 3
     - Predictable termination that leaves 0xFF in byte B
   * - 4
     - Raw pass inside a segment that ends on a completed 0xFF
   * - 5
     - Raw segment ending on a completed 0xFF
   * - 6
     - Raw segment ending on a completed 0xFF, predictable termination
   * - 7
     - Raw pass inside a segment whose N_p + 3 lands on 0xFF

3.6 AXI slave
-------------

The slave accepts ``AW`` and ``W`` independently with the percentages given
by ``+aw_ready`` and ``+w_ready``, returns each response after 1 to
``+b_latency`` clocks in issue order, and answers OKAY or EXOKAY at random.
With ``+long_stall=N`` it starts, with a chance of N in 1,000 each clock, an
``AWREADY``-low stall of 1,000 to 4,000 clocks.

3.7 Flush and reset
-------------------

With ``+flush_every=N`` every Nth block is abandoned at a random clock of its
coding, before its completion is offered. ``flush`` is held for 1 to 16
clocks, or with ``+reset_every=M`` every Mth abandoned block gets 1 to 5
clocks of ``rst_n`` low instead, and the slave drops its outstanding bursts
with the lane. The next block is filled as soon as ``idle`` rises after the
flush or reset and is checked in full.

3.8 High-Band Blocks of the Target Tiles
----------------------------------------

In ``target`` mode every block is 64 x 64 with Mb 14 in the HL, LH or HH
band. Each magnitude is the distance from 2^(Mb-4) of the sum of four
uniform draws below 2^(Mb-5), so the blocks code about ten planes at close
to eleven pairs a sample, as the blocks of the target tiles do. The test
fills without gaps, so the lost clocks that the lane's perf checker prints
come from the lane alone.

4. Checks
=========

Every check stops the test at its first failure with a ``TEST FAILED`` line
that names the block (number, data kind, size, ``xcb``, band, Mb, s, style,
area and addresses), the byte or field, and the expected and seen values.
Before a record or table failure both lists of pass lengths are printed,
terminating passes marked ``t``. The checks are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Completion record
     - Slot, sequence number and index echo the dispatch; pass count, final
       length and area-overflow flag equal the model's
   * - Code bytes
     - Every byte up to the final length is written and equals the model's
   * - Pass table
     - The summary and every 8-byte pass entry equal the model's
   * - Stuffing
     - No written 0xFF is followed by a byte above 0x8F
   * - Pass lengths
     - Lengths in the written table never decrease, and no length above one
       ends on 0xFF
   * - Bursts
     - INCR bursts of at most 16 beats, 16-byte aligned, inside one 4 KB
       page, ``WLAST`` on the last beat only
   * - Write ownership
     - Every strobed byte lies in the code or table region of the block in
       flight or of an abandoned block
   * - Completion order
     - ``done_valid`` is taken only when every burst of the block has its
       response and no address of the block is pending, and ``done`` stays
       valid and stable until taken
   * - Responses
     - ``BREADY`` is high whenever ``BVALID`` is
   * - Activity
     - ``busy`` is high while a block is assigned and low otherwise, and
       ``mq_active`` is low with no block, allowing two clocks at each
       handshake and none of the checks from a flush to the next start
   * - Start
     - The lane holds at most two blocks, and completions come in start
       order
   * - Pair count
     - ``mq_active`` is high in exactly as many clocks as the model has
       context-decision pairs, counted from a start on an empty lane to the
       completion that empties it, where no block of that stretch has a raw
       pass or an area stop
   * - Fill
     - ``idle`` stays high through the fill
   * - Flush
     - No new ``AWVALID`` rises while ``flush`` is high
   * - Reset
     - From the second clock of a reset, ``AWVALID``, ``WVALID``,
       ``start_ready`` and ``done_valid`` are low
   * - Watchdog
     - No fill beat, start or completion for 300,000 clocks plus twice the
       longest stall fails the test

5. Plusargs
===========

The plusargs are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Plusarg
     - Default
     - Meaning
   * - ``+seed=N``
     - 1
     - Seed of every generator
   * - ``+blocks=N``
     - 20
     - Blocks started
   * - ``+mode=NAME``
     - random
     - ``random``, ``sweep`` (every shape, Mb, band and data kind in turn),
       ``data`` (full-size blocks of each kind first), ``mb`` (Mb 1 to 30 in
       turn), ``carry``, ``roi_max``, ``t4``, ``ff`` or ``target``
   * - ``+style=N``
     - 0
     - Style flags, -1 for a random combination or -2 for combination
       n mod 64 in block n, masked by ``+style_mask``
   * - ``+ff_kinds=M``, ``+ff_tries=N``
     - 255, 40,000
     - Kinds of end searched in ``ff`` mode, as a bit mask, and the blocks
       tried
   * - ``+roi=P``, ``+small_area=P``
     - 0
     - Percent of blocks with ROI, or with a small code area
   * - ``+fill_gap=P``, ``+done_ready=P``
     - 20, 70
     - Percent of fill clocks without a beat, of clocks with ``done_ready``
   * - ``+fill_order=random``
     - off
     - Beats of a block in random address order
   * - ``+aw_ready``, ``+w_ready``, ``+b_latency``
     - 70, 80, 20
     - Slave acceptance percentages and largest response latency
   * - ``+long_stall=N``
     - 0
     - Long ``AWREADY`` stalls, N in 1,000 a clock
   * - ``+flush_every=N``, ``+reset_every=M``
     - 0
     - Abandoned blocks, and which of them are reset instead of flushed
   * - ``+trace``
     - off
     - One line of handshake state a clock

6. Tests
========

The tests of ``tests.list`` are listed below. They run with
``python3 scripts/run_tests.py --only lane_tb``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Content
   * - ``lane_tb_sweep_s1``
     - 45 blocks, every shape of section 3.1, Mb 1 to 30, every band and
       data kind, default style
   * - ``lane_tb_rand_s2``, ``lane_tb_rand_s3``
     - 40 random blocks each; s3 fills beats in random order and takes
       completions with 10% ``done_ready``
   * - ``lane_tb_data_s4``
     - Full 64 x 64 blocks of each data kind at Mb 30, then random sizes
   * - ``lane_tb_mb_s5``
     - Mb 1 to 30 twice, noise and smooth data
   * - ``lane_tb_roi_s6``
     - 40 ROI blocks
   * - ``lane_tb_carry_s7``
     - The carry block of section 3.2 and seven random blocks
   * - ``lane_tb_stall_s8``
     - Long ``AWREADY`` stalls, slow ``W`` and responses up to 200 clocks
   * - ``lane_tb_flush_s9``
     - Every third block flushed in mid-coding
   * - ``lane_tb_reset_s10``
     - Every second block abandoned, alternately by reset and flush
   * - ``lane_tb_area_s11``
     - Half of the blocks with a small code area
   * - ``lane_tb_bypass_s21`` to ``lane_tb_segsym_s26``
     - One style flag each: bypass, reset, terminate-all, vertically causal,
       predictable termination, segmentation symbols
   * - ``lane_tb_style_mix_s27``
     - Random combinations of all six flags
   * - ``lane_tb_style_nobyp_s28``
     - Random combinations without bypass, 30% ROI
   * - ``lane_tb_area_tiny_s45``
     - Every block with a small area, default style
   * - ``lane_tb_area_mix_s35``
     - Every block with a small area, random flags without bypass
   * - ``lane_tb_area_bypass_s61``, ``lane_tb_raw_ff_s62``
     - Every block with a small area, bypass, and bypass with predictable
       termination
   * - ``lane_tb_style_all_s29``
     - Every shape of section 3.1 with the 64 style combinations in turn
   * - ``lane_tb_style_all_s30``
     - 128 random blocks, the 64 style combinations twice
   * - ``lane_tb_roi_max_s31``, ``lane_tb_roi_max_mix_s32``
     - ROI at the largest shift next to all-zero blocks (section 3.3),
       default style and random flags
   * - ``lane_tb_t4_s33``, ``lane_tb_t4_mix_s34``
     - Small blocks behind a large one under a long port B stall (section
       3.4), default style and random flags
   * - ``lane_tb_ff_mq_s63``
     - MQ ends on 0xFF, kinds 0 to 3 of section 3.5
   * - ``lane_tb_ff_raw_s64``
     - Raw ends on 0xFF, kinds 5 and 7
   * - ``lane_tb_ff_raw_open_s65``
     - Kind 4, an open raw pass ending on a completed 0xFF
   * - ``lane_tb_ff_raw_pterm_s67``
     - Kind 6, a raw segment ending on a completed 0xFF under predictable
       termination
   * - ``lane_tb_carry_s66``
     - A second carry search of section 3.2
   * - ``lane_tb_target_s70``
     - 12 blocks of section 3.8, filled without gaps

7. Results
==========

The whole list was run by ``make test T=lane_tb`` on the lane of this
revision, which holds the coefficients in four banks and the rows above and
below each stripe in two row memories. All 35 tests passed. The longest were
``lane_tb_roi_max_mix_s32`` (21 s) and ``lane_tb_roi_max_s31`` (17 s), on
a machine shared with other jobs.

7.1 Known issues
----------------

No test of the list fails. The two faults that earlier revisions listed
here, a completed 0xFF left out of N_p of a raw pass and a 0xFF kept at the
end of a raw segment under predictable termination, are fixed in the lane
(Hoddesdon-J2K Block-Coding Lane Units, sections 2.2 and 2.3).

7.2 Not run
-----------

The lane was built only with ``CB_MAX_LOG2`` of 6. Error responses on port B
are not sent, because the lane has no error output and the error path
belongs to the controller. No throughput figure is checked here.
``lane_tb_target_s70`` only prints the lane's lost clocks by cause, which
Hoddesdon-J2K Block-Coding Lane Units, section 9, gives.
