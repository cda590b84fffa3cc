============
Known Issues
============

1. Failing Tests and Mutants
============================

The tests and mutants below fail on main. They stay in their lists, and
``dv/known_failures.list`` carries each test with an expression for the
failure lines it prints. The runner reports that failure as a known issue
and any other failure of the same test as a failure (Hoddesdon-J2K Top-Level
Testbench, section 5). The expressions of ``constrained_s24``,
``perf_big16``, ``perf_worst_lossy`` and ``perf_worst_cb32`` were written
from the testbench code and the figures of earlier runs, because those
tests were not run on this revision. Each test is given with its reason.

.. list-table::
   :header-rows: 1

   * - Test or mutant
     - Reason
   * - ``model_ffmpeg_cprl_unaligned``
     - ffmpeg 7.1 reads a CPRL precinct at the tile origin without the
       precinct start test of T.800 B.12.1.3 and reads it twice. The PCRL
       twin of each codestream decodes exactly, and OpenJPEG decodes cases
       3, 6, 20 and 23 exactly.
   * - ``model_ffmpeg_rpcl_empty_res``
     - ffmpeg 7.1 ends RPCL at the first resolution without a precinct in
       any component. The LRCP twin decodes exactly, and so does OpenJPEG.
   * - ``model_ffmpeg_roi_s1``
     - ffmpeg 7.1 counts zero bit-planes from Mb instead of Mb + s, so it
       rejects or misdecodes blocks without an ROI coefficient. OpenJPEG
       decodes cases 1, 9 and 22 exactly. In case 17 (ROI with bypass,
       style 0x05) ffmpeg refuses the codestream, and OpenJPEG misreads
       the two components with bypass because its block decoder starts
       the raw passes s bit-planes after the eleventh coding pass that
       T.800 D.6 and Table D.9 give, and after its own segment table.
       JJ2000 decodes case 17 exactly, and the encoder is right
       (Hoddesdon-J2K Verification Plan, section 6.3).
   * - ``lossy_accuracy``, ``model_lossy_accuracy``
     - Tile ``lossy_0`` (three 16-bit components under the ICT, steps a
       quarter of an LSB at the band gain) misses the 0.2 dB rule in
       component 1 by 0.191 dB, with the encoder the closer to the source
       (106.858 against 106.467 dB, double-model error 0.0969 square LSB).
       The codestream matches the model. One Cb coefficient of level 4 HL
       lies 0.00038 of a step above a threshold, and its index is one step
       below the double quantizer's. Five indices of the tile differ in all,
       against 15 with the former widths, which passed. The other five
       tiles pass.
   * - ``constrained_s24`` (``make regress``)
     - Image ``c24_3`` (RCT over components with 0, 0 and 3 levels, ROI
       and style 0x15 in component 2) is read correctly by no decoder.
       ffmpeg misreads its background blocks, OpenJPEG refuses the MCT,
       and JJ2000 differs at sample (9, 2) of component 0. The style
       combines bypass with predictable termination, and JJ2000 conceals
       a block whose raw segment does not end in the padding pattern
       under predictable termination, as a segment does whose final 0xFF
       the encoder specification drops (section 4). That this is the
       cause was not confirmed on the codestream, which matches the
       model. ``constrained_s20`` (``c20_1``, the same kind without
       predictable termination) now passes on JJ2000's decode.
   * - ``t2_rate_sweep_bound_s76``
     - The threshold sweeps without windows of a tile with packets of 1, 3,
       12 and 48 blocks take 185 clocks against the bound of 97 from the
       rate stage's target cost (one clock a block, two a packet and 25 a
       sweep), because each packet is still walked twice with its band
       beats (section 2).
   * - ``perf_big16`` (``make perf``)
     - The rate stage takes 5,967,703 clocks for layer 0 of the 1,024 x
       1,024 tile of 16 x 16 blocks (9/7, sixteen budgeted layers), and the
       run ends on the testbench's 3,600 s CPU limit in layer 1. The figure
       is reported only (section 3).
   * - ``t2_stream_cost_s78``
     - A tile beyond the pass cache reads its windows one block at a time,
       each after the read latency of port B, so its rate stage takes
       615,381 clocks against the bound of 387,565 of the encoder
       specification, section 10.6 (``make test T=t2_stream_cost_s78`` on
       commit d0e009d, 616,837 on commit 1c61e7c, section 2).
   * - ``perf_lossless`` (``make perf``)
     - MQ busy is 74.2% against the target of 75% on the lossless target
       tiles of 64 x 64 blocks (section 3).
   * - ``perf_lossy`` (``make perf``)
     - MQ busy is 69.3% against 75% on the 9/7 target tiles of 64 x 64
       blocks with sixteen budgeted layers (section 3).
   * - ``perf_cb32`` (``make perf``)
     - The 9/7 target tiles of 32 x 32 blocks run at 1.548 cycles a sample
       against 1.1, with the rate stage at 1.558 of the tile period at one
       sample a clock against 0.9 and MQ busy at 74.8% against 75%
       (section 3).
   * - ``perf_light_lossless``, ``perf_light_lossy`` (``make perf``)
     - MQ busy is 59.7% (lossless) and 53.1% (9/7) against 75% on target
       tiles at the light end of the workload, 8.39 and 9.00 pairs a sample
       (section 3).
   * - ``fill_one_layer_11x5``, ``fill_one_layer_8x8``,
       ``fill_one_layer_11x24``
     - One-layer tiles with budgets far above the empty total reach 81 of
       90 bytes (90.0%), 301 of 422 (71.3%) and 60 of 68 (88.2%) after the
       sixteen whole-pass trials of fill step 2, a case of the fill table of
       the encoder specification, section 10.1. The codestreams match the
       model (section 3).
   * - ``fill_sweep_s1_400`` (``make regress``)
     - Layers 0 to 2 of tile 137 end at 88.1% to 90.7% of their budgets in
       no case of the fill table, although one byte of the first pass of
       block 4 fits. The encoder and the model agree (section 3).
   * - ``perf_worst_lossy``, ``perf_worst_cb32`` (``make perf``)
     - On the worst-case target tiles, MQ busy was 67.9% against 75% with
       64 x 64 blocks, and with 32 x 32 blocks the tile period was 1.705
       cycles a sample against 1.1, set by the rate stage at 1.70 of the
       period against 0.9 (commit 10c4007, not run on this revision,
       section 3).

