============
Known Issues
============

1. Failing Tests and Mutants
============================

The tests and mutants below fail on main. They stay in their lists, and
``dv/known_failures.list`` carries the same names, so the runner reports them
as known issues instead of failures. Each is given with its reason.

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
       rejects or misdecodes ROI blocks. OpenJPEG decodes cases 1, 9 and 22
       exactly. Case 17 (ROI with bypass, style 0x05) is confirmed by
       neither decoder: ffmpeg refuses it and OpenJPEG differs in the two
       components with bypass.
   * - ``constrained_s2``, ``small_constrained_s2`` (``make regress``)
     - In the small build, component 0 of tile ``c2_0.t0`` (9/7 with ICT,
       16 bits, one level, RPCL) has resolution 1 code blocks one or two
       coefficients wide and four rows high. Each coded 30 bit-planes
       although the bands' Mb is 17 to 20, because the lane read rows that
       the scheduler had fetched packed (the fault that ``random_style_s2``
       showed, now fixed). The passes overran the 58-entry pass tables, and
       the rate and packet stages then chose different points, so
       ``hd_t2``'s ``a_dry_sizes`` failed. Neither test was rerun with the
       scheduler's fix. The default build's job differs (a budget of 4,528
       bytes, five levels in component 2) and stopped on ``a_part_start``
       in ``hd_cs``; its cause was not examined.
   * - ``constrained_s3``
     - The first tile (``c3_0.t0``, 9/7, ten budgeted layers in close
       pairs) needs about 560,000 clocks and gives no status within the
       runner's 900 s wall-clock limit on a loaded machine. Run with a CPU
       limit of 2,400 s, it matches the model byte for byte. Its layer 0
       reaches 182 of 191 bytes (95.3%), which is the specification's case
       of a later budget that leaves too little room (effective budget 182
       bytes), so it is excused.
   * - ``constrained_s10`` (``make regress``)
     - In tile ``c10_0.t0`` (1 x 6 samples, three 1-bit components, LRCP,
       budgets of 33, 38 and 72 bytes) the first two layers are impossible,
       and the third held other contributions than the model's. The encoder
       specification now states what an impossible layer leaves for the
       next (section 10.5), and the t2 case of this shape,
       ``t2_impossible_layers_s63``, passes. The top-level seed was not
       rerun on this revision.
   * - ``constrained_s17`` (``make regress``)
     - Tile ``c17_0.t0`` is one sample wide at an odd x, with two 15-bit 9/7
       components. Its blocks one coefficient wide were fetched with packed
       rows while the lane read a row a beat, so they were coded from the
       wrong words. The scheduler now fetches such blocks one beat a row
       (``cbsched_narrow_s21``), and the tile is 477 bytes and no longer
       differs from the model. ffmpeg refuses the image (not implemented),
       so the 9/7 check has no decoder result, and the test fails there.
   * - ``constrained_s26`` (``make regress``)
     - Image ``c26_0``, whose component 2 has blocks one or two coefficients
       wide, passes with the scheduler's fix. The next image, ``c26_1``
       (5/3 with RCT, 9-bit unsigned, six tiles at an unaligned origin,
       levels 4, 1 and 4, CPRL), is refused by both decoders, by faults of
       theirs already listed: ffmpeg misreads CPRL headers at an unaligned
       tile origin, and OpenJPEG refuses MCT over components with different
       level counts. A packet walk written from T.800 B.9, B.10 and B.12,
       without the model, read all 882 headers and ended every tile-part
       exactly. The testbench that decodes an LRCP copy with ffmpeg and an
       MCT-cleared copy with OpenJPEG, where it passes, is not on this
       revision.
   * - ``constrained_s4`` to ``s9``, ``s11`` to ``s13``, ``s15``,
       ``s16``, ``s18`` to ``s24``, ``small_constrained_s3`` to ``s5``
       (``make regress``)
     - Each stops at the 120 s CPU limit of its line on a loaded machine.
       Every tile that completed before it matched the model.
   * - Mutant M21
     - Survives and is believed equivalent (``across`` is read only under a
       set bit of ``down``, which is cleared in the same clock).
       ``make equiv-M21`` proved every partition but ``product``, which abc
       pdr had not closed after 25 minutes, so it is not a proof. The two
       waivers are taken by M01 and M31.
   * - Mutant M38
     - Survives and is believed equivalent. The depth of a component beyond
       the job's count is compared only with the main header's copy, which
       is set by the same line. ``make equiv-M38`` proved 3,471 of 3,772
       partitions of ``hd_ctrl_check``, none failing and the SIZ comparison
       among them, before it was stopped after 35 minutes.
   * - ``coverage_points`` (``make coverage``)
     - 126 of 127 cover point bins are hit in the CI run. The bin of one
       component with MCT (``components_mct``, one component crossed with
       the automatic MCT choice) is missed: ``cover_directed`` holds a job
       for it, but that job does not reach the bin.

