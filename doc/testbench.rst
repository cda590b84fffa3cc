=====================================
Hoddesdon-J2K Top-Level Testbench
=====================================

1. Design
=========

The top-level testbench drives ``hd_top`` through its flat ports only. It is
written in plain SystemVerilog classes, runs in Verilator and takes its
expected values from the transaction-level model ``hd_model_pkg``, from
ffmpeg and OpenJPEG, and from a double-precision NumPy model of the 9/7 path,
never from the RTL. Software's view of the block is exercised through the C
register header: descriptor words, register offsets and field extraction are
built by C functions that use the header's macros and inline functions,
called over DPI-C.

The module ``tb_top`` holds the 64 MHz clock, one APB interface, two AXI
interfaces and the encoder. Its parameters ``NUM_CODERS``, ``CB_MAX_LOG2``
and ``LEVELS_MAX`` are passed to the encoder, so a build folder with a small
wrapper module runs the same tests on another build. A test object is chosen
by ``+test=NAME`` and seeded by ``+seed=N``. Every random choice comes from
seeded generators, so a test line reproduces exactly.

.. code-block:: text

     hd_tb_tests --> hd_tb_env
                      |-- hd_tb_random_job (randomize) + hd_tb_gen --> hd_tb_image
                      |-- hd_tb_regs + hd_tb_apb_driver --APB--> hd_top
                      |-- hd_tb_ref (hd_model), probe hd_tb_ref     |  |
                      |-- hd_tb_scoreboard                       AXI A AXI B
                      |     |-- ffmpeg, opj_decompress              |  |
                      |     `-- hd_tb_recon97.py (9/7 and ICT)      |  |
                      |-- hd_tb_axi_slave x2 <----------------------+  |
                      |       \-- hd_tb_mem (sparse DRAM) <------------+
                      `-- hd_tb_axi_monitor x2, hd_tb_axi_chk x2

2. Components
=============

The classes, modules and scripts of the testbench are listed below. All
classes live in the package ``hd_tb_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Component
     - Function
   * - ``hd_tb_job``
     - One tile job with every descriptor field, tile bounds, source
       addressing and the measured lossless size through each layer
   * - ``hd_tb_random_job``
     - Constrained-random image: rand fields and weighted constraint
       blocks, randomized once per image, and the per-tile coding changes,
       ROI rectangles and budgets drawn from them
   * - ``hd_tb_image``
     - Source samples of one image, generated as a smooth field with noise,
       edges, all zero, full-scale noise or single bright pixels
   * - ``hd_tb_gen``
     - Image placement in DRAM, expansion of an image into one job per
       tile, and the random templates of the older ``random`` tests
   * - ``hd_tb_apb_driver``
     - APB4 master with random gaps and random ``pprot``
   * - ``hd_tb_regs``
     - Register access by name through ``hd_tb_dpi.c``, staging, submit and
       status reads
   * - ``hd_tb_mem``
     - Sparse memory of 16-byte lines shared by both ports
   * - ``hd_tb_axi_slave``
     - AXI4 slave of one port with latency, backpressure, reordering, held
       responses and error injection
   * - ``hd_tb_axi_monitor``
     - Burst rules, W ordering and outstanding counts on one port
   * - ``hd_tb_axi_chk``
     - Concurrent assertions on VALID stability, RREADY, BREADY and quiet
       outputs in reset
   * - ``hd_tb_ref``
     - Wrapper of ``hd_model`` that copies the tile's source samples into
       the model's memory and predicts result, flags, bytes, the exact bytes
       through each layer and whether every pass is sent
   * - ``hd_tb_scoreboard``
     - Status and byte comparison, layer budgets, the 0xFF rule of packet
       data, and the decoding of every image
   * - ``hd_tb_cover``
     - Covergroups of the test plan's cover points, sampled once for every
       status entry from the job, the model's tile and the status
   * - ``hd_tb_env``
     - Reset, set-up, watchdog, job submission, status collection and the
       lossless-size measurement
   * - ``hd_tb_tests``
     - The directed, corner, random and performance tests
   * - ``hd_tb_recon97.py``
     - Double-precision ICT and 9/7 model with the deadzone quantizer at
       the job's step sizes, the same inverse applied to the encoder's
       indices, and the decoder runs of irreversible images

3. Operation
============

3.1 Job flow
------------

A test builds a job template, generates an image for it and calls the
environment to run it. The source samples are written into DRAM as 16-bit
containers at the descriptor's base and stride, with random bits above the
precision unless a test turns that off. The template is expanded into one job
per tile. Each job is predicted by the model when it is submitted, in
submission order, so later tiles of an image see the main header of the
first. Submission waits while ``STATE.QUEUE_COUNT`` reads eight, and a
``PSLVERR`` on a submit with room in the queue is an error.

Status entries are collected in parallel with submission. The collector
reads the three ``STAT_*`` registers, pops the entry and matches it to the
oldest pending job with the same tile index, because refused descriptors can
overtake tiles in flight. It sleeps on ``irq`` with the ``DONE`` cause
enabled, and polls every 256 clocks as well.

3.2 Constrained random
----------------------

``hd_tb_random_job`` is randomized with ``randomize()`` once per image. Its
rand fields are scalars and fixed arrays of four, because Verilator's solver
mishandles size constraints. Values that need arrays of their own (precinct
exponents, step mantissas, ROI rectangles, budgets and the coding values of
later tiles) come from an ``hd_tb_rand`` generator seeded in
``post_randomize`` from the rand field ``salt``. The object is seeded with
``srandom(seed)``. Verilator picks the range of a ``dist`` from its global
generator, not from the object's, so the test also seeds that generator
with ``$urandom(seed)``. A test line gives the same images on every run.

With ``far_grid`` set (the ``grid_random`` test) each axis of an image is
placed independently. The image origin lies near zero, within 40 samples of
a multiple of 2^16 steps of one of the job's precinct or code-block steps on
the reference grid, anywhere from 2^29 to the top of the grid, or with its
last sample at 2^32 - 1. A single tile's origin lies up to 64 samples before
the image, near zero (so XTsiz reaches up to 2^32 - 1) or on a multiple of
2^16. A grid of several tiles starts inside its first tile. ROI rectangles
may reach 0xFFFF, so that the tile origin plus a corner passes 2^32.