2. Features Not Built
=====================

The following parts of the requirements and the architecture are not built
yet.

* The rate stage's sweeps at one block a clock across packet boundaries.
  The walker sets up the next precinct while a packet is walked and starts
  the code walk with the packet start, so a packet costs 2 clocks (coded)
  or 3 (empty) beyond its block and band beats. A packet is still walked
  twice (marking, then code), because the header coder needs every
  inclusion mark before its first code beat, and each sweep still ends
  with about 21 clocks in which the last packet's header leaves the coder.
  The commit sweep walks the job's progression order through
  ``hd_t2_iter``, now with a look-ahead, so that fill records reach the
  packet stage in its order. On ``t2_budget_s15`` tile 0 (54 blocks,
  ``make test T=t2_budget_s15``) the rate stage takes 27,591 clocks on
  commit 2626174 against 30,099 on commit 4e54045. The clocks of its
  sweeps by cause, and their gap to the target cost of one walk a packet,
  are given in the rate stage datasheet, section 6.1, and
  ``t2_rate_sweep_bound_s76`` holds a sweep to that cost (section 1). One
  walk a packet needs a mark pre-pass over a table of each block's next
  hull slope, and a header coder that takes a packet's inclusion marks
  from the pre-pass's mark buffer instead of from marking operations.
  Neither is built.
* The area reductions of ``hd_rate`` and ``hd_t2`` to their cell and flop
  budgets of 90,000 cells and 15,000 flops each, which ``make synth`` now
  checks. ``hd_rate`` is 160,014 cells and 21,337 flops and ``hd_t2``
  117,663 cells and 16,947 flops (``make synth`` on commit 00f50ec), after
  the units were flattened for mapping and the header coder lost its trial
  tag, kept narrower segment, Lblock and address fields, and moved the
  packet stage's post-tree fields into a RAM ring. The read-ahead queue of
  ``hd_t2`` is still a 2,192-bit flop array. Merging the header coder's
  levels 4 to 12 into one memory a bank is not built. The levels read and
  write back the nodes of different steps in the same clock, so a merged
  memory needs an arbiter that stalls the coder and a read register a
  level. In a band 17 blocks wide, for example, level 4 reads the node of
  the last block of row 31 in the clock in which level 5 reads the node of
  the first block of row 32.
* Windows of a tile beyond the pass cache requested ahead. The reader asks
  for a block's window when the source starts that block, so each block
  with a window costs the read latency of port B. Only the rest of a window
  whose scan stopped early overlaps the next request. Requesting the next
  blocks' windows ahead needs their slot bounds from the walk before the
  source takes them, and port B keeps only eight bursts of the rate stage
  open, so windows requested ahead must come in long bursts to cover a
  100-clock latency at one beat a clock.
* Layouts of nine units. ``make pnr`` takes every unit, and it fails. Of
  this revision's runs only the four AXI arbiters were routed clean.
  Global routing of ``hd_cs`` (overflow 195, then 714 with spread pins) and
  ``hd_quant`` (overflow 3,586 over a macro whose pins the macro placer
  could not align with the routing grid) ended with congestion.
  ``hd_ingest`` was still in the first pass of detailed routing with about
  28,700 violations, and ``hd_dwt`` in global routing, at the end of the
  session. The lane before its reduction was stopped in detailed routing
  with about 25,800 violations, and the reduced lane was not laid out. ``hd_ctrl`` and
  ``hd_cbsched`` have 22,235 and 9,672 ports, more than the perimeter of a
  die at 30% utilization holds, and ``hd_rate`` and ``hd_t2`` were stopped
  to leave the machine to the smaller units (Hoddesdon-J2K
  Implementation, sections 5.2 and 5.4).