2. Features Not Built
=====================

The following parts of the requirements and the architecture are not built
yet.

* The packet stage's iterator in a fixed number of clocks a packet for the
  position orders. One that finds the next position from the precinct
  steps of the pairs in play was built and passed the t2 tests, but its
  one-clock minimum missed 64 MHz by 19.0 ns at the slow corner
  (``make synth U=rate``, where the commit sweep instantiates the same
  iterator), so this revision keeps the iterator that steps by the
  smallest precinct step. The packet stage now runs its walks as one
  stream of steps without drains, gathers bodies and pass entries through
  two readers with deep buffers, takes two pass entries a clock and sends
  four segment lengths a beat. ``t2_full_tile_s13`` takes 82,222 clocks in
  the packet stage against 93,268 before (``make test T=t2``, packet
  datasheet, section 8).
* The rate stage's sweeps at one block a clock across packet boundaries.
  The walker sets up the next precinct while a packet is walked and starts
  the code walk with the packet start, so a packet costs 2 clocks (coded)
  or 3 (empty) beyond its block and band beats, against about 19 and 14
  before. A packet is still walked twice (marking, then code), because the
  header coder needs every inclusion mark before its first code beat, and
  the commit sweep still walks the job's progression order through
  ``hd_t2_iter`` at about 7 clocks more a packet, so that fill records
  reach the packet stage in its order. On ``t2_budget_s15`` tile 0 (54
  blocks, ``make test T=t2_budget_s15``) the rate stage takes 33,609
  clocks against 47,058 before. Fill step 1's bound is registered over
  five steps and adds four clocks a candidate.
* The area reductions of ``hd_rate`` and ``hd_t2`` to their cell and flop
  budgets (precinct geometry once a tile in a small table).
* ``make pnr`` on a whole unit, and the gate-level run from unknown values.

3. Targets Not Met or Not Measured
==================================

* MQ busy during block coding on the lossless target tiles with 64 x 64
  blocks is below 75%. ``perf_lossless`` on commit 0a36361, run alone, gave
  69.0% with a tile period of 0.882 cycles a sample, and 74.4% on the older
  commit 375fdc6 (``make perf``). It was not run on this revision. With
  32 x 32 blocks the figure was 82.4% (``perf_cb32_lossless`` on commit
  375fdc6). On the 9/7 target tiles with sixteen budgeted layers MQ busy
  is 66.5% with 64 x 64 blocks on this revision, and was 71.5% with
  32 x 32 blocks on commit cc04a5e (next item).
* The 9/7 target tiles with sixteen budgeted layers complete, match the
  model and keep every layer within its budget and at or above 97%
  (``make perf``, tiles 2 to 4). On this revision ``perf_lossy`` gives a
  tile period of 165,488 clocks (0.842 cycles a sample) with the rate stage
  at 157,204 clocks a tile, which is 0.80 of the tile's 196,608 samples but
  0.95 of the measured period, so the rate stage is within one sample a
  clock but above 0.9 of the period it nearly sets. Bisection is 76% of it
  (about 119,500 clocks in 256 sweeps), and the packet stage takes 59,516
  clocks a tile. MQ busy is 66.5%. The other runs below were made on
  commit cc04a5e, which has the sixteen-layer fix but not this revision's
  look-ahead rate walk, one-port memory banks or packet-stage stream.

  .. list-table::
     :header-rows: 1

     * - Run
       - Tile period (clocks)
       - Cycles a sample (target at most 1.1)
       - Rate stage a tile
       - Packet stage a tile
     * - ``perf_lossy`` (64 x 64 blocks), this revision
       - 165,488
       - 0.842
       - 157,204
       - 59,516
     * - ``perf_lossy`` (64 x 64 blocks), cc04a5e
       - 206,216
       - 1.049
       - 206,125
       - 168,219
     * - ``perf_cb32`` (32 x 32 blocks), cc04a5e
       - 403,815
       - 2.054, missed
       - 405,964
       - 305,791
     * - ``perf_small_lossy`` (64 x 64 tiles, reported only), cc04a5e
       - 166,829
       - 13.58
       - 167,170
       - 85,180

  The rate stage's clocks on a 1,024 x 1,024 tile of 16 x 16 blocks were
  not measured.
* Back-to-back 64 x 64 three-component lossless tiles run at 1.566 cycles
  a sample (19,242 clocks a tile, ``make perf``, ``perf_small``, on commit
  89bfd15, which has a packet-stage iterator this revision leaves out),
  with MQ busy at 41.9%. The packet stage takes 2,408 clocks a tile against
  11,266 before, so the front and coding stages now set the period.