The weights of the constraint blocks are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Distribution
   * - Components
     - 1 (30%), 2 (10%), 3 (40%), 4 (20%); MCT on 60% of images with three
       or more components
   * - Precision and sign
     - 1 to 4 bits 10%, 5 to 8 30%, 9 to 12 35%, 13 to 15 15%, 16 10%;
       signed 30%; one precision for all components unless mixed (30%)
   * - Transform
     - 5/3 on 60% of images; otherwise component 0 is 9/7 and the others
       9/7 or 5/3, so ICT, 9/7 without MCT and mixed transforms occur
   * - Step exponents
     - eps_b = B + band gain + an image offset of -5 to 3 (coarse steps on
       30%) + a band jitter of -1 to 1, limited by the refusal rules;
       random mantissas
   * - Levels, blocks, style
     - Levels 0 (10%), 1 to 2 (40%), 3 to LEVELS_MAX (50%); xcb and ycb 2 to
       CB_MAX_LOG2 weighted to 4 and 5, with xcb + ycb at most 12; style 0
       on half the images and any of the 64 flag sets otherwise; guard bits
       1 to 7 weighted to 2
   * - Precincts
     - Unbounded on 60% of images, otherwise 70% of resolutions get
       exponents 0 or 1 to 6
   * - Geometry
     - Image sides 1 to 8 (20%), 9 to 32 (50%), up to ``+tile_max``
       (default 48); at most ``+samples_max`` samples (default 6,144); 1, 2
       or 3 tiles across and down weighted to one; image origin zero,
       small and odd, or anywhere up to 300, with the tile origin anywhere
       at or before it
   * - Packets
     - All five progressions; SOP and EPH 25% each; tile-part split 25%
       (not with PCRL)
   * - Layers and budgets
     - 1 layer (40%), 2 to 4 (35%), 5 to 15 (15%), 16 (10%); budgets none
       (40%), loose (10%), tight (30%), close pairs (10%) or a first budget
       below the tile-part header (10%); the last layer open on half
   * - ROI
     - No rectangle on 75% of images, otherwise one to four; shift equal to
       the largest Mb, or the deepest shift with Mb + s at most 50 and s at
       most 31 (40%)
   * - Later tiles
     - Same values (70%), other coding, quantization, progression, layers,
       SOP and EPH (20%), or other values of component 0 alone (10%), which
       gives a tile COD above a main-header COC
   * - Image kind
     - Smooth 40%, edges 15%, zero 10%, full-scale noise 20%, bright pixels
       15%; noise 0 to 64

Budgets are set from the sizes of the same tiles with every budget cleared.
A second model (the probe) runs the image's tiles in order with the budgets
cleared and records the exact bytes through each layer. Loose budgets lie up
to 200 bytes above these sizes. Tight budgets are sorted random fractions of
5% to 95% of the size, plus 20 bytes. Close pairs give every second layer a
budget at most 24 bytes above the one before. A tiny first budget of 1 to
13 bytes lies below the 14 bytes of SOT and SOD.

3.3 Checks
----------

The scoreboard compares result and flags with the model, then reads
``STAT_BYTES`` bytes at ``OUT_ADDR`` and compares them byte for byte with the
model's codestream. The first mismatch is reported with its offset, the
model's description of the span that holds it (marker, packet header or code
block), and the testbench's own parse of the marker structure. A directed
test may override the expected result, and its flags are then checked only
when given.