* The top-level test on the gate-level netlist. ``make gate`` builds it
  with the AXI arbiters at gate level and the other units as word-level
  netlists, but both builds were stopped before their C++ had compiled, so
  the test has not run (Hoddesdon-J2K Implementation, section 6.4).

3. Targets Not Met or Not Measured
==================================

* MQ busy during block coding misses 75% on the target tiles. Each line
  below was run alone from the list of ``make perf`` on this revision, whose
  RTL is that of commit 33ee00a, and fails on the figure as a listed known
  failure (section 1).

  .. list-table::
     :header-rows: 1

     * - Run
       - Pairs a sample
       - Tile period (cycles a sample)
       - Lane clocks holding a block
       - MQ busy (target at least 75%)
     * - ``perf_lossless``
       - 10.87
       - 0.839
       - 78.4%
       - 74.2%, missed
     * - ``perf_cb32_lossless``
       - 10.83
       - 0.783
       - 90.7%
       - 84.6%
     * - ``perf_lossy``
       - 10.14
       - 0.827
       - 73.2%
       - 69.3%, missed
     * - ``perf_cb32``
       - 10.11
       - 1.548, missed
       - 80.3%
       - 74.8%, missed
     * - ``perf_light_lossless``
       - 8.39
       - 0.821
       - 63.7%
       - 59.7%, missed
     * - ``perf_light_lossy``
       - 9.00
       - 0.780
       - 56.1%
       - 53.1%, missed

  The light lines are three back-to-back tiles at the light end of the
  target workload (three components, 12 bits, RCT or ICT, five levels,
  64 x 64 blocks, 100-clock reads on both ports), so the target is missed
  most widely there. Lanes take a pair in 93% to 95% of the clocks in
  which they hold a block in every run, and the loss is in the lane clocks that
  hold no block, which the block fetch over port A (at least 1,024 beats
  for a 64 x 64 block) and the dispatch decide and which do not shrink with
  the pairs. The counters of a 9/7 line start when its first tile
  completes, so they cover only the part of block coding that follows.
  The figure for ``perf_lossless`` was 74.2% on commit 749e0ba, 74.1% on
  the lane's own commit 3bfe6f4, the best of two attempts (the
  stripe-change window load, then the four-bank coder with row memories
  and the pass engine's step changes), 74.4% on commit 375fdc6 and 69.0%
  on commit 0a36361.
* The 9/7 target tiles with sixteen budgeted layers complete, match the
  model and keep every layer within its budget and at or above 97%
  (``make perf``, tiles 2 to 4). With 64 x 64 blocks ``perf_lossy`` meets
  the period on this revision: 162,598 clocks (0.827 cycles a sample),
  with the rate stage at 140,286 clocks on its longest
  measured tile, 0.714 of the tile period at one sample a clock (0.863 of
  the measured period). With 32 x 32 blocks ``perf_cb32`` misses the 1.1
  cycles a sample after three attempts (the look-ahead walk and one-port
  banks, then the shorter sweep start and drain, then the read-ahead of
  the marking walk). Its period is set by the rate stage, at 306,390
  clocks on its longest measured tile, 1.558 of the period at one sample a
  clock against 0.9, in which bisection takes about 76% of the clocks
  (228,189 of 300,250 on tile 3 of the c207dbe run, against 250,752 of
  322,742 on tile 3 of the 749e0ba run and the same on commit 605fad6). The
  sweeps of commit c207dbe by cause are given in the rate stage datasheet,
  section 6.1. ``perf_light_lossy`` runs at 0.780 cycles a sample with the
  rate stage at 0.699 of the period at one sample a clock (0.897 of the
  measured period). The table gives each run.

  .. list-table::
     :header-rows: 1

     * - Run, commit
       - Tile period (clocks)
       - Cycles a sample (target at most 1.1)
       - Rate stage a tile
       - Packet stage a tile
       - MQ busy
     * - ``perf_lossy``, this revision
       - 162,598
       - 0.827
       - 139,022
       - 59,272
       - 69.3%
     * - ``perf_cb32``, this revision
       - 304,257
       - 1.548, missed
       - 304,497
       - 121,574
       - 74.8%
     * - ``perf_light_lossy`` (three tiles), this revision
       - 153,283
       - 0.780
       - 137,228
       - 56,390
       - 53.1%
     * - ``perf_lossy``, 749e0ba
       - 156,907
       - 0.798
       - 140,789
       - 59,582
       - 69.6%
     * - ``perf_lossy``, 4e54045
       - 165,488
       - 0.842
       - 157,204
       - 59,516
       - 66.5%
     * - ``perf_cb32``, 749e0ba
       - 323,138
       - 1.644, missed
       - 323,373
       - 121,726
       - 74.0%
     * - ``perf_cb32``, 33ee00a (the merged revision)
       - 304,257
       - 1.548, missed
       - 304,497
       - 121,574
       - 74.8%
     * - ``perf_lossy``, 33ee00a (the merged revision)
       - 162,598
       - 0.827
       - 139,022
       - 59,272
       - 69.3%
     * - ``perf_cb32``, c207dbe (run alone from the list of ``make perf``)
       - 300,155
       - 1.527, missed
       - 300,387
       - 121,702
       - 73.0%
     * - ``perf_cb32``, 987aa37 (run alone from the list of ``make perf``)
       - 300,185
       - 1.527, missed
       - 300,440
       - 121,701
       - 74.2%
     * - ``perf_cb32``, 605fad6 (run alone from the list of ``make perf``)
       - 323,138
       - 1.644, missed
       - 323,373
       - 121,726
       - 74.0%
     * - ``perf_cb32``, 2f81536 (4e54045 with the large-tile case)
       - 364,832
       - 1.856, missed
       - 365,004
       - 121,506
       - 73.3%
     * - ``perf_small_lossy`` (64 x 64 tiles, reported only), 2f81536
       - not measured, stopped after tile 0
       -
       - 118,489 (tile 0)
       - 40,387 (tile 0)
       -

  The rate stage of ``perf_big16``, one 1,024 x 1,024 tile of 16 x 16
  blocks (9/7, sixteen budgeted layers, 4,096 blocks, reported only), took
  5,967,703 clocks for layer 0 on commit 2f81536, and the run ended on the
  testbench's 3,600 s CPU limit in layer 1, so the tile's figure was not
  measured. At that cost a layer the tile would need about 95 million
  clocks (an estimate).