* The lane synthesizes to 78,690 cells and 9,114 flops against a budget of
  60,000 cells (``make synth`` on commit 375fdc6), the best of two attempts
  (175,000 before the first and 102,431 before the second). The pass
  engines' sample windows and bank crossbars (33,504 cells), the bank
  decoders and summary scan (18,323), the MQ pass-length entries (6,147)
  and the writer's beat buffer (3,818) remain.
* The default build is 2,028,739 cells against 1.3 million (``make synth``
  on commit 375fdc6). Sixteen lanes hold 1,259,040 of them, and ``hd_rate``
  (217,910 cells) and ``hd_t2`` (200,277) are dominated by their header
  coders and precinct geometry. Single-unit runs after this revision's
  changes give 219,855 cells for ``hd_rate`` and 207,548 for ``hd_t2``
  (Hoddesdon-J2K Implementation, section 4.6).
* Every unit but ``hd_rate`` met 64 MHz at the slow corner before
  placement when it was last synthesized, and so did the inter-unit paths
  of the whole encoder, timed from unit timing models (``make synth`` on
  commit 375fdc6, Hoddesdon-J2K Implementation, section 4). On this
  revision ``hd_dwt`` (+2.452 ns) and ``hd_quant`` (+1.834 ns) were
  re-timed, and ``hd_t2`` gave +0.531 ns with the banked header-coder
  memories before the packet stage's stream of walk steps and its banked
  fill records, which were not synthesized. The margins hold no placed
  wires. Hold slack before placement is negative in every unit but
  ``hd_cs`` and the arbiters (down to -0.95 ns) and is left to hold repair
  after placement.
* ``.ci/run`` from a clean clone on eight cores took 48.5 minutes of stages
  and 114 CPU-minutes on this revision (``make ci`` prints each stage), with
  other runs on the machine: lint, elaboration and proofs 14 CPU-minutes,
  mutants 31, tests 68 and the coverage report under one, within the 150
  CPU-minute limit. It was not run on two cores.
* ``hd_dwt`` uses 448 kbit of RAM against about 250 kbit in the
  architecture. The front-stage document gives the reason the 9/7 line
  state cannot share the 5/3 memories in the present schedule.
* The 97% rule cannot be met in three cases that the encoder specification
  lists in its rate allocation section: a later budget too close, a budget
  a few bytes above the empty total, and terminate-all or terminated bypass
  passes before the last layer. In model-only runs, 7 of 200 layers fell
  short, all of the third kind (for example 2,043 of 2,812 bytes, 72.6%).
  In one intermediate run of ``t2_budget_prog_s31`` a layer reached 1,513 of
  2,191 bytes (69%) with a lossless size of 12,248 and none of those cases
  apparent. The RTL matched the model, and the run could not be repeated
  after a latency change altered the stimulus, so the model was not
  examined.
* The 9/7 coefficient words carry 12 fraction bits, with Q24 lifting and
  scaling constants and Q20 ICT constants (encoder specification, sections
  2 to 4). On the encoder's own indices every tile of ``lossy_accuracy``
  is within the 0.2 dB rule, the 16-bit ICT tile ``lossy_0`` (steps a
  quarter LSB at the band gain) by the smallest margin, 0.033 dB
  (``make test T=lossy_accuracy``). That margin rests on a few indices: one
  Cb coefficient of level 4 HL lies 0.00038 of a step above a threshold,
  and a path with Q28 lifting constants, or with every term wide, moves it
  and misses the rule by up to 0.19 dB. On 40 random tiles of the same kind
  (``scripts/dwt_width.py --tiles 40``) 25 are within the rule with the
  specified widths, 35 with Q28 lifting, Q24 ICT and a 30-bit reciprocal,
  and 38 with every term wide, so the rule is not met on every tile of
  this kind. ``make widths`` gives a margin of 0.198 dB at the finest steps
  over precisions 1 to 16.
* ``hd_dwt`` forms every lifting and scaling product by shift-add over the
  constant's canonical signed digits and meets 64 MHz at the slow corner
  with +2.452 ns of setup slack, 69,751 cells and 9,349 flops
  (``make synth U=dwt``). ``hd_quant`` gives +1.834 ns, 63,880 cells and
  14,967 flops.