Every job that completes with ``OK`` is checked further as follows.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Check
     - Rule
   * - Layer budget
     - The bytes through every budgeted layer (the model's count, which
       equals the encoder's once the bytes match) are within the budget,
       unless ``BUDGET_IMPOSSIBLE`` is set
   * - 97% fill
     - Where the model's lossless size of the layer exceeds the budget and
       ``BUDGET_IMPOSSIBLE`` is clear, the layer holds at least 97% of its
       budget or falls under a case of the specification's fill table
       (Hoddesdon-J2K Verification Plan, section 2.2). An excused layer
       prints an ``EXCUSED`` line with its case. A shortfall outside those
       cases fails the test at its end, after the other checks of the run
   * - Marker rule
     - No 0xFF in a packet header or code-block body is followed by a byte
       above 0x8F, the SOP segment and the EPH marker excepted
   * - Reversible images
     - ffmpeg and OpenJPEG both decode the image, and every sample of a
       tile that sends every pass equals the source
   * - Irreversible images
     - Reversible components exact, and each 9/7 component's PSNR from the
       encoder's quantized indices within 0.2 dB of the double-precision
       model's, over the tiles that send every pass

When every tile of an image has completed with ``OK``, the tile outputs are
concatenated in submission order and written under
``build/tb_top/<test>_s<seed>`` (with the build's parameters appended for a
build other than the default). ffmpeg scales samples up to the container
width (8 or 16 bits) and returns signed samples offset by half their range,
and the comparison undoes both. Its two-channel 16-bit format is aligned to
the deepest component instead. OpenJPEG writes one PGX file per component
with big-endian samples, and signed samples masked to their precision.

Both decoders keep their samples in 32-bit words and refuse deep blocks,
although the encoder specification allows Mb + s up to 50. ffmpeg 7.1
refuses a block with more than 30 coded bit-planes and an ROI shift above
30, and OpenJPEG 2.5 a block with more than 30 (its ``bpno_plus_one`` must
stay below 31). The scoreboard takes the largest count of coded planes of
any block from the model. An image beyond OpenJPEG's limit is judged on
ffmpeg alone, and an image beyond both limits, or beyond OpenJPEG's with an
ROI shift, is checked against the model only. Either case prints a
``WAIVED`` line with the plane count and is counted in the run's summary.

A reversible image fails when ffmpeg does not match, with the exceptions
below. An image with an ROI shift in a component with bypass that neither
ffmpeg nor OpenJPEG decodes exactly is judged on a third decoder, JJ2000
(``jai-imageio-jpeg2000`` 1.4.0 from Maven Central), when all its components
are unsigned. ffmpeg 7.1 misreads background blocks under an ROI shift, and
OpenJPEG 2.5 starts the raw passes s bit-planes later than T.800 D.6 gives
(Hoddesdon-J2K Verification Plan, section 6.3). ``hd_tb_jj2000.java`` runs
the decode with the jars named in ``HD_JJ2000_CLASSPATH``, which the
Makefile points at the local Maven repository and ``.ci/run`` fills with
``mvn dependency:get``. Every sample must equal the source, and an empty
class path, a refusal or a differing sample fails the test. JJ2000's reader
clamps signed samples, so an image with a signed component keeps the waiver
of the old rule, a ``WAIVED`` line that names both decoders' results. The
summary counts the images of this kind that ffmpeg and JJ2000 read.

Where OpenJPEG matches exactly and the image belongs to one of the three
ffmpeg 7.1 fault classes of the verification plan (an ROI shift, CPRL, or
RPCL), the ffmpeg difference is printed on a ``WAIVED`` line and counted in
the run's summary. An image that OpenJPEG decodes wrongly while ffmpeg
decodes it exactly fails.

Two decoder limits are taken as listed limits, never silently. When ffmpeg
refuses an image and names a feature it does not implement (its warning
``<feature> is not implemented``, after which it gives up with "Not yet
implemented in FFmpeg, patches welcome"), ffmpeg's messages go to
``<case>.raw.log`` and the image is judged on OpenJPEG's decode instead. A
``DECODER LIMIT`` line names the feature, the ffmpeg fault class when the
image is in one, and the result, and the run's summary lists the images.
When neither decoder reads an image, each for a listed reason of its own,
each reads a twin that steps around its own limit, and the image passes
when a twin matches the source and no twin decodes to other samples.

* OpenJPEG 2.5 refuses MCT over components 0 to 2 with other level counts.
  ``hd_tb_opj_twin.py`` writes the same bytes with MCT cleared in every COD
  segment and components 0 to 2 declared one bit deeper in SIZ. The
  precision of a reversible component enters only the DC level shift and
  the output clamp, never the coefficients, so OpenJPEG returns the RCT
  outputs Y, U and V unclamped, and the scoreboard applies the inverse RCT
  of T.800 G.2 in every tile with MCT before it compares with the source.
* In ffmpeg's CPRL and RPCL fault classes ``hd_tb_j2kwalk.py`` writes the
  LRCP twin: it walks every packet header of the codestream by its own
  reading of T.800 B.9, B.10 and B.12, fails unless the packets of each
  tile fill its tile-parts exactly, and writes the same packets, each byte
  for byte, in LRCP order with one tile-part a tile (and SOP counts
  renumbered). A packet's header depends only on the earlier layers of its
  own precinct, which every order keeps in turn, so the twin holds the same
  coded data. ffmpeg decodes it, and on a 9/7 image the 9/7 check runs on
  that decode when OpenJPEG refuses the codestream.

The image then prints a ``DECODER LIMIT`` or ``WAIVED`` line that names the
twins and their results, and the summary counts the twins read.

An image far out on the reference grid is read by every decoder through
its grid twin. ffmpeg 7.1 refuses a grid on which its picture-size check
fails, that is where (8 Xsiz + 1024)(Ysiz + 128) reaches 2^31 - 1, and
OpenJPEG 2.5 refuses Xsiz or Ysiz above 2^31 - 1, so the scoreboard uses
the twin for every image past either bound. ``hd_tb_grid_twin.py`` writes
the same bytes with the image and tile origins in SIZ moved down by a
multiple of the largest precinct step on the reference grid, 2^(PP + N - r)
over every resolution of every COD and COC segment, and a grid one tile
across (or down) gets its tile origin at the image origin. Every tile,
band, code-block and precinct bound and every sample parity then moves by
whole steps, so the twin holds the same packets and decodes to the same
samples. The image prints a ``GRID TWIN`` line and the summary counts
them. With large precincts on both axes the twin can still fail ffmpeg's
check, and ffmpeg then states "Large Dimensions is not implemented", so
OpenJPEG's decode of the twin judges the image by the decoder-limit rule
above.

``hd_tb_recon97.py`` reads the source, the tile bounds, transforms, levels
and step sizes of each tile, and the reference model's quantized indices of
every 9/7 code block. They stand for the encoder's indices because the
encoder's codestream must match the model's byte for byte, and a job that
does not fails on that comparison.
It computes two reconstructions of each 9/7 component in double precision.
The double model applies T.800's forward ICT (the matrix of the encoder
specification, section 2), the 9/7 lifting with whole-sample symmetric
extension at absolute coordinates and the normalization of the encoder
specification, and the deadzone quantizer at each band's step. The encoder
reconstruction takes the model's indices instead. Both are dequantized at
the midpoint, to (|q| + 1/2) steps with the index's sign, brought back by
the same double-precision inverse 9/7 and inverse ICT, and rounded to
integers. Their PSNR difference is therefore the error of the encoder's
fixed-point forward path alone and not that of a decoder. The inverse ICT is
the exact inverse of the forward matrix. T.800's rounded inverse is not
used, because it misses the exact one by up to 2.5e-5 of R in B (0.8 LSB at
16 bits), which biases both reconstructions and turns a single index that
differs into a first-order change of the error. PSNR is taken per component
against a peak of 2^B - 1.

The 0.2 dB rule is judged on every 9/7 component whose double-model error is
above zero, whatever its sample count or error. A component that the double
model reconstructs exactly has no PSNR to compare with and is printed as not
judged. Tiles whose layers leave passes out are left out of the comparison,
because the double model codes every pass, and an image with no other tile
is not judged, which is printed. The codestream is also decoded by ffmpeg
(by OpenJPEG on ROI images, because ffmpeg 7.1 misdecodes ROI blocks). When
a decoder refuses the codestream, the script prints a ``RECON97 REFUSED``
line, writes the decoder's messages beside its result file
(``<case>.<decoder>.recon.refused``) and exits with status 3. A refusal in
which ffmpeg names a feature it does not implement is a decoder limit: the
check runs on OpenJPEG's decode and prints a ``DECODER LIMIT`` line. Any
other ffmpeg refusal falls back to OpenJPEG only in an ffmpeg fault class,
and an image that OpenJPEG cannot decode either fails. The decoder's
reversible components must equal the source, and the PSNR of its 9/7
components is printed beside the double model's as a figure only, because
the decoders' own inverse transforms dominate at the finest steps. Every 9/7
component prints a ``RECON97`` line with the encoder, double-model and
decoder PSNR, the double model's error, the difference and the margin to
0.2 dB. Each image prints a line with its worst judged difference and its
margin. The run's summary prints the largest difference of a judged
component with its margin, the largest difference of a component not
judged, and the largest decoder difference. A failed 9/7 check fails the
test at its end, so every image of the test is judged and printed.

The protocol checks are listed below. Each one fails the test at once.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Burst form
     - INCR, 16-byte size, at most 16 beats, 16-byte aligned, no 4 KB
       crossing, ``LOCK``, ``CACHE``, ``PROT`` and ``QOS`` zero
   * - IDs and outstanding bursts
     - Only the IDs of the client table, each within its outstanding limit
   * - VALID stability
     - ``AWVALID``, ``WVALID`` and ``ARVALID`` held with a stable payload
       until the handshake
   * - Read and write responses
     - ``RREADY`` high whenever ``RVALID`` is high, ``BREADY`` likewise
   * - Write data order
     - No W beat before its AW, and ``WLAST`` exactly on the last beat of
       the burst
   * - Read after write
     - No read of a line while a write to it is outstanding
   * - Reset
     - ``pready``, ``irq`` and every AXI VALID and READY output low after the
       first reset edge
   * - Open bursts
     - No burst outstanding at the end of a test
   * - Watchdog
     - The test ends within ``max_cycles``, and while jobs are pending the
       next status entry arrives within the largest cycle limit of the
       pending jobs (section 3.5)
   * - CPU-time limit
     - The run ends after ``cpu_limit`` seconds of CPU time, which also
       catches a design whose simulated time has stopped

3.4 DRAM model
--------------

Memory is sparse and shared by both ports. A read burst is answered after
its latency from the AR handshake. A write becomes visible when its B
response is raised, and a write to an error range is discarded. Responses of
one ID always leave in issue order. Across IDs the model picks among the
ready heads at random, or the oldest one when reordering is off. In strict
mode only the oldest burst of the port may answer, whatever its ID. Read
bursts are never interleaved beat by beat. Reset drops every outstanding
transaction and keeps the memory contents. The knobs are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Knob
     - Default
     - Meaning
   * - ``read_latency``
     - 100
     - Clocks from AR handshake to first R beat
   * - ``read_jitter``
     - 0
     - Random extra read latency, up to this many clocks
   * - ``write_latency``, ``write_jitter``
     - 4, 0
     - Clocks from the last W beat to BVALID
   * - ``ar_ready_pct``, ``aw_ready_pct``, ``w_ready_pct``
     - 100
     - Chance in percent that READY is high in a clock
   * - ``r_gap_pct``, ``b_gap_pct``
     - 0
     - Chance in percent of a clock without VALID before a beat
   * - ``reorder``
     - on
     - Random choice among IDs with a response ready
   * - ``strict_order``
     - off
     - Responses in issue order across every ID
   * - ``frozen``
     - off
     - No READY and no new response, to hold tiles in flight
   * - ``stall_port``, ``stall_period``, ``stall_length``
     - none
     - AWREADY and WREADY of one port low for the first ``stall_length``
       clocks of every period
   * - ``slow_write_id``, ``slow_write_latency``
     - none
     - Write responses of one ID held this many clocks longer, while
       other IDs go on; writes of other IDs accepted meanwhile are counted
   * - ``hold_port``, ``hold_from``, ``hold_until``
     - none
     - A hold window on one port, set by a test while it runs
   * - ``hold_write_id``, ``hold_ready``
     - none
     - Inside the window, no write response of this ID, or ``AWREADY`` and
       ``WREADY`` low
   * - ``errors``
     - none
     - Address ranges that answer reads or writes with ``SLVERR`` or
       ``DECERR``
   * - ``triggers``
     - none
     - One error response each, on the n-th burst of one port, channel and
       ID range inside an address range, on every beat or on one beat
   * - ``error_storm``
     - off
     - ``SLVERR`` on every response, so that errors meet an abort in
       progress
   * - ``respond_from``
     - none
     - No new response on a port before this clock
   * - ``pair_cycle``
     - none
     - The R beat of one port and the B response of the other carry an
       error in this clock

3.5 Job Cycle Limit
-------------------

Each job gets a cycle limit when it is submitted, from the model's view of
the tile and the rates of the architecture. The stage estimates are listed
below, where S is the tile's sample count, K its block count, P its pass
count, N its packet count, L its layer count, C the coder count and R the
DRAM read latency with its jitter.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Stage
     - Estimate in clocks
   * - Front
     - 1.1 S, plus 64 for each row of each component, plus 4 R
   * - Coding
     - Lane work over C, plus the largest block's work, plus 2 R for each
       block over C and 2 R. A block's work is one clock for each sample in
       each coded plane and for its sign, four for each plane, one for each
       four samples and eight for each zero bit-plane.
   * - Rate
     - 21 sweeps for each budgeted layer and one for each other layer, each
       sweep K + P / 4 + 8 N / L + 2 R
   * - Packet
     - K L + one clock for each eight output bytes + 16 N + 4 R, plus the
       held write responses of the codestream writer when ``+output_hold``
       is given

The sum is multiplied by the memory model's slowdown (the inverse of the
lowest READY rate and of the response gap rates, and the period over the
open part of a write stall) and by eight. A limit is never below 100,000
clocks. The watchdog message names the pending job with the largest limit
and its four estimates. While the DRAM model is frozen, no limit runs.