* The worst-case target tiles, with noise raised to 11.5 to 12
  context-decision pairs a sample, were run once each from the testbench
  binary with the arguments of their ``make perf`` lines (commit 10c4007,
  tiles 2 to 4). ``perf_worst_cb32`` misses the 1.1
  cycles a sample, with its period set by the rate stage (bisection
  262,130 of 332,889 clocks on tile 3), and ``perf_worst_lossy`` misses
  75% MQ busy. Every budgeted layer of both 9/7 runs held its budget and
  reached 97% of it. The rate stage of ``perf_worst_cb32`` took 1.70 of
  the tile period at one sample a clock against 0.9, and that of
  ``perf_worst_lossy`` 0.75. These lines were not run on this revision,
  and their listed failures are taken from the figures below. The table
  gives each run.

  .. list-table::
     :header-rows: 1

     * - Run
       - Pairs a sample
       - Tile period (clocks)
       - Cycles a sample (target at most 1.1)
       - MQ busy (target at least 75%)
       - Rate stage a tile
       - Packet stage a tile
     * - ``perf_worst_lossless``
       - 11.91
       - 175,698
       - 0.894
       - 75.1%
       - 5,190
       - 21,031
     * - ``perf_worst_cb32_lossless``
       - 11.86
       - 165,750
       - 0.843
       - 85.6%
       - 13,455
       - 23,833
     * - ``perf_worst_lossy``
       - 11.91
       - 190,261
       - 0.968
       - 67.9%, missed
       - 147,253
       - 63,335
     * - ``perf_worst_cb32``
       - 11.81
       - 335,282
       - 1.705, missed
       - 79.5%
       - 334,791
       - 139,259

* The rate stage of ``perf_roi``, one target-size 9/7 tile of 32 x 32
  blocks with ROI and 14,892 passes (reported only), takes 4,342,748
  clocks, 3,832,689 of them in bisection, and 228,000 to 311,000 clocks a
  layer. The architecture estimates 250,000 to 300,000 clocks for the whole
  tile at the streaming rate, so the stage is about 16 times slower than
  that on a tile beyond the pass cache. The tile took 4,848,551 clocks
  from the start of the run (24.66 cycles a sample), with the packet stage
  at 215,797 clocks and MQ busy at 78.1%, matched the model byte for byte
  and kept every layer within its budget and at or above 97% of it (the
  testbench binary with the arguments of its ``make perf`` line, commit
  5f9e84e).
* Back-to-back 64 x 64 three-component lossless tiles run at 1.562 cycles
  a sample (19,199 clocks a tile, ``perf_small`` on commit 749e0ba), with
  MQ busy at 42.5% and the packet stage at 2,418 clocks a tile, so the
  front and coding stages set the period. ``perf_small`` is reported only.
  The lossless target tiles run at 0.839 cycles a sample with 64 x 64
  blocks and at 0.783 with 32 x 32 blocks on this revision
  (``perf_lossless`` and ``perf_cb32_lossless``, first item).
