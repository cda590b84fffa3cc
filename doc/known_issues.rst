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
   * - ``t2_budget_fill_s18``, ``t2_budget_loose_s23``,
       ``t2_budget_tight_s24``, ``t2_budget_close_s25``,
       ``t2_budget_above_s26``, ``t2_budget_small_s27``,
       ``t2_budget_styles_s28``, ``t2_budget_termall_s29``,
       ``t2_budget_bypass_s30``, ``t2_budget_prog_s31``,
       ``t2_budget_pair_s32``
     - ``hd_rate`` has no fill steps, and the reference model allocates
       with both, so dry-run tile-part sizes and thresholds differ (for
       example 10,084 against 10,086 bytes in ``t2_budget_pair_s32``).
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
   * - ``constrained_s1`` to ``constrained_s3``,
       ``small_constrained_s1``, ``small_constrained_s2``
     - The first tiles of the constrained-random jobs take 127,000 to
       252,000 cycles and trip the 100,000-cycle status watchdog. With a
       longer window, seed 1 on the default build gives an unbudgeted 9/7
       CPRL tile of four components whose SOT length differs from the
       model (23,208 bytes against about 6,200), and seed 1 on the small
       build a budgeted tile that differs because the fill steps are not
       built. The other seeds are not yet diagnosed.
   * - ``corner_roi_planes``, ``model_decoders_s1``
     - Neither ffmpeg nor OpenJPEG decodes one codestream of each
       (``roi_planes_0`` with Mb + s of 47, ``decoders_3`` with 33 planes).
       Both are within the specification's limit of 50 planes and beyond
       the decoders' own limits, so the scoreboard should check such images
       against the model only.
   * - ``corner_tiny_budget``
     - A first-layer budget smaller than the headers gets no status entry
       even within 800,000 cycles. The specification requires the tile to
       complete with the impossible-budget flag, so the design hangs.
   * - ``output_hold``
     - The test expects a lane to write while the codestream writer is
       held. The specification does not require that overlap, so the
       expectation needs settling.
   * - Mutant M21
     - Believed equivalent (``across`` is read only under a set bit of
       ``down``, which is cleared in the same clock), but the eqy proof did
       not finish. The two waivers are taken by M01 and M31.
   * - ``coverage_points`` (``make coverage``)
     - 35 of the 127 cover point bins were hit by the unit suite and two
       ``top_small`` tests, the only top-level tests run with coverage. The
       ``top`` folder has not been run with coverage, and no test reaches
       Mb + s = 50, because the shift is capped at 31.

2. Features Not Built
=====================

The following parts of the requirements and the architecture are not built
yet.

* The rate stage at full speed (design review R6, S3, S4, T1 and the rate
  side of T3): block state with three contribution slots, the pass cache of
  8,192 entries, both fill steps and the commit sweep after them. Every
  bisection iteration still reads the pass tables from DRAM and codes one
  block at a time, so budgeted tiles are slow and layers can end below 97%
  of their budget. A rebuilt rate stage exists outside the build; its dry
  run matches the model on some seeds and not on others, and it is not
  committed.
* The packet stage at one block a clock. The header coder takes one
  contribution a clock, but ``hd_t2`` still steps one block at a time with
  a port B read for each, and it does not take fill choices.
* ``make pnr`` on a whole unit, and the gate-level run from unknown values.

3. Targets Not Met or Not Measured
==================================

* Tile period and MQ busy were not measured after the lane changes of this
  revision. The last figures, on the lossless target tiles before them,
  were 0.876 cycles a sample and 74.1% MQ busy (``make perf``). The 9/7
  case with sixteen budgeted layers and the 32 x 32 block case are in
  ``make perf`` and have not been run.
* The lane synthesizes to about 108,000 cells and 15,400 flops with its
  hierarchy kept, against a budget of 60,000 cells (``syn/synth.sh lane``,
  measured after the bit-plane coder rework and before the hull and writer
  changes, which save about 17,000 cells by sub-unit synthesis). The
  default build is therefore well over 1.3 million cells.