3.6 Plusargs
------------

The plusargs of the simulation binary are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Plusarg
     - Effect
   * - ``+test=NAME``
     - Test to run (default ``regs``)
   * - ``+seed=N``
     - Seed of every generator (default 1)
   * - ``+dram_random``
     - Random latency jitter, READY rates and response gaps on every channel
   * - ``+read_latency=N``
     - DRAM read latency
   * - ``+strict_order``, ``+no_reorder``
     - DRAM response order
   * - ``+apb_gap=N``
     - Chance in percent of an idle clock before an APB transfer
   * - ``+images=N``
     - Images of the ``constrained`` test (default 4)
   * - ``+dist_seed=N``
     - Seed of the simulator's global generator, from which ``randomize()``
       picks ``dist`` ranges (default the test seed); a negative value
       leaves the generator unseeded, so every seed gets the same ranges
       in one build, as before this plusarg existed
   * - ``+tile_max=N``, ``+samples_max=N``
     - Largest image side and sample count of the ``constrained`` test
       (defaults 48 and 6,144); ``+tile_max`` also sets the largest tile
       side of the ``random`` test (default 32)
   * - ``+comps_max=N``
     - Largest component count of the ``random`` templates (default 4)
   * - ``+random_style``, ``+random_precincts``, ``+mixed_depths``
     - Random code-block style, random precinct sizes, and a precision and
       signedness per component in the ``random`` templates
   * - ``+clean_msbs``
     - Source containers with zero or sign bits above the precision
   * - ``+r1_full``
     - All sixty-four tile sizes a level in ``r1_sweep``
   * - ``+output_hold=N``
     - Codestream write responses (ID 16) held N more clocks
   * - ``+perf_noise=X``
     - Noise of the performance images (default 256, or the case's own)
   * - ``+perf_pairs_only``
     - Runs only the model on the performance tiles and prints their
       context-decision pairs a sample and passes, without the encoder
   * - ``+max_cycles=N``
     - Test limit in clocks (default 300,000 plus the cycle limit of every
       submitted job)
   * - ``+stall_cycles=N``
     - Smallest cycle limit of a job (default 100,000)
   * - ``+limit_factor=N``
     - Factor of the job cycle limit (default 8)
   * - ``+cpu_limit=N``
     - CPU-time limit in seconds (default 120, 3,600 for the performance
       tests, zero for none)
   * - ``+verbose``
     - Prints every submitted job

4. Tests
========

4.1 Default build
-----------------

The tests of ``dv/top/tests.list`` run in CI and are listed below. Every
test starts from random initial state, resets the encoder and reads
``BUILD`` to learn the coder count, largest block size and level count.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks
   * - ``regs``
     - Reset values, ``ID`` and ``BUILD`` of the default build, unmapped and
       read-only addresses, staging read-back with partial strobes, commands
       while idle, ``STAT_POP`` on an empty queue, performance counters
   * - ``reset_first_cycle``
     - A read of ``ID`` in the first clock after reset, then a ``SUBMIT``
       in the first clock after a second reset, refused for its cleared
       component count
   * - ``reset_mid``
     - Reset while a tile has reads in flight, an access in the first clock
       after it, then two random images
   * - ``refuse``
     - Seven descriptors, each broken by one refusal rule, with the reason
       checked
   * - ``queue_full``
     - Eight tiles held by a frozen DRAM, a ninth ``SUBMIT`` refused with
       ``PSLVERR``, ``WORK_BASE`` and ``SLOT_SIZE`` writes refused while
       busy, staging writes while busy, then every tile checked
   * - ``status_full``
     - Nine tiles with no pop until eight status entries are held, then
       every tile checked
   * - ``abort``
     - ``CTRL.ABORT`` with tiles queued and in flight, ``ABORTED`` results,
       halt, ``ABORT`` ignored while halted, ``FLUSH``, then the tiles again
   * - ``error_response``
     - ``SLVERR`` or ``DECERR`` on a source read, ``AXI_A_READ`` result,
       halt and interrupt causes, ``RESUME``, then the tiles again
   * - ``r1_2x2``
     - The 2x2 tile [[0,1],[0,0]] at one level
   * - ``r1_sweep``
     - Tiles of 1x1 to 8x8 at every level on random origins (five sizes a
       level, always 1x1, 8x8, 1x8 and 8x1), all through the queue at once
   * - ``r2_back_to_back``
     - Four tiles of one three-component RCT image back to back
   * - ``r3_in_order``
     - Strict issue-order DRAM, full-scale 16-bit noise, four tiles back to
       back
   * - ``r4_odd_offsets``
     - Three single-tile images with odd origins and 4x4 code blocks
   * - ``images``
     - Each image kind on a three-component tile
   * - ``output_stall``
     - Port B writes stalled for 4,000 of every 6,000 clocks
   * - ``random``
     - Three random single-tile images with random DRAM timing, all through
       the queue at once
   * - ``multi_tile``
     - One random image of up to nine tiles
   * - ``model_ffmpeg``
     - The model's own codestreams for random images decoded without the
       encoder, to keep the reference honest
   * - ``constrained``
     - Constrained-random images (section 3.2), all tiles through the
       queue at once, random DRAM timing on half the seeds. The CI lines
       run two images of at most 2,048 samples each, with a CPU limit of
       300 s, and ``make regress`` runs four images of up to 6,144
   * - ``corner_subbands``
     - Tiles 1 to 5 samples wide at odd origins with five levels; the test
       fails unless its stimulus holds empty and one-sample-wide high bands
   * - ``corner_carry``
     - A tile found by the model in which a carry turns byte B into a
       stuffed 0xFF during a termination, once with terminate-all and once
       with the default style
   * - ``corner_roi_planes``
     - 16-bit tiles with one guard bit, half all-zero and half extreme
       samples and full-scale noise, ROI on the second half at a shift of
       31, the largest allowed (Mb + s of 47 without levels, 49 with two);
       the test fails unless blocks without a one bit and blocks coding
       every plane both occur
   * - ``roi_bypass``
     - Two 32 x 32 8-bit 5/3 tiles of full-scale noise with two levels and
       16 x 16 blocks, an ROI rectangle of 16 x 12 samples that reaches
       every block, and a shift of the largest Mb (11), with bypass alone
       and with terminate-all (style 0x01 and 0x05). The codestream must
       match the model, some block must code more than ten passes, and
       the decodes of ffmpeg and JJ2000 must both equal the source.
       OpenJPEG's decode is printed
   * - ``corner_tiny_budget``
     - A first-layer budget of 1 to 13 bytes, a second at half the
       lossless size and an open third layer, in three progressions with
       SOP, EPH and tile-part split; the model must report
       ``BUDGET_IMPOSSIBLE``, and the image must still decode exactly
   * - ``corner_output_hold``
     - A 64 x 64 tile, then a 256 x 256 three-component tile. The
       codestream write responses are held from the first tile's first
       codestream write until 5,000 clocks after the large tile's first
       block fetch. In those 5,000 clocks no codestream response may
       return, lane write bursts are counted by ID, and the lanes must go
       on fetching and writing blocks into the last 1,000 clocks
   * - ``corner_output_ready``
     - As ``corner_output_hold`` with ``AWREADY`` and ``WREADY`` of port B
       low instead. No port B write may pass in the hold, block fetches
       must go on into its last 1,000 clocks, and the lanes must write in
       the 5,000 clocks after it
   * - ``narrow_precincts``
     - Eight tiles at odd origins, one for no style flag, each flag alone
       and all six, with precincts one sample wide in component 0 and two
       in component 1, so every code block is one or two coefficients
       across
   * - ``lossy_accuracy``
     - Six 9/7 tiles of 8 to 16 bits, with and without ICT, from 35 to
       4,096 samples, at step exponents from four below to two above the
       band's precision and gain, judged against the double model by the
       0.2 dB rule
   * - ``model_lossy_accuracy``
     - The same tiles coded by the reference model alone and decoded, so
       the rule is checked on the specification's arithmetic without the
       encoder
   * - ``lossy_random``
     - Random 9/7 tiles of every image kind, 8 to 16 bits, one component or
       three under the ICT, steps from two LSBs to a quarter of an LSB at
       the band gain, judged by the 0.2 dB rule. Each tile draws from its
       own generator seeded from the test seed and its index, so
       ``+tiles=40`` (``lossy_random_40``, ``make regress``) runs the eight
       tiles of the CI line first. Each tile's log line gives its
       difference and the indices that differ from the double quantizer
   * - ``cover_jobs``
     - Small jobs for the cover point bins that the constrained CI lines
       miss: ROI shift zero and at the largest Mb, Mb + s of 50 (16-bit
       samples, two guard bits, shift 31), 1-bit signed samples, one
       component with MCT (refused), every progression with and without
       tile-part split (PCRL with split refused), and a budgeted single
       layer. No job has sixteen layers, so a fault of sixteen layers does
       not keep these bins out of the CI figures
   * - ``cover_directed``
     - The sixteen-layer jobs of the cover points: a 24 x 24 tile with
       fifteen budgeted layers and an open sixteenth, then a 20 x 20 tile
       with sixteen layers and no budget
   * - ``model_decoders``
     - The model's codestreams of the three ffmpeg fault classes (ROI with
       and without bypass, CPRL with small precincts, RPCL with an empty
       resolution), decoded by both decoders without the encoder
   * - ``grid_precinct_x``, ``grid_precinct_y``
     - A 4 x 4 noise tile at 0x40007 on the reference grid in x (or in y),
       no levels, 4 x 4 blocks and 16 x 16 precincts, so its two blocks lie
       in precinct 0x4000, whose span in block cells crosses 2^16. Xsiz
       0x4000B, XOsiz 0x40007, XTOsiz 0x40003, XTsiz 16, and the other axis
       4 samples from zero
   * - ``grid_last_x``, ``grid_last_x0``, ``grid_last_y``, ``grid_last_y0``
     - A 4 x 4 noise tile whose last sample lies at 2^32 - 1 in x (or in
       y), with one level (or none), 4 x 4 blocks and 4 x 4 precincts.
       Xsiz 0xFFFFFFFF, XOsiz 0xFFFFFFFB, XTOsiz 0xFFFFFFF7, XTsiz 8
   * - ``grid_column``
     - A 31 x 8 tile of 8 x 8 blocks in column 15 of a sixteen-tile image
       (XOsiz 0xFFFFFE05, XTOsiz 0xFFFFFE00, XTsiz 32, tile from
       0xFFFFFFE0 to 2^32 - 1), first alone with the first-tile and
       last-tile flags and compared with the model only, then the whole
       image, which is decoded
   * - ``grid_hang_rpcl``, ``grid_hang_pcrl``, ``grid_hang_cprl``
     - The tile of ``grid_last_x0`` under RPCL, PCRL and CPRL. The job's
       cycle window is held to 30,000 clocks, about fourteen times the
       tile's 2,100, so a tile whose position walk does not end fails on
       the watchdog
   * - ``grid_random``
     - Five constrained-random images, one per progression, with origins
       spread over the whole grid (section 3.2), small precincts and ROI
       rectangles that may reach 0xFFFF, all through the queue at once
   * - ``grid_model``
     - The model's codestreams of the ``grid_precinct_x`` tile, the
       ``grid_last_y`` tile, the ``grid_column`` image under RPCL and ten
       random far-grid images of ``grid_random``'s kind without budgets,
       decoded without the encoder