* The default build is 1,495,405 cells against 1.3 million (``make synth``
  on commit 00f50ec for every unit and 44c3792 for the lane and the whole
  encoder). Sixteen lanes hold 845,968 of them (52,873 a lane, within
  its budget of 60,000), ``hd_rate`` 160,014, ``hd_t2`` 117,663,
  ``hd_ctrl`` 82,848, ``hd_dwt`` 76,322, ``hd_cbsched`` 66,968 and
  ``hd_quant`` 65,338 (Hoddesdon-J2K Implementation, section 4.2).
* Every unit meets 64 MHz at the slow corner before placement (``make
  synth`` on commit 00f50ec, the lane on 44c3792), the lane by +1.417 ns,
  ``hd_rate`` by +1.168 ns and ``hd_t2`` by +1.544 ns, and so do the
  inter-unit paths of the whole encoder, timed from unit timing models
  (+2.817 ns). These margins hold no placed wires. Hold slack before
  placement is negative in every unit but ``hd_cs`` and the arbiters (down
  to -1.010 ns) and is left to hold repair in the layout flow. Only the
  four arbiters have been timed after routing (Hoddesdon-J2K
  Implementation, section 5.4).
* ``.ci/run`` from a clean clone on eight cores with an empty HOME took
  28.3 minutes and 148 CPU-minutes on commit 37e911e (``make ci`` prints
  each stage), with no other run on the machine: lint, elaboration and
  proofs 17 CPU-minutes, mutants with their two equivalence proofs 44, tests
  86 (41 of them in builds) and the coverage report under one. That is
  within the 150 CPU-minute limit by two minutes. The same stages took 8,
  23 and 45 CPU-minutes on commit f62d9b2 on another machine, and the lint
  stage, whose work hardly changed, took twice as long here, so most of the
  rise is the machine's. The tests added since then take about four
  CPU-minutes. It was not run on two cores.
* ``hd_dwt`` uses 448 kbit of RAM against about 250 kbit in the
  architecture. The front-stage document gives the reason the 9/7 line
  state cannot share the 5/3 memories in the present schedule.
* The 97% rule of the requirements is not met in four cases of the fill
  table of the encoder specification (section 10.1), nor in one case that
  the table does not hold. ``fill_sweep_s1_400`` and ``fill_sweep_s2_400``
  of ``make regress`` (commit f50e6ec, run from the built binary with the
  arguments of their lines) coded 800 random tiles of one or two components
  on the model, with budgets from 30% to 95% of the lossless size. Of 1,584
  budgeted layers whose lossless size was larger than the budget, 356 ended
  below 97%. In each run the lowest tiles of four rows, each of at most
  3,000 lossless bytes, went through the encoder and matched the model
  byte for byte. The table gives, for each row, the layers in which its
  case held and those below 97%.

  .. list-table::
     :header-rows: 1

     * - Case
       - Layers
       - Below 97%
       - Lowest fill
     * - B'_l below 97% of the layer's budget
       - 137
       - 137
       - 57.8% (59 of 102 bytes, seed 2 tile 338)
     * - Budget within a few bytes of the empty total
       - 175
       - 1
       - 95.2% (40 of 42 bytes, seed 1 tile 120)
     * - Terminated passes before the last layer
       - 242
       - 3
       - 95.5% (234 of 245 bytes, seed 2 tile 134)
     * - Sixteen whole-pass trials do not close the gap
       - 374
       - 204
       - 13.1% (157 of 1,195 bytes, seed 1 tile 110)
     * - The cut block's own header growth takes the gap
       - 162
       - 8
       - 84.2% (16 of 19 bytes, seed 2 tile 165)
     * - Not in the table: a block's smallest step still fits
       - 209
       - 3
       - 88.1% (37 of 42 bytes, seed 1 tile 137)

  The cases of a cut count inside the rest of an earlier cut pass (13
  layers) and of the cut count of step 2 (241 layers) left no layer below
  97%, and so did the case of a block's last pass before the last layer
  (31 layers), which the table does not hold either. The one-layer tests
  ``fill_one_layer_11x5``, ``fill_one_layer_8x8`` and
  ``fill_one_layer_11x24`` (``make test``, section 1) have budgets far
  above the empty total and reach 81 of 90 bytes (90.0%), 301 of 422
  (71.3%) and 60 of 68 (88.2%), each after sixteen whole-pass trials. The
  case outside the table fails ``fill_sweep_s1_400``. In layers 0 to 2 of
  its tile 137, one byte of the first pass of block 4 would fit, but fill
  step 2 found no cut block, tried no cut count and ended its walk after
  14 trials. In one intermediate run of ``t2_budget_prog_s31`` a layer
  reached 1,513 of 2,191 bytes (69%) with a lossless size of 12,248. The
  run could not be repeated after a latency change altered the stimulus,
  so its case was not found.