* ``hd_rate`` misses 64 MHz at the slow corner by 1.900 ns on this
  revision (225,792 cells, 36,477 flops, ``make synth U=rate``), on a path
  from a one-port 2048 x 64 bank of a contribution slot through the bank
  select into the block records' write queue. Those macros take about
  1.6 ns longer to read than the two-port macros they replaced, and the
  bank select adds about 0.4 ns. A register after the bank read, or banks
  of 1,024-word macros (about 7.3 ns against 9.0 ns, 0.29 mm² more), are
  the candidate fixes. Fill step 1's byte bound is registered over five
  steps, and before the one-port banks the unit met 64 MHz with +0.529 ns
  (215,504 cells and 34,063 flops). Both are far over the 90,000 cells and
  15,000 flops of the budget.
* SRAM macro area is over budget (``make memories``): 57.92 mm² and 663
  macros in the default build against 45 mm², from 78.37 mm² before. The
  header coder's level memories are now two one-port banks a level with an
  18-bit node word (48 bits with the trial copy), and the rate stage's
  contribution slots, block records, fill marks and fill records are
  one-port banks. ``hd_rate`` holds 10.12 mm² against 8 mm² (its pass
  cache 1.97 mm² and node memories 2.91 mm² remain), and ``hd_t2`` 7.35 mm²
  against 5 mm² (block state of 4,096 x 84 bits in two-port macros, 3.17
  mm², and the new header queue and reader buffers). A lane holds 2.17 mm²
  against 1.5 mm², most of it the coefficient banks of ``hd_bpc`` (eight
  banks of 128 x 138 bits, 1.70 mm², half of each 256-word macro used).
  Four full banks met the symbol comparisons but not the bright-pixel bound
  of ``bpc_bright_s9`` (1,334 clocks a plane against 1,216) when they were
  last tried. ``hd_dwt`` holds 3.70 mm² within its 4 mm².
* The MQ stuffing rule is proved to 12 clocks from reset on this revision
  (``make formal``), and a hand run reached 15 clocks on the coder before
  its pass-length change. The induction invariants need the interval value
  of the item last taken by the code stage, which the coder does not keep.

4. Weaknesses Found
===================

The weaknesses below were found by reading, probing or testing, and are not
fixed.

* On a revision before the sixteen-layer fix, with a testbench that is not
  on this revision, the constrained seeds s9, s11 and s22 failed the 0.2 dB
  rule on images of 57 to 200 samples whose double-model error is below
  4 square LSB, where one sample one step off moves the PSNR by up to 1 dB
  (for example ``c9_0`` component 0, 67.756 dB against 66.617 dB). Their
  codestreams matched the model.
* ``hd_bpc`` still loses clocks where a lane holds a block and takes no
  pair: the block fill (at least 1,024 clocks for a 64 x 64 block), the
  summary scan (256 clocks), the plane-start load, and for blocks one group
  wide the significance pass's own preload, which can only start after the
  stripe's last column. These were found by reading and not measured.
* ``hd_quant`` still holds the stream when a component is shorter than the
  next one's set-up (under about 600 samples, 1,600 for 9/7), and narrow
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
  (4,080 records before a layer's fill steps), and no budgeted test has
  more passes than the pass cache holds.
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
  predictable termination, as the lane now does. Other encoders keep it
  and add a padding byte; the T.800 text was not available to settle it.
* OpenJPEG refuses MCT over components with different level counts and
  differs from the model and ffmpeg on ROI with bypass. The top-level
  scoreboard waives those cases with a printed line, and it checks blocks
  of more than 30 coded planes, which both decoders refuse, against the
  model only.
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
  stage), which tile slot comes first after a reset and whether an abort
  restarts the rotation, the clock in which a read samples ``PERF_CYCLES``,
  and the start of an abort by ``OUT_FULL`` or ``COEF_OVERFLOW``, so the
  address and eight-clock checks are skipped for those two. The reference
  model gives ``EOC`` in the flags of an ``OUT_FULL`` entry, which the
  specification does not list, and the test masks it.
* The code-byte area overflow cannot be forced at the top level, because
  the code-byte bound covers every pass, so its flag is exercised only in
  the lane testbench.
* A control testbench built at -O0 fails ``a_status_bound`` at time 5 in
  every test; the -O2 build used by the runner does not. Not investigated.
* Synthesis results vary between runs of the same RTL (``hd_lane`` gave
  +1.6 ns in one run against -0.44 ns on record).

5. Checks Not Run
=================

* ``make regress`` in full, the t2 folder's regress list, and ``make perf``
  on this revision except one ``perf_lossy`` run (section 3).
* ``make synth`` of ``hd_t2`` and of the whole encoder on this revision.
* ``make equiv`` to a result for M21 and M38 (both stopped before every
  partition was proved).
* ``make pnr`` to a routed layout, and the gate-level run from unknown
  values in Icarus.
* The ``top_mid`` folder with coverage.
* Sixteen-lane proofs; the scheduler was proved with two and four lanes.