The directed ``grid_*`` tests run in a work area of three 4 KB slots at
0x40000000, and every ``grid_*`` test checks that each burst lies in the
region of its client: pixel reads in the sources, codestream writes in the
outputs, and every other burst inside the three slots.

``dv/top/regress.list`` holds the longer runs of ``make regress``: 24 more
``constrained`` seeds, nine more ``grid_random`` seeds, two larger constrained images, the ``random`` and
``model_ffmpeg`` tests with ``+random_style``, ``+random_precincts`` and
``+mixed_depths``, the full ``r1_sweep`` and the full-slot output hold
below. The CPU limit of each constrained line is sized from a measured run
of that line (Hoddesdon-J2K Verification Plan, section 6.4).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks
   * - ``output_hold``
     - A 2 x 2 tiled image with every codestream write response held
       3,000 clocks (``+output_hold``). The tile in the packet stage keeps
       its slot until its last response, so the fourth tile must neither
       write a coefficient nor read a pixel before the first tile's last
       codestream response, and it must take the first tile's slot

4.2 Other builds
----------------

Each folder under ``dv/top`` holds a wrapper module that sets the build
parameters of ``tb_top``, a file list, and its test lists. The builds are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Folder
     - Build
     - Lists
   * - ``top_small``
     - 4 coders, 16x16 blocks, one level
     - ``tests.list``: two ``constrained`` seeds at the CI size,
       ``r4_odd_offsets`` and ``multi_tile``; ``regress.list``: three more seeds and ``r1_sweep``
   * - ``top_mid``
     - 8 coders, 32x32 blocks, three levels
     - ``regress.list``: three ``constrained`` seeds, ``r1_sweep`` and
       ``multi_tile``