* The 9/7 coefficient words carry 13 fraction bits, with Q29 lifting and
  scaling constants, Q24 ICT constants and the reciprocal floor(2^36 /
  (2048 + mu)) (encoder specification, sections 2 to 4), chosen on the 40
  tiles of ``lossy_random`` (front-stage document, section 3.8). All 30
  judged tiles of the 40 are within the 0.2 dB rule by
  ``scripts/dwt_width.py --random 40`` (``make widths``, commit f08e833),
  against 28 with the former widths,
  with 8 indices that differ from the double quantizer against 67. On 40
  tiles of the kind of ``lossy_0`` (``--tiles 40``) 39 are within the rule,
  against 25 with the former widths. The one miss is seed 121 (0.331 dB,
  two indices that differ), so the rule is not met on every tile of this
  kind, and ``lossy_0`` itself misses (section 1). ``lossy_random_40``,
  ``constrained_s10`` and ``mid_constrained_s1`` of ``make regress`` pass
  on commit f08e833. The last two missed the rule with the former widths
  by one index each, on coefficients within 0.002 of a step of a
  threshold, and were listed as failing. ``make widths`` gives
  the whole 0.2 dB as margin at the finest steps over precisions 1 to 16,
  and 0.151 dB where the rule is judged at coarser steps.
* ``hd_dwt`` forms every lifting and scaling product by shift-add over the
  constant's canonical signed digits. With the Q29 constants it meets
  64 MHz at the slow corner before placement with +2.452 ns of setup
  slack, 76,322 cells and 9,349 flops (``make synth U=dwt`` on commit
  f08e833, against 69,751 cells with the Q24 constants). Its worst path
  runs from the row buffer macro to the first sum of vertical pair A and
  does not pass a constant product. Its 14 macros hold 3.70 mm² against
  the 4 mm² budget (``make memories``), unchanged, because the word stays
  32 bits. ``hd_quant`` gives +2.468 ns, 66,101 cells and 15,119 flops with
  the 26-bit reciprocal (``make synth U=quant``, commit f08e833), and
  ``hd_ingest`` +8.649 ns, 27,648 cells and 2,785 flops with the Q24 ICT
  (``make synth U=ingest``, commit f08e833). Hold slack before placement
  is -0.819, -0.680 and -0.669 ns.
* ``hd_rate`` meets 64 MHz at the slow corner before placement with
  +0.724 ns of setup slack on commit 2626174 (``make synth U=rate``), after
  its contribution-slot and block-record banks moved to 1,024-word macros
  and the commit sweep's record write was registered. It is 213,914 cells
  and 32,981 flops against the budget of 90,000 cells and 15,000 flops.
  The header coder it shares with the packet stage took 92,352 cells and
  12,411 flops of it, and ``hd_t2_geom``, whose precinct table was held in
  flops, 27,859 cells and 8,031 flops. Its hold slack before placement is
  -0.878 ns. With the band table in a RAM, the narrow level-base factors
  and the tree codes built from their top bit, ``make synth U=rate`` on
  commit d3fe06f gives 190,030 cells, 25,971 flops, +0.724 ns of setup
  slack and -1.010 ns of hold slack, of which the header coder takes
  86,512 cells and 12,411 flops and ``hd_t2_geom`` 7,404 cells and 448
  flops. That run holds the rate stage's own files as they were on commit
  f8ab09b, with the one-clock change to its walk for the band table. On
  the merged revision (commit bbe81e5), with the marking read-ahead,
  ``make synth U=rate`` gives 202,268 cells, 28,743 flops, +0.458 ns of
  setup slack and -1.010 ns of hold slack.
4. Weaknesses Found
===================

The weaknesses below were found by reading, probing or testing, and are not
fixed.

* The rate stage's loader sizes its pass-table heads from the latency of
  the tile's first head alone. Under a latency that varies from read to
  read the head length follows that one sample, and with the T2
  testbench's random latency of up to 100 clocks the load of
  ``t2_stream_cost_s78`` took 8,564 clocks against 7,307 with heads of
  sixteen beats (commit c4032b6, before the layout walk ran beside the
  load).
* A block whose table is a little longer than a head at a long latency (31
  or 32 passes at 100 clocks) asks for a rest of one or two beats, which
  holds one of the reader's eight requests for the whole latency.
  ``t2_roi_load_s82`` reads in 218 bursts against 210 with the earlier
  heads. No tile within the pass cache was found over the bound of the
  encoder specification, section 10.6, because of it.
* A tile beyond the pass cache writes the entries of its first 8,192
  passes before it is known to be beyond, and the bound of the encoder
  specification, section 10.6, gives that load no time beyond the cache.
  Tile 38 of ``+seed=7 +tiles=41`` in the T2 testbench (599 blocks, 9,651
  passes) took 46,940 clocks against 46,602 at L = 24 with the loader
  alone (commit c4032b6), and 43,293 with the layout walk beside the load
  (commit d0e009d). At L = 100 it takes 83,985 against 47,058, set by its
  streamed windows (``t2_stream_cost_s78``, section 1).
* The rate stage's layout walk takes about 12 clocks a precinct that holds
  one block or none, so a small tile of many levels and components spends
  most of its set-up there (358 of the 738 clocks of
  ``t2_load_short_l2``). The walk runs beside the load, and every tile
  within the pass cache that was run meets the bound.