* Timing at 64 MHz, slow corner, before placement (``make synth``):
  ``hd_lane`` fails by 0.44 ns from a coefficient bank macro through the
  stripe summary scan into the top-plane register; ``hd_rate`` last failed
  by 15.9 ns and has not changed; ``hd_t2`` last failed by 8.4 ns through
  the smallest precinct step, which is now a tree and has not been timed
  again.
* The whole ``hd_top`` has not been through ``make synth`` to the end. The
  script synthesizes each unit with its hierarchy and times the assembled
  netlist. On the revision before this one every unit was synthesized, and
  the timing of the assembled netlist (about 3.3 million cells) ran out of
  memory with other jobs on the machine. It was not run on this revision.
* ``hd_dwt`` uses 448 kbit of RAM against about 250 kbit in the
  architecture. The front-stage document gives the reason the 9/7 line
  state cannot share the 5/3 memories in the present schedule.
* The 97% rule cannot be met in three cases that the encoder specification
  lists in its rate allocation section: a later budget too close, a budget
  a few bytes above the empty total, and terminate-all or terminated bypass
  passes before the last layer. In model-only runs, 7 of 200 layers fell
  short, all of the third kind (for example 2,043 of 2,812 bytes, 72.6%).
* The 9/7 reconstruction margin against the double-precision model has not
  been measured on encoder output. In model-only runs the decoders differ
  from the double model by up to 2.67 dB at 12 bits and up to 14.4 dB at 13
  to 16 bits; whether the fixed-point words or the decoders cause this is
  not known.

4. Weaknesses Found
===================

The weaknesses below were found by reading, probing or testing, and are not
fixed.

* ``hd_bpc`` loses about three clocks at the first window load of every
  stripe, so a dense block four columns wide reaches 0.85 symbols a clock
  and one 64 columns wide 0.96 (``bpc_width_s12``).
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
* The MQ stuffing rule is proved only to a depth of 12 clocks. An induction
  needs two strengthening invariants on the interval and code registers.
* The scheduler proof's lane model starts one block at a time, so a lane
  holding two started blocks is covered by simulation only.
* The header coder's level memories hold 12,219 nodes, sized from a bound
  checked for bands up to 199 x 199 blocks, with no test at the 4,096 x 1
  extreme. No test drives its trial operation.
* The T2 testbench no longer compares each real packet header with its
  dry-run size, because that probed internals. The RTL assertion remains.
* The encoder specification drops a final 0xFF of a raw segment under
  predictable termination, as the lane now does. Other encoders keep it
  and add a padding byte; the T.800 text was not available to settle it.
* OpenJPEG refuses MCT over components with different level counts and
  differs from the model and ffmpeg on ROI with bypass. The top-level
  scoreboard waives those cases with a printed line.
* The 0.2 dB check is applied only to components of at least 256 samples
  whose double-model error is at least one square LSB.
* ``corner_roi_planes`` reaches Mb + s of 47 and 49, not 50, because the
  shift is capped at 31.
* The reference model counts the first tile-part's marker segments inside
  the budget, while the rate datasheet counts them outside. This needs a
  decision before the rate stage is rebuilt.
* A control testbench built at -O0 fails ``a_status_bound`` at time 5 in
  every test; the -O2 build used by the runner does not. Not investigated.

5. Checks Not Run
=================

* ``make perf``, ``make regress`` and the ``+random_style`` rerun.
* ``make pnr`` to a routed layout, and the gate-level run from unknown
  values in Icarus.
* The whole ``hd_top`` through synthesis and timing to the end.
* Sixteen-lane proofs; the scheduler was proved with two and four lanes.
* ``.ci/run`` limited to two cores. A clean-clone run on eight cores took
  30 minutes and 147 minutes of CPU time, so on two cores it is expected to
  take about 75 minutes, over the 50 aimed at. Most of it is Verilator
  builds of the mutant copies and of the two top-level builds.