4.3 Errors, abort, reset and concurrent requests
------------------------------------------------

The tests of ``hd_tb_tests_err.svh`` run on the default build. Each fault
run submits five single-tile images of 32 x 32 samples, so three tiles are
in flight when the fault lands on the second. A burst is given to a client
by its port, channel and ID and by the DRAM area of the descriptor that it
falls in: the source, the coefficient, code-byte and pass-table regions of
the tile's slot (encoder specification, section 9) and the output. Slots
are taken in turn from the first one written. A tile is taken to be in a
stage from its first burst of that stage: its first pixel read (front),
block fetch or lane write (coding), pass-table read with ID 0 (rate), and
pass-table or code-byte read with ID 1 or codestream write (packet).

Every abort is checked as follows: the entries of the tiles in flight are
written oldest first with the cause's result on the faulting tile (interface
datasheet, section 8.2) and ``ABORTED`` on the others, with no bytes; no
address is presented after the clock following the start of the abort; the
first entry is written with both ports idle and at least eight clocks after
the start; the queue halts with ``BUSY`` set until then; the interrupt
rises; ``WORK_BASE`` is locked while descriptors are queued and ``ABORT`` is
ignored while halted. ``RESUME`` must then finish the queued tiles and
``FLUSH`` must drop them, and a new tile must match the model.

The tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and checks
   * - ``err_axi``
     - An error response on one client (``+client``: ``pixel``,
       ``coef_write``, ``fetch``, ``lane_code``, ``lane_table``, ``rate``,
       ``packet_table``, ``packet_code``, ``output``) of the second tile,
       ``SLVERR`` or ``DECERR`` (``+decerr``), on every beat of the burst or
       on one, then ``RESUME`` or ``FLUSH`` (``+flush``); ``+storm`` answers
       every later response with an error as well
   * - ``err_pair``
     - Error responses on a port A read and a port B write in one clock;
       port A's is reported
   * - ``err_abort``
     - ``CTRL.ABORT`` in the front, coding, rate or packet stage of the
       second tile, or while port B takes no write data and gives no
       response for 3,000 clocks (``+stage=held``), where the halt must wait
   * - ``err_out_full``
     - A capacity of about half the second tile's size: ``OUT_FULL`` with
       ``OUT_CAP`` bytes, equal to the model's first bytes, nothing written
       past them, and the other tiles aborted
   * - ``err_coef_overflow``
     - A 16 x 16 pattern that overflows Mb with one guard bit as the second
       tile: ``COEF_OVERFLOW`` and the other tiles aborted
   * - ``err_area``
     - 4 x 4 blocks of full-scale 16-bit noise at odd origins with
       terminate-all and segmentation symbols, which the code-byte bound
       must hold without ``AREA_OVERFLOW``
   * - ``err_budget``
     - A first-layer budget of 1 to 13 bytes between two ordinary tiles:
       ``OK`` with ``BUDGET_IMPOSSIBLE`` and the model's bytes
   * - ``err_refuse_all``
     - One descriptor for each of the nineteen refusal reasons, each with
       its entry, ``DONE`` and ``ERROR`` raised together, the interrupt, and
       no AXI transaction; then refusals between tiles in flight
   * - ``err_reset``
     - Reset in the front, coding, rate or packet stage, or just after a
       codestream write address (``+stage``); an access in the first clock
       after it, the reset values, no AXI traffic, ``SLOT_SIZE`` and
       ``NO_MAIN`` refusals, then a new tile
   * - ``err_reset_state``
     - A one-clock reset from random initial state, reset during the copy
       of a ``SUBMIT`` and in the access clock of a read, reset while
       halted, and a new job whose first access is in the first clock after
       reset
   * - ``err_race``
     - A request swept from four clocks before to four clocks after the
       clock of a status write (``+row``): ``STAT_POP`` on an empty queue
       and behind an old entry, a ``STAT_INFO`` read, ``SUBMIT`` on a full
       queue, a ``PERF_CTRL`` clear, an ``IRQ_STATUS`` clear and
       ``CTRL.ABORT``

``dv/top/tests.list`` holds the ``DECERR`` run of every client with
``FLUSH``, one ``SLVERR`` run with ``RESUME``, and the shorter abort, reset
and queue tests. The other ``SLVERR`` runs, the rate, packet and held
aborts, ``err_area``, the ``err_race`` rows and runs with random DRAM
timing are in ``dv/top/regress.list``, because each takes 20 s to a few
minutes.

The clock of a status write is taken from the ``DONE`` interrupt. Because
``irq`` follows the registered cause bits one clock later, the first edge
that samples it high is the second edge after the write.
The runs of ``err_race`` repeat the same stimulus from reset with the DRAM
answering in issue order, so each status write falls in the same clock.
The first clock of every reset after the first is checked by
``reset_entry_quiet`` in ``hd_tb_axi_chk``, and the observer of these tests
checks ``pready``, ``pslverr`` and ``irq`` in every clock with ``rst_n``
low.

4.4 Performance
---------------

``dv/top/perf.list`` runs outside CI through ``make perf``. Each test encodes
four 256 x 256 three-component 12-bit tiles (smooth fields with noise 256,
five levels, 100-clock read latency) and clears the counters when the first
tile completes. The tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Case
   * - ``perf_lossless``
     - RCT, 5/3, 64x64 blocks, one layer
   * - ``perf_lossy``
     - ICT, 9/7 with steps of one unit at each band's gain, 64x64 blocks,
       sixteen layers budgeted from 0.95 of the lossless size down by 0.4
       octave a layer
   * - ``perf_cb32``
     - As ``perf_lossy`` with 32x32 blocks
   * - ``perf_cb32_lossless``
     - As ``perf_lossless`` with 32x32 blocks
   * - ``perf_worst_lossless``, ``perf_worst_cb32_lossless``
     - As ``perf_lossless`` and ``perf_cb32_lossless`` with noise 540
   * - ``perf_worst_lossy``, ``perf_worst_cb32``
     - As ``perf_lossy`` and ``perf_cb32`` with noise 960
   * - ``perf_light_lossless``, ``perf_light_lossy``
     - As ``perf_lossless`` and ``perf_lossy`` with three tiles and the
       light noise given by ``+perf_noise`` on their lines, at the low end
       of the target tiles' pair counts
   * - ``perf_small``, ``perf_small_lossy``
     - Sixteen back-to-back 64 x 64 tiles as ``perf_lossless`` and
       ``perf_lossy``
   * - ``perf_big16``
     - One 1,024 x 1,024 one-component tile as ``perf_lossy`` with 16x16
       blocks, run to the end of the tile
   * - ``perf_big64``
     - One 1,024 x 1,024 three-component tile as ``perf_lossy``, run to
       the end of the tile
   * - ``perf_roi``
     - One tile as ``perf_cb32`` with an ROI rectangle over the middle
       half of the tile in each direction and each component's ROI shift
       at its largest Mb, so that its passes exceed the 8,192-entry pass
       cache

Each prints one line of the form below. The tile period is ``PERF_CYCLES``
over the samples of the tiles after the first, and the MQ busy fraction is
``PERF_MQ_ACTIVE`` over ``NUM_CODERS`` times ``PERF_CODING``. A run of one
tile is measured from its start.

.. code-block:: text

   PERF perf_lossy cycles_per_sample=1.052 mq_busy=0.812 pairs_per_sample=10.90 tiles=3 ...

The rate stage of a tile is timed at port B, from its first pass-table read
to its first packet-stage read, and the longest measured tile is judged.
Each line is held to the targets of its tiles, given in the table below.
The rate stage limit is 0.9 of the tile period at one sample a clock (0.9
clocks a sample of the tile), so that the rate stage never sets the period.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Tests
     - Tile period, at most 1.1 cycles a sample
     - MQ busy, at least 75% of block coding
     - Rate stage, at most 0.9 of the period
   * - ``perf_lossless``, ``perf_cb32_lossless``, ``perf_worst_lossless``,
       ``perf_worst_cb32_lossless``, ``perf_light_lossless``
     - Held
     - Held
     - Not held
   * - ``perf_lossy``, ``perf_cb32``, ``perf_worst_lossy``,
       ``perf_worst_cb32``, ``perf_light_lossy``
     - Held
     - Held
     - Held
   * - ``perf_big64``
     - Not held
     - Not held
     - Held
   * - ``perf_small``, ``perf_small_lossy``, ``perf_big16``, ``perf_roi``
     - Not held
     - Not held
     - Not held

A held figure is printed with its target on one line, as a ``PERF_TARGET``
line when it is met and as an ``ERROR`` line when it is missed, for
example:

.. code-block:: text

   PERF_TARGET perf_lossy: tile period 0.827 cycles a sample, target at most 1.100, met
   ERROR perf_lossy: MQ busy 69.3%, target at least 75.0%, missed