* The rate stage is slow on tiles with ROI, whose blocks have up to three
  times the passes. Such a tile can hold more passes than the pass cache,
  and then every window is read from the tile slot when its block is
  taken, so each block with a window waits for the read latency of port B,
  and a terminate-all contribution waits again for the entries of its
  segment lengths. In ``mid_constrained_s2`` tile ``c2_0.t0`` (47 x 33,
  three 16-bit 5/3 components, ROI, one budgeted layer, terminate-all in
  two components) the stage takes 1,017,988 clocks, 841,280 of them in the
  sixteen bisection sweeps (``make regress``, commit dc33f23). On commit
  361d76b it took 1,029,853 clocks, 851,885 in the bisection, and a
  temporary probe, not part of the project, counted 411,553 of those
  waiting for the first entries of a marked block's window and 401,908 in
  the code operations of terminate-all contributions. ``constrained_s21`` tile
  ``c21_3.t1`` (28 x 20, nine budgeted layers, ROI) was not run again. The
  fix is the read-ahead of section 2, and ``t2_stream_cost_s78`` holds the
  case.
* ``hd_bpc`` still loses 5.5% of the clocks in which a lane holds a block
  (``perf_lossless``, commit 3bfe6f4): window loads in sparse significance
  passes (1.8%) and the column coded after them (1.8%), the summary scan
  (0.5%) and the clocks between blocks (0.5%). Reading the next group
  ahead, stepping straight out of an empty group, fetching the stripe
  summary ahead at a plane start and overlapping the summary scan with the
  fill were found by reading and not built.
* ``hd_quant`` still holds the stream when a component is shorter than the
  next one's set-up (under about 600 samples, 1,800 for 9/7), and narrow
  row segments are still limited by write bursts.
* An error response on a block fetch or a lane write is charged to the
  oldest tile in the coding stage, because the response ID does not name
  the tile. A quantizer write error marks only the tile whose burst failed.
* An abort cannot end while the memory system withholds responses, and
  ``hd_cs_wr`` drops up to 32 leftover beats after a flush, which is safe
  only because a resume always comes first.
* A unit's address offered during a flush is answered inside the AXI
  arbiter, and a flush ends only when both ports are idle with no address
  offered. This is checked by ``a_no_offer_after_flush`` and
  ``a_flush_until_idle`` in simulation, not proved.
* The scheduler proof's lane model starts one block at a time, so a lane
  holding two started blocks is covered by simulation only.
* The header coder's level memories hold 12,219 nodes, sized from a bound
  checked for bands up to 199 x 199 blocks, with no test at the 4,096 x 1
  extreme.
* No test reaches the fill-record limit of the encoder specification
  (4,080 records before a layer's fill steps).
* Fill step 1's bound charges 1 + N_P(l + 1) bits for a packet not yet open,
  which is loose at late layers: in ``t2_fill_late_inclusion_s60`` a 9-byte
  pass needs about 150 bytes of room at layer 10 (78 of them from this term)
  against an exact growth of about 8. Fill step 2 then closes the gap with
  a cut, so the 97% rule is not affected where a cuttable pass exists.
* A fill record out of packet order is found only at the end of the tile
  (``a_fill_applied``).
* In the T2 testbench the sink's random ready draws from the same generator
  as the tiles, so a latency change alters every later tile of a test.
* The T2 testbench no longer compares each real packet header with its
  dry-run size, because that probed internals. The RTL assertion remains.
* The encoder specification drops a final 0xFF of a raw segment under
  predictable termination, as the lane now does. JJ2000 and OpenJPEG keep
  it there and add the padding byte 0x2A (JJ2000's ``BitToByteOutput``,
  OpenJPEG's ``opj_mqc_bypass_flush_enc``, whose comment gives a checking
  decoder of another vendor as the reason). JJ2000's decoder, which its
  reader runs with error detection always on, conceals a block whose raw
  segment under predictable termination does not end in the padding
  pattern (``ByteToBitInput.checkBytePadding``). A decoder without that
  check reads both forms alike. A copy of the reference model that keeps
  the 0xFF and adds 0x2A under predictable termination was run on the
  cases of ``model_ffmpeg_bypass_pterm_s6`` and ``model_ffmpeg_roi_s1``
  (Hoddesdon-J2K Verification Plan, section 6.3). JJ2000 then read every
  unsigned component exactly, against five cases with a differing
  component under the specification's rule, and ffmpeg read both forms
  exactly. The text of T.800 on raw termination was not available, and the
  rule was not changed in the specification, the model or the lane (see
  ``constrained_s24``).
* OpenJPEG refuses MCT over components with different level counts and
  misreads ROI with bypass. The top-level scoreboard waives those cases
  with a printed line, judges an unsigned ROI image with bypass that
  neither decoder reads on JJ2000, and checks blocks of more than 30 coded
  planes, which both decoders refuse, against the model only. A signed ROI
  image with bypass that neither decoder reads is still waived, because
  JJ2000's reader clamps signed samples.
* The 9/7 accuracy check uses the reference model's quantized indices,
  which stand for the encoder's only because the byte comparison passes.
* ``corner_roi_planes`` reaches Mb + s of 47 and 49. Mb + s = 50 is reached
  with two guard bits (HH Mb 19, shift 31) by a job of ``cover_directed``,
  which matched the model before that test stopped at a later job.
* The unbudgeted 9/7 CPRL tile of four components whose length differed from
  the model (23,208 bytes against about 6,200) was drawn by an older seeding
  of the constrained test and cannot be drawn again. A directed job rebuilt
  from its logged parameters, with its own step sizes and image, matches
  the model byte for byte, and unit runs of its geometry pass, so the
  original fault is neither reproduced nor ruled out.
* A code block one or two coefficients wide is now fetched one beat a row,
  so a block of h rows costs h one-beat bursts, about 800 clocks for a
  1 x 64 block at a 100-clock read latency (computed, not measured). No
  checker assertion states that a lane is never started with ``xcb`` below
  two.
* The beat FIFO of ``hd_cs`` (32 x 144 bits) is held in flops, above the
  architecture's 1 kbit rule for tables.
* The descriptor queue was moved into a one-port RAM to save 0.12 mm² of
  macros, but the loader then waited on copy writes, which four top-level
  queue and error tests saw in ``STATE.BUSY``. The change was withdrawn.
* The interface specification leaves some outcomes that the error tests
  needed unstated: the stage hand-offs that decide a faulting tile are not
  visible at the ports (the tests take the tile's first burst of that
  stage), the clock in which a read samples ``PERF_CYCLES``,
  and the start of an abort by ``OUT_FULL`` or ``COEF_OVERFLOW``, so the
  address and eight-clock checks are skipped for those two. The reference
  model gives ``EOC`` in the flags of an ``OUT_FULL`` entry, which the
  specification does not list, and the test masks it.
* The code-byte area overflow cannot be forced at the top level, because
  the code-byte bound covers every pass, so its flag is exercised only in
  the lane testbench.
* A control testbench built at -O0 fails ``a_status_bound`` at time 5 in
  every test; the -O2 build used by the runner does not. Not investigated.
* The packet stage still reads each block's pass-table summary as a
  one-beat burst, so with eight bursts open a tile's set-up costs about
  N (L + 18) / 8 clocks at read latency L before its first packet (found
  by reading, not measured). The rate stage's load reads each summary with
  the first entries of its table in one burst.
* ``perf_big64`` is held to the rate-stage target of 0.9 of its period but
  has never been run, and the light-end lines ``perf_light_lossless`` and
  ``perf_light_lossy`` give lower MQ busy (59.7% and 53.1%) than an
  earlier measurement on other light tiles (66.0% and 66.4%), whose tiles
  were not reproduced. The light 9/7 line's MQ busy covers block coding
  from the first completed tile on, because the counters are cleared there.
* The strict 97% check of ``fill_one_layer`` does not pass over a layer
  flagged impossible. None of its three shapes has one.
* Synthesis results vary between runs of the same RTL (``hd_lane`` gave
  +1.6 ns in one run against -0.44 ns on record).

5. Checks Not Run
=================

* On this revision, which holds the lane reduction, the rate stage's
  memory reshaping, the rate and packet stages' narrower fields and the
  registered write arbiter: ``make perf`` (the arbiter's extra clock on
  write responses and the lane changes may move the MQ busy and period
  figures of section 3), ``make regress``, ``make gate``, and the layouts
  of every unit but the AXI arbiters (section 2). The lane, ``hd_rate`` and
  ``hd_t2`` changed after the netlists that the layout runs used. ``.ci/run``
  was rehearsed on commit 44c3792 from a clean clone with an empty HOME
  (CI_RESULT).

* ``make regress`` was run on commit 05ab822 for the top-level, small and
  middle builds (78 of 81 default-build lines pass, every small-build line
  and four of five middle-build lines), and the t2 folder's regress list on
  commit 843cb9c (all 24 pass). The other unit folders' regress lists and
  the merged revision were not run.
* ``make perf`` as one run. Its cases were run one by one, and
  ``perf_small_lossy`` was stopped after its first tile (section 3).
  ``perf_big64`` was not run.
* ``make pnr`` and ``make gate`` as one run each. Their units and steps
  were run one by one, several units side by side (Hoddesdon-J2K
  Implementation, sections 5.4 and 6.4).
* The ``top_mid`` folder with coverage.
* Sixteen-lane proofs; the scheduler was proved with two and four lanes.
* A cover of a termination that carries into a buffered 0xFF in the MQ
  proof. A run by hand did not reach it within 13 clocks from reset, so that
  case is covered by simulation only (``mq_carry_s8`` and ``corner_carry``).
  The stuffing rule itself is proved by induction (``make formal-mq``).