A missed target fails the test after every figure is printed. The lines
whose figures are reported only print ``PERF_TARGET <test>: reported
only``. The worst-case tiles must average 11.5 to 12 context-decision pairs
a sample, a light tile less than 10, and a 256 x 256 tile without ROI at
most 12, or the test fails. The noise of the worst-case and light tiles was
chosen with ``+perf_pairs_only`` on seed 1, which gave the pairs a sample
below. The light lines gave 8.24 and 8.63 at noise 36 and 48, and 8.86
and 9.19 at noise 104 and 128.

.. list-table::
   :header-rows: 1

   * - Case
     - Noise
     - Pairs a sample
   * - ``perf_worst_lossless``
     - 540
     - 11.91
   * - ``perf_worst_cb32_lossless``
     - 540
     - 11.86
   * - ``perf_light_lossless``
     - 40
     - 8.39
   * - ``perf_light_lossy``
     - 112
     - 9.00

The 9/7 cases gave 11.78 and 11.70 at noise 900 and 11.98 and 11.88 at
noise 1,000 (64 x 64 and 32 x 32 blocks). Noise 960 lies between, and
its figures are those of the runs. ``perf_roi`` fails when its tile has
8,192 passes or fewer. The PERF line also gives the noise and the passes
of the last tile.

5. Running
==========

The default list runs from the repository root with the project's runner,
and a single test runs from the built binary with the arguments of its line.
The runner ends a run at a wall-clock limit (900 s, 3,600 s in
``make regress`` and 7,200 s in ``make perf``), which for a line with a
``+cpu_limit`` is raised to at least twice that limit plus a minute, so
that the line's own CPU limit, or its watchdog, reports first on a loaded
machine. A binary run by hand needs ``HD_JJ2000_CLASSPATH`` in its
environment, as the Makefile sets it, for the images that JJ2000 judges.

.. code-block:: text

   make test T=top
   build/test/top/obj/sim +verilator+rand+reset+2 +test=constrained +seed=7

A failing test counts as a known failure only when it is listed in
``dv/known_failures.list`` and fails in the listed way. Each line of the
list holds the test name, a regular expression in double quotes (Python
syntax, searched in each line) and the reason. The failure is the listed
one when the run ended by itself (no wall-clock time-out, no build failure
and no signal), its log holds at least one failure line, and every failure
line matches the expression. The failure lines are given in the table
below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Printed by
     - Failure line
   * - Top-level and unit testbenches
     - A line holding ``ERROR`` or ``TEST FAILED``
   * - ``model_ffmpeg`` testbench
     - A line starting ``case N`` and a colon, except the passing line of
       a case and its 97% line, whose text after the colon starts with a
       byte count
   * - Verilator
     - A ``%Error`` or ``%Fatal`` line, from an assertion, ``$error`` or
       ``$fatal``

Two lines only repeat a failure printed before them and are not counted:
the ``Verilog $stop`` line that Verilator adds after an ``$error`` or
``$fatal``, and the ``$fatal`` with which a testbench ends after its
``TEST FAILED`` line. A known failure is printed with every line it
matched. Any other failure of a listed test is a failure, and a listed test
that passes is reported as passing beside its entry.

6. Status
=========

6.1 Earlier runs
----------------

Before the constrained-random environment, the whole default list was run
against the encoder RTL by ``make ci`` on a clean clone, with the default
build. Every test passed except ``error_response_s1``, a listed known issue.
The longest tests were ``r1_sweep`` (86 s), ``images`` (36 s) and
``multi_tile_s1`` (34 s). ``perf_lossless`` measured 0.876 cycles a sample
and 74.1% MQ busy, with 10.87 context-decision pairs a sample.

6.2 Previous version
--------------------

The default build was compiled with the per-job cycle limit, the decoder
plane limits, the seeded ``dist`` ranges and the status matching by
refusal, and the tests below were run once each, one line at a time. The
``top_small`` and ``top_mid`` builds, the performance tests and the rest
of the default list were not run on that version. On the present version
``make ci`` from a clean clone passes every test of the CI lists, with the
bound checkers in the top-level builds, except the three listed ffmpeg
faults. ``constrained_s1``, ``small_constrained_s1`` and
``corner_tiny_budget`` pass there, and the verification plan, section 6.4,
gives the regression runs.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Result
   * - ``regs``
     - Pass
   * - ``corner_roi_planes``
     - Pass, both images checked against the model only (47 and 48 coded
       planes)
   * - ``model_decoders_s1``
     - Pass, ``decoders_3`` (33 coded planes) checked against the model
       only
   * - ``corner_tiny_budget``
     - Fails, no status entry within the job limit of 253,656 clocks
   * - ``output_hold``
     - Fails on the lane-overlap check only; every tile matches the model
       and both decoders
   * - ``constrained_s1`` (CI line)
     - Fails, a budgeted tile differs in its first packet header
   * - ``constrained_s2`` (CI line)
     - Fails, no status entry within the job limit of 445,168 clocks
   * - ``constrained_s3`` (CI line, CPU limit 600 s)
     - Fails on the CPU limit, no status for its first tile
   * - ``random_style_s1``, ``random_style_s3``
     - Pass
   * - ``random_style_s2``
     - Fails, component 1 of the first tile codes more bit-planes
   * - ``model_style_s1``, ``model_style_s2``
     - Pass

No 9/7 component reached the accuracy judgement in these runs. The later
runs of the constrained and random lines are given in the Hoddesdon-J2K
Verification Plan, section 6.4.

The parts that run without the encoder were checked as follows.

* ``hd_tb_recon97.py``: forward and inverse 9/7 lifting invert each other
  to within 1e-6 on signals of 1 to 11 samples at origins 0 to 2, and a
  7 x 9 tile at (3, 5) through three levels with negligible steps comes
  back to within 1e-5. The low band has a DC gain of one and the high band
  a Nyquist gain of one, as the encoder specification's normalization
  requires.
* On the 35 irreversible images of the model self-check (seeds 1 and 2,
  ``+lossy +nobudget``), whose steps are half a unit or finer, ffmpeg's
  reconstruction of the model's codestreams was compared with the double
  model. No component reached the judging threshold, because the double
  model's error stayed below 0.9 LSB squared. Up to 12 bits the
  differences stayed within 2.7 dB. Components of 13 to 16 bits differed
  by up to 14.4 dB (for example ffmpeg 93.3 dB against 106.1 dB on a
  15-bit component, an error of about 0.4 against 0.03 LSB squared), and
  OpenJPEG lies 2.3 dB below ffmpeg on a 14-bit one. The cause is the
  encoder's Q14 constants (Hoddesdon-J2K Verification Plan, section 6.6).
* The OpenJPEG decode of the PGX files and its sign handling were checked
  on the model self-check's codestreams (section 6.3 of the verification
  plan).
