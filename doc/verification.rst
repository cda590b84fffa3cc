=====================================
Hoddesdon-J2K Verification Plan
=====================================

1. Reference Model
==================

The encoder has one transaction-level reference model, the package
``hd_model_pkg`` in ``dv/model``. It is written in SystemVerilog classes from
the interface datasheet and the encoder specification, without reference to
the RTL. A job goes in as the 128 descriptor words and the source images in a
sparse byte memory. The codestream bytes and the status entry (result, flags
and byte count) come out, tile by tile. The main-header state of an image is
carried from its first tile to its last, so a later tile's tile-part header
and its refusal rules follow from the tiles before it.

Where the model and the RTL disagree, the specification decides which one is
fixed. Every expected value of the unit, lane, T2 and top-level testbenches
comes from this model or from ffmpeg, never from the design.

1.1 Classes
-----------

The model is split into the classes below.

.. list-table::
   :header-rows: 1

   * - Class
     - Content
   * - ``hd_model``
     - Descriptor decode, refusal rules in table order, main-header state,
       marker segments, tile-part assembly, status, codestream offset map
   * - ``hd_model_tile``
     - Tile, resolution, band, precinct and block geometry, DC level shift,
       RCT and ICT, 5/3 and 9/7 lifting, quantization, ROI mask, slot layout,
       layer allocation, progression orders, packet headers and bodies
   * - ``hd_model_coder``
     - Bit-plane passes, contexts, run mode, sign coding, style flags,
       pass lengths, pass distortion, convex hull
   * - ``hd_model_mq``
     - MQ coder with FLUSH and predictable termination, raw segments of
       bypass passes
   * - ``hd_model_block``
     - One code block: parameters, coefficient words, code bytes, pass
       lengths, S_p and q per pass, hull slopes, pass table bytes, symbols
   * - ``hd_model_tagtree``, ``hd_model_bitwriter``
     - Tag trees and packet header bits with stuffing
   * - ``hd_model_tables``
     - MQ states and the TS, TR, LT and band weight tables, computed from
       their formulas at start-up

1.2 Entry points for testbenches
--------------------------------

Testbenches read intermediate results through the members and methods
below, so a unit test and the top-level scoreboard check against the same
computation.

.. list-table::
   :header-rows: 1

   * - Result
     - Access
   * - Status and codestream of a job
     - ``run_job(desc)``, then ``result``, ``flags``, ``byte_count``, ``out``
   * - Subbands after the transform
     - ``tile.bands[c][k].data``, in QCD band order, 8 fraction bits for 9/7
   * - Quantized words of block k
     - ``tile.blocks[k].words``, or ``slot_words()`` at the slot's row stride
   * - Lane result of one dispatched block
     - ``code_lane_block(hd_blk_t, words)``: symbols as (op, cx, d, term,
       reset, raw_next), code bytes, pass lengths and terminations, S_p and
       q per pass, hull points and slopes, ``pass_table()`` bytes
   * - Code bytes of a symbol stream
     - ``coder.replay(syms, style, bytes)``, the MQ and raw half of a lane
   * - MQ coder result of a symbol stream
     - ``coder.code_stream(block, syms)``, with the block's ``code_area`` and
       style set: code bytes, kept pass count, pass lengths and segment
       ends, and the area stop as ``hd_mq`` makes it
   * - Hull of given passes
     - ``coder.rate_points(block)``, with the block's S_p, q, lengths,
       segment ends and log weight set: cumulative distortion, hull points
       and slopes, then ``pass_table()``
   * - Output of one tile from its packet bytes
     - ``frame_tile(desc, parts)``: main header, tile-part headers and EOC
       around the given bytes of each tile-part, with the main-header state
       carried as in ``run_job``, and the status flags
   * - Slot layout
     - ``tile.coef_entry``, ``code_entry``, ``table_entry``, ``slot_bytes``
   * - Packets
     - ``tile.packets[i]``: position, header bytes (with SOP and EPH), body
       bytes and the block behind every body span, and
       ``tile.bytes_through(l)`` for the exact bytes through layer l
   * - Layer points
     - ``tile.blocks[k].layer_end[l]`` (passes) and ``contribution_end(l)``
       (bytes), ``tile.thresholds[l]``
   * - Marker segments
     - ``marker_siz``, ``marker_cod``, ``marker_coc``, ``marker_qcd``,
       ``marker_qcc``, ``marker_rgn``, ``marker_sot``
   * - Place of a codestream offset
     - ``where(offset)`` names the marker, packet header or code block and
       the byte within it

The symbol stream numbers contexts 0 to 8 for zero coding, 9 to 13 for sign
coding, 14 to 16 for refinement, 17 for run length and 18 for the uniform
context.

1.3 Scope
---------

The state of each feature in the model is listed below. "ffmpeg exact" means
the feature runs in the random self-check and every decoded sample matched
its source. "ffmpeg bound" means the decoded samples stayed within the error
bound of section 2.1.

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - Geometry, odd image and tile offsets, block numbering
     - ffmpeg exact
   * - Tiles anywhere on the 32-bit reference grid, up to a last sample at
       2^32 - 1
     - OpenJPEG exact, on the grid twin past its INT_MAX limit, and
       ffmpeg exact where the image or its twin passes its picture-size
       check, outside its faults of section 6.3 (Hoddesdon-J2K Top-Level
       Testbench, section 3.3)
   * - DC level shift, RCT, reversible 5/3, 1 to 16 bits, signed data
     - ffmpeg exact
   * - Block coding, run mode, MQ FLUSH, pass-length rule
     - ffmpeg exact
   * - Every style flag and their combinations, including bypass
     - ffmpeg exact
   * - Precincts and all five progressions, any tile origin
     - ffmpeg exact, except where the two ffmpeg faults of section 6.3
       apply
   * - SOP, EPH, tile-parts with the split rule, several tiles per image
     - ffmpeg exact
   * - Budgeted layers, bisection and both fill steps
     - ffmpeg exact when the last layer takes every pass
   * - ICT, 9/7 and its quantizer, expounded QCD and QCC
     - ffmpeg bound
   * - Refusal rules and their order
     - Checked by ``model_refusal``
   * - Lane entry point and symbol stream
     - Checked against the tile's own blocks by replaying the symbols
   * - Distortion, LOG2Q8, band weights, convex hull, pass tables
     - Checked through the layer allocation above, and in agreement with
       ``hd_rdhull`` in every ``dv/unit/rdhull`` test (section 6.5)
   * - ROI max shift
     - OpenJPEG exact without bypass, JJ2000 exact with bypass (case 17 of
       ``model_ffmpeg_roi_s1``) except under predictable termination;
       ffmpeg disagrees (section 6.3)
   * - ``COEF_OVERFLOW``, ``OUT_FULL``, area overflow
     - Checked by one directed case each in ``model_refusal``
   * - Raw padding, raw pass lengths, area stop
     - Agree with the lane in every ``lane_tb`` test (section 6.1), and
       one raw pass length differs in a run outside the list (section 6.2)

1.4 Readings of the specification
----------------------------------

Where the encoder specification leaves a detail open, the model takes the
reading below. The RTL must take the same one, or the specification must be
changed first.

.. list-table::
   :header-rows: 1

   * - Subject
     - Reading in the model
   * - Bypass segments
     - The MQ segment ends after each cleanup pass from pass 9 on and the
       raw segment after each raw refinement pass.
   * - Area stop
     - The block keeps the passes before the first pass that does not fit.
       A later pass that ends a segment is not kept, even where its
       terminated length would fit.
   * - Predictable termination
     - The byte left in B after the D.4.2 procedure is not part of the
       segment.
   * - N_p in a later segment
     - Bytes of earlier segments are counted, so N_p never falls below the
       segment's start.
   * - Split pass in a later layer
     - A layer that adds no pass to a block keeps the byte end of the
       layer before it. The rest of a split pass is sent with the next
       layer that adds a pass, in the same codeword segment.
   * - Fill step 2 count
     - The count is the exact largest one. Header bit stuffing makes the
       total uneven in the count, so the model bisects on the total
       without stuffing and then steps down until the exact total fits.
       A next pass with no bytes of its own is not added.
   * - WL97
     - round(256 log2 w) of the squared norm of the 9/7 synthesis basis
       under the normalization of section 3.2, found by running the inverse
       lifting on an impulse.
   * - ``NODES``
     - The inclusion-tree nodes of every precinct band of the tile, summed.
   * - Slot layout
     - xcb_max and ycb_max are the descriptor's exponents, before precinct
       clipping.
   * - Main-header state
     - Taken when a first tile passes the refusal rules, and cleared when a
       last tile that passed them ends, whatever its result.
   * - ``COEF_OVERFLOW``
     - No bytes are written, and ``STAT_BYTES`` is zero.
   * - ``OUT_FULL``
     - The first ``OUT_CAP`` bytes are written, and ``STAT_BYTES`` equals
       ``OUT_CAP``.
   * - Progression codes 5 to 7
     - Not refused. Packets and tile-parts follow CPRL, and COD carries the
       code as given.

2. Testbenches
==============

The testbenches that use the model are listed below.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Stimulus
     - Check
   * - Top level (``dv/tb``, ``dv/top``)
     - Constrained-random images and directed corner cases as descriptors
       over APB, sources in an AXI memory model, random stalls, held
       responses and response orders, on three builds
     - Codestream bytes and status against ``run_job``, layer budgets and
       the 97% fill, the 0xFF rule of packet data, reversible images
       decoded by ffmpeg and OpenJPEG, the encoder's 9/7 indices against
       the double-precision model of ``hd_tb_recon97.py``
   * - Bit-plane coder (``dv/unit/bpc``)
     - One block through its dispatch record and block buffer, on three
       builds
     - Symbol stream, every distortion report and the zero bit-planes
       against ``code_lane_block``
   * - MQ coder (``dv/unit/mq``)
     - Synthetic symbol streams with skewed contexts, raw passes and small
       code areas
     - Code bytes, overflow flag and every length record against
       ``coder.code_stream``
   * - Distortion and hull (``dv/unit/rdhull``)
     - Synthetic distortion reports and length records, stopped blocks
     - Every pass table line and the block totals against
       ``coder.rate_points`` and ``pass_table()``
   * - Lane smoke test (``dv/unit/lane``)
     - Blocks through the ports of ``hd_lane``, started while the one
       before finishes, flush and reset
     - Symbols into ``hd_mq``, completion record, code bytes and pass table
       against ``code_lane_block``
   * - Assembled lane (``dv/unit/lane_tb``)
     - Blocks through the ports of ``hd_lane``, random AXI stalls, flush
       and reset
     - Completion record, code bytes and pass table against
       ``code_lane_block``
   * - T2 (``dv/unit/t2``)
     - Synthetic pass tables and code bytes of a tile in a memory model,
       seeded by ``+seed``
     - Thresholds, dry-run tile-part sizes, packet headers and bodies,
       budgets and the 97% rule against the reference model
   * - Codestream writer (``dv/unit/cs``)
     - Random descriptors and tile-part bytes, later tiles with other coding
       values, resets in mid-tile
     - Every output byte, the byte count and the status flags against
       ``frame_tile``
   * - Other units (``dv/unit/*``)
     - The unit's own streams with random backpressure
     - Band coefficients, block words and refusals against the model's
       members
   * - Model self-check (``dv/unit/model_ffmpeg``)
     - Random images, geometry and styles
     - ffmpeg decode of every model codestream, bit for bit

No unit testbench holds a model of its own. A testbench that drives a unit
with streams that no tile produces, such as the synthetic symbol streams of
``dv/unit/mq`` or the random marker fields of ``dv/unit/cs``, reaches the
same computation through the entry points of section 1.2. The MQ testbench
keeps an ``hd_model_mq`` of its own only to follow the context states from
which its skewed modes draw the next decision.

2.1 Model self-check
--------------------

``tb_model_ffmpeg`` generates each case from ``+seed`` and the case number,
so ``+only=N`` repeats one case alone. Images are smooth fields with noise,
edges, all-zero, full-scale noise or single bright pixels, on 1 to 4
components of 1 to 16 bits, signed or unsigned. Geometry is random (image
and tile offsets odd and even, several tiles, levels 0 to 5, code blocks 4x4
to 64x64, precincts 1 to 64 samples or unbounded, RCT on and off), as are the
progression, layers, budgets, SOP, EPH and tile-part split. The model runs
every tile of the image, the tiles' outputs are joined into one codestream
under ``+out`` (default ``build/model_ffmpeg``), and ffmpeg decodes it to raw
samples.

ffmpeg chooses its own output format, so the test requests the same one and
no conversion takes place. The formats and the sample alignment it applies
are listed below.

.. list-table::
   :header-rows: 1

   * - Components
     - Precision up to 8
     - Precision 9 to 16
     - Alignment
   * - 1
     - ``gray``
     - ``gray16le``
     - Left-aligned in the container
   * - 2
     - ``ya8``
     - ``ya16le``
     - Left-aligned at 8 bits, aligned to the largest precision at 16 bits
   * - 3
     - ``rgb24``
     - ``rgb48le``
     - Left-aligned in the container
   * - 4
     - ``rgba``
     - ``rgba64le``
     - Left-aligned in the container

Signed samples come back offset by 2^(B-1), so the expected value is the
source with its sign bit inverted.

With ``+lossy`` three components in four are irreversible, with step
exponents of B + 1 for LL, B + 2 for HL and LH and B + 3 for HH and random
mantissas. A reversible component must still match exactly. The irreversible
ones must stay within an RMS error of 1.5 LSB, which any fault in the
transform, the quantizer or the markers exceeds by far.

Every tile of every case is also checked in five more ways. Every seventh
block is coded again through ``code_lane_block``, and its symbol stream is
replayed through a separate MQ coder, and both must give the tile's code
bytes, pass lengths and slopes. Every code byte of every block must have been
sent in some packet. Every precinct of every resolution must have exactly one
packet per layer, whatever the progression. The status must show
``MAIN_HEADER`` on the first tile only, ``EOC`` on the last only, no
``AREA_OVERFLOW``, and the byte count of the output. A budgeted layer must not
exceed its budget unless ``BUDGET_IMPOSSIBLE`` is set, and a layer below 97 %
of its budget, where the lossless size is larger, is counted and printed
together with the lowest fill of the test. A contribution that ends inside a
pass must end in a pass that ends no codeword segment and on a byte other
than 0xFF, and such contributions are counted.

2.2 Top-level scoreboard rules
------------------------------

Every codestream must match the model byte for byte, whatever its budgets.
The two rules below decide what else is expected of a budgeted tile. Both
take their figures from the model, which computes them as the encoder
specification defines them.

A tile sends every pass when, in its last layer, every code block has sent
all of its passes and all of its code bytes (``every_pass_sent()`` of the
model's tile). Only such a tile can decode to its source, so the requirement
of a bit-exact reversible decode applies to it alone. The decoders are held
to the following rules for each kind of tile.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Tile
     - Decoder check
   * - Reversible, sends every pass
     - ffmpeg and OpenJPEG both match the source bit for bit, with the
       waivers of the Hoddesdon-J2K Top-Level Testbench, section 3.3
   * - Reversible, leaves passes out (a truncating budget, or
       ``BUDGET_IMPOSSIBLE``)
     - Both decoders must read the whole image without error. Its samples
       are not compared with the source, with each other or with a PSNR
       floor, because neither the requirements nor the specification give
       a figure for them
   * - Irreversible, sends every pass
     - Reconstruction of the encoder's indices within 0.2 dB PSNR of the
       double-precision model, as judged by ``hd_tb_recon97.py``, and
       the decoders' figure printed
   * - Irreversible, leaves passes out
     - Not judged, because the double model codes every pass

In an image that mixes both kinds, the other tiles are still compared
sample by sample, and the 9/7 accuracy is taken over their samples only.

A budgeted layer whose lossless size exceeds its budget must reach 97% of
it, unless ``BUDGET_IMPOSSIBLE`` is set. Below that, the layer passes only
in one of the cases of the fill table of the encoder specification, which
the model recomputes after the fill steps of the layer. The tests are made
in the order 1, 7, 5, 6, and then 2, 3 or 4, as follows.

.. list-table::
   :header-rows: 1
   :widths: 8 27 65

   * - Row
     - Case
     - Test on the model's data
   * - 1
     - A later budget leaves too little room
     - The effective budget B'_l is below 97% of the layer's budget
   * - 2
     - Header bits of one more contribution
     - Every block with a pass left is given its smallest step alone, one
       byte of its next pass (the first byte count that does not end on
       0xFF), and the exact total then exceeds B'_l for every block
   * - 3
     - Terminated passes before the last layer
     - As above, where the smallest step of at least one block is the whole
       next pass, because that pass ends a codeword segment in a block with
       terminate-all or bypass
   * - 4
     - Sixteen whole-pass trials
     - Some block's smallest step fits, fill step 2 found no cut block, and
       its walk made all sixteen trials
   * - 5
     - Cut count inside the rest of an earlier cut pass
     - A count of fill step 2 would end inside the rest of a pass that an
       earlier layer cut
   * - 6
     - The cut block's own header growth
     - The count of the cut block fell to zero or below
   * - 7
     - The cut count of step 2
     - Fill step 2 made a trial at a cut count (trials 2 to 4)

A layer below 97% is reported as a fault, with its numbers, when a block's
smallest step still fits and no row holds, or when a block is held back
only by its last pass in a layer before the last. The second is the case of
section 6.1, which the fill table does not list. The run's summary counts
the excused layers and gives the lowest fill among them. The fill tests of
section 3.3 hold the 97% rule of the requirements itself.

3. Test List
============

The tests of the model self-check are listed below. Each runs in under 50 s
on one core, and each writes its codestreams to its own folder under
``build/model_ffmpeg``.

.. list-table::
   :header-rows: 1

   * - Test
     - Plusargs
     - Feature
   * - ``model_ffmpeg_s1`` .. ``s4``
     - ``+seed=1..4 +cases=25``
     - Every feature marked ffmpeg exact in section 1.3
   * - ``model_ffmpeg_bypass_s5``
     - ``+style=1``
     - Bypass on every component, with budgets and fill steps
   * - ``model_ffmpeg_bypass_pterm_s6``
     - ``+style=17``
     - Bypass with predictable termination, so every raw segment ends in
       its padded byte
   * - ``model_ffmpeg_lossy_s1``, ``s2``
     - ``+lossy``
     - ICT, 9/7, irreversible quantizer, mixed transforms
   * - ``model_ffmpeg_vary_s1``, ``model_ffmpeg_vary_lossy_s2``
     - ``+vary``
     - Later tiles with other levels, code blocks, styles, guard bits,
       precincts, steps, progression, layers, SOP and EPH than the first,
       so their tile-part headers carry COD, COC, QCD and QCC
   * - ``model_ffmpeg_target``
     - ``+target``
     - 256 x 256 three-component 12-bit tile, RCT, five levels, 64x64
       blocks, model run time
   * - ``model_refusal``
     - ``+refusal +cases=0``
     - One descriptor per refusal rule, reason and order, SIZ change of a
       later tile, second tile without main header, ``COEF_OVERFLOW`` from
       a pattern that meets the 5/3 low-pass taps with one guard bit,
       ``OUT_FULL``, a block coded into half its own length
   * - ``model_ffmpeg_r10_rpcl``, ``_pcrl``, ``_cprl``
     - ``+r10``
     - The design review's R10 case: ty0 = 100, two levels, precincts of 64
       samples on the reference grid at every resolution, up to four
       components
   * - ``model_ffmpeg_pcrl_unaligned``
     - ``+unaligned +prog=3 +comps=1``
     - PCRL from unaligned origins, the control for the CPRL test
   * - ``model_ffmpeg_cprl_unaligned``
     - ``+unaligned +prog=4 +comps=1``
     - CPRL from unaligned origins
   * - ``model_ffmpeg_rpcl_empty_res``
     - ``+prog=2 +only=1``
     - RPCL on a two-row tile whose lower resolutions are empty
   * - ``model_ffmpeg_roi_s1``
     - ``+roi``
     - ROI rectangles and max shift

A single case is repeated with ``+only=N``. The plusargs ``+prog``,
``+style``, ``+levels``, ``+comps``, ``+sop``, ``+eph``, ``+tp`` and ``+mct``
force one choice on every case, ``+pp`` sets every precinct exponent,
``+vary`` changes the coding values of every
later tile, ``+nobudget`` clears the budgets,
``+aligned`` moves every origin to zero and ``+dump`` lists the packets.
Random CPRL cases keep their tile origins on a 32-sample grid, because of
the ffmpeg fault of section 6.3, and ``+unaligned`` lifts that rule.

3.1 CI and Regression Lists
---------------------------

``make ci`` runs the ``tests.list`` of every test folder on coverage builds,
and ``make regress`` runs the ``regress.list`` of every folder. A test taken
out of the CI list keeps its name and plusargs in ``make regress``. The
top-level tests are listed below with the list that holds them and, for a
test that runs only in regression, the CI test that covers its case. The
unit lists all run in CI. Tests marked (KF) are in
``dv/known_failures.list``, and each counts as a known failure only when
every failure line of its log matches the expression of its entry
(Hoddesdon-J2K Top-Level Testbench, section 5).

.. list-table::
   :header-rows: 1

   * - Tests
     - Build
     - List
     - Case covered in CI by
   * - ``regs``, ``reset_first_cycle``, ``reset_mid_s1``, ``refuse``,
       ``queue_full``, ``status_full``, ``abort_s1``, ``error_response_s1``
     - 16 coders
     - CI
     -
   * - ``r1_2x2``, ``r1_sweep``, ``r2_back_to_back``, ``r3_in_order``,
       ``r4_odd_offsets_s2``, ``images``, ``output_stall``
     - 16 coders
     - CI
     -
   * - ``random_s2``, ``random_s4``, ``multi_tile_s2``, ``model_ffmpeg_s2``,
       ``model_decoders_s1``, ``constrained_s1``
     - 16 coders
     - CI
     -
   * - ``corner_subbands``, ``corner_carry``, ``corner_roi_planes``,
       ``roi_bypass``, ``corner_tiny_budget``, ``corner_output_hold``,
       ``corner_output_ready``
     - 16 coders
     - CI
     -
   * - ``narrow_precincts``, ``cover_jobs``, ``cover_directed``,
       ``lossy_accuracy``, ``model_lossy_accuracy``, ``lossy_random``
     - 16 coders
     - CI
     -
   * - ``err_axi_<client>_dec`` for each of the nine AXI clients,
       ``err_axi_pair``, ``err_abort_front``, ``err_abort_coding``,
       ``err_out_full``, ``err_coef_overflow``, ``err_budget``,
       ``err_area``, ``err_refuse_all``, ``err_reset_<stage>`` for each of
       the five stages, ``err_reset_state``, ``err_queue``
     - 16 coders
     - CI
     -
   * - ``validate_fields``, ``irq_clock``, ``rate_read_bound``,
       ``rate_load_short``, ``rate_bound_sweep_l2``,
       ``rate_bound_sweep_l24``, ``rate_bound_sweep_l100``,
       ``rate_front_load``
     - 16 coders
     - CI
     -
   * - ``grid_precinct_x``, ``grid_precinct_y``, ``grid_last_x``,
       ``grid_last_x0``, ``grid_last_y``, ``grid_last_y0``, ``grid_column``,
       ``grid_hang_rpcl``, ``grid_hang_pcrl``, ``grid_hang_cprl``,
       ``grid_random_s2``, ``grid_model``
     - 16 coders
     - CI
     -
   * - ``small_constrained_s1``, ``small_r4_odd_offsets``,
       ``small_multi_tile``
     - 4 coders
     - CI
     -
   * - ``fill_one_layer_11x5`` (KF), ``fill_one_layer_8x8`` (KF),
       ``fill_one_layer_11x24`` (KF), ``fill_sweep_s1``
     - 16 coders
     - CI
     -
   * - ``r4_odd_offsets_s1``
     - 16 coders
     - Regression
     - ``small_r4_odd_offsets`` (same seed and DRAM timing),
       ``r4_odd_offsets_s2``
   * - ``random_s1``, ``random_s3``
     - 16 coders
     - Regression
     - ``random_s2``, ``random_s4``
   * - ``multi_tile_s1``
     - 16 coders
     - Regression
     - ``multi_tile_s2``, ``small_multi_tile``
   * - ``model_ffmpeg_s1``
     - 16 coders
     - Regression
     - ``model_ffmpeg_s2``
   * - ``err_axi_fetch``
     - 16 coders
     - Regression
     - ``err_axi_fetch_dec`` (fetch client), ``error_response_s1`` (error
       response and RESUME)
   * - ``constrained_s2``, ``constrained_s3`` (KF)
     - 16 coders
     - Regression
     - ``constrained_s1``
   * - ``output_hold``
     - 16 coders
     - Regression
     - ``corner_output_hold`` (codestream responses held while the lanes
       code); the full-slot rule is checked in regression only
   * - ``small_constrained_s2`` (KF)
     - 4 coders
     - Regression
     - ``small_constrained_s1``
   * - ``constrained_s4`` .. ``s27``, ``constrained_big_s1``, ``s2``,
       ``random_style_s1`` .. ``s3``, ``model_style_s1``, ``s2``,
       ``model_decoders_s2``, ``r1_full``, ``output_hold_s2``
     - 16 coders
     - Regression
     - Longer seed lists of the CI tests above
   * - ``err_axi_<client>`` for eight clients, ``err_axi_<client>_rand``,
       ``err_axi_pair_dec``, ``err_abort_rate``, ``err_abort_packet``,
       ``err_abort_held``, ``err_abort_<stage>_rand``,
       ``err_reset_<stage>_rand``, ``err_race_*``
     - 16 coders
     - Regression
     - Other clients, stages and DRAM timings of the CI error tests
   * - ``fill_sweep_s1_400``, ``fill_sweep_s2_400``
     - 16 coders
     - Regression
     - ``fill_sweep_s1``, whose 40 tiles are the first of
       ``fill_sweep_s1_400``
   * - ``grid_random_s1``, ``grid_random_s3`` .. ``s10``
     - 16 coders
     - Regression
     - ``grid_random_s2``
   * - ``rate_bound_sweep_l1`` .. ``l80``, ``rate_bound_sweep_l1_s2``,
       ``l2_s1`` .. ``l2_s3``, ``l24_s2``, ``l24_s3``, ``l100_s2``,
       ``l100_s3``
     - 16 coders
     - Regression
     - ``rate_bound_sweep_l2``, ``rate_bound_sweep_l24``,
       ``rate_bound_sweep_l100``
   * - ``rate_front_load_every``
     - 16 coders
     - Regression
     - ``rate_front_load``, at one offset of the descriptor's commit
   * - ``small_constrained_s3`` .. ``s5``, ``small_r1_sweep``
     - 4 coders
     - Regression
     -
   * - ``mid_constrained_s1`` .. ``s3``, ``mid_r1_sweep``, ``mid_multi_tile``
     - 8 coders
     - Regression
     -
   * - The sixteen ``smoke_*`` cases
     - 16 coders, own testbench
     - Regression
     - The table below

The top-level builds include the bound checkers of ``rtl/hd_chk.f``. The
testbench asserts ``rst_n`` from time zero, because the checkers are held
off only by reset and would otherwise see the random power-up state of the
first clock edge.

The smoke testbench (``dv/unit/smoke``) is a second build of the whole
encoder with an AXI slave of its own, and it left CI with its list. Each of
its cases is covered by the CI tests below, which run the same features
through the top-level testbench and the reference model.

.. list-table::
   :header-rows: 1

   * - Smoke case
     - Feature
     - CI test
   * - ``smoke_gray8``
     - One 8-bit component, one level, 4x4 blocks
     - ``r1_2x2``
   * - ``smoke_gray16_l2``
     - One component, two levels
     - ``r4_odd_offsets_s2``, ``random_s4``
   * - ``smoke_rct16``
     - Three components with RCT
     - ``images``, ``output_stall``
   * - ``smoke_gray12_l3``
     - 12-bit samples, three levels, 8x8 blocks
     - ``r3_in_order``, ``random_s4``, the single-tile jobs of the
       ``err_*`` tests
   * - ``smoke_odd_origin``
     - Image origin at (3, 5)
     - ``r4_odd_offsets_s2``, ``random_s2``
   * - ``smoke_one_sample``
     - A 1x1 image
     - ``r1_sweep``
   * - ``smoke_signed16``
     - 16-bit signed samples
     - ``corner_subbands``
   * - ``smoke_rct12_l5``
     - Three components with RCT, five levels, 32x32 blocks
     - ``random_s2``, ``reset_mid_s1``
   * - ``smoke_four_comps``
     - Four components, MCT on the first three
     - ``random_s2``
   * - ``smoke_style_all``
     - Every code-block style flag
     - ``err_area`` (style 0x3F)
   * - ``smoke_bypass``
     - Bypass
     - ``err_area`` (styles 0x25 and 0x3F)
   * - ``smoke_tiles_2x2``
     - Several tiles of one image
     - ``multi_tile_s2``, ``random_s2``
   * - ``smoke_tiles_rct``
     - Several tiles with RCT
     - ``multi_tile_s2``
   * - ``smoke_stall_rct16``, ``smoke_stall_tiles_2x2``
     - Random AXI stalls
     - ``r2_back_to_back``, ``r4_odd_offsets_s2``
   * - ``smoke_block64``
     - 64x64 blocks
     - ``random_s4``, ``model_ffmpeg_s2``

3.2 Validation, interrupt and rate-stage clocks
-----------------------------------------------

The tests of ``hd_tb_tests_ctrl.svh`` time the encoder at its pins, sampled
on the clock edges. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks
   * - ``validate_fields``
     - Descriptors with 0, 5, 6 and 7 components, and at least one for every
       other rule of the refusal table of the encoder specification, section
       13: precision 0, 17 and 31, levels from LEVELS_MAX + 1 to 7,
       code-block exponents 0, 1, CB_MAX_LOG2 + 1 and 15, no guard bit, four
       geometry faults, a tile wider than 1,024, MCT on one component and on
       unequal precisions, zero precinct exponents at the first and the top
       resolution, too many blocks and nodes, both plane limits, both shift
       limits, a small slot, PCRL with tile-part split, a SIZ change, a tile
       without main header, three layer faults and a step exponent above
       B + 16. Three more break two rules each. Every descriptor must get
       its ``REFUSED`` entry with the reason of the first broken rule,
       ``DONE`` and ``ERROR``, and no AXI transaction, within its bound.
       Then refusals of the component and level counts are queued between
       two legal tiles, and a legal three-component tile is run last
   * - ``irq_clock``
     - A descriptor without components with ``IRQ_ENABLE`` set to ``DONE``,
       six times from reset. ``irq`` must rise one clock after the clock in
       which ``IRQ_STATUS.DONE`` is set, which must be the clock of the
       entry. It must fall one clock after the access clock of an
       ``IRQ_STATUS`` clear, and in another run of an ``IRQ_ENABLE`` write
       of zero, and rise one clock after the write that enables the pending
       cause again
   * - ``rate_read_bound``
     - One 32 x 32 tile of one 16-bit unsigned component (5/3, no levels,
       4 x 4 blocks, guard 3, ROI shift 19 over the upper half, full-scale
       noise, one layer without a budget), with port B answering every read
       100 clocks after its address with one beat a clock. The clocks from
       the tile's first port B read with ID 0 to its first read with ID 1
       must not exceed C + 131 of the encoder specification, section 10.6,
       where the test computes C from the model's pass counts and precincts
       with L = 100 and prints it with its terms
   * - ``rate_load_short``
     - One 1 x 8 tile of four 8-bit unsigned components (5/3, five levels,
       4 x 4 blocks, guard 2, one layer without a budget), each column
       alternating 0 and 255 down the rows, on an encoder out of reset, with
       port B answering every read 2 clocks after its address. The model's
       tile must have 16 blocks and 88 passes, and the port B interval is
       held to C + 131 as in ``rate_read_bound``
   * - ``rate_bound_sweep_l2``, ``rate_bound_sweep_l24``,
       ``rate_bound_sweep_l100``
     - Eight random small tiles a test, one at a time (one to four
       components, 0 to 5 levels, small blocks and tiles, any progression
       and style, layers without budgets), with port B answering every read
       2, 24 or 100 clocks after its address. Each tile's port B interval is
       held to C + 131, and every tile reports its interval
   * - ``rate_front_load``
     - A tile whose next descriptor is committed so that the loader is
       reading it as the rate stage ends, at L = 2. The port B interval is
       held to C + 261, and the delay of the packet stage's first read is
       printed

The specification gives no validation time, so ``validate_fields`` uses
bounds of its own, counted from the access clock of the ``SUBMIT`` to the
setup clock of the first ``STAT_INFO`` read that sees the entry. A field rule
(``COMPONENTS`` to ``PRECINCT``) is decided from the descriptor and its tile
bounds alone, so its entry must come within 2,000 clocks, which holds the
descriptor load but no walk over the bands. The other rules can need the
band walk and node count of a tile of up to BLOCKS_MAX blocks and get 30,000
clocks. Two field faults are placed on the tiles of the ``BLOCKS`` and
``NODES`` cases, so that an entry which waits for those steps is found. A
descriptor that gets no entry within its bound is reported, the encoder is
reset, and the next case goes on. The rule that xcb + ycb be at most 12
cannot be broken in a build with CB_MAX_LOG2 of 6 or less, so its case runs
only in a larger build.

An entry written in clock E is seen by a read whose setup clock comes after
E. Back-to-back reads are two clocks apart, so ``irq_clock`` reads
``IRQ_STATUS`` in two runs and ``STATE`` in two more, one run of each with
the reads one clock later, which leaves one clock for each. The runs repeat
the same stimulus from reset, and the test fails when they disagree. The
clearing writes come in the last two runs.

The interval of ``rate_read_bound`` ends at the packet stage's first read,
so it also holds the hand-over to the packet stage and is never shorter than
the rate stage itself. The memory model must answer the first pass-table
read exactly 100 clocks after its address and no read sooner.

3.3 Fill tests
--------------

The fill tests hold budgeted layers to the 97% rule of the requirements and
measure how often each case of the fill table of the encoder specification
(section 10.1) leaves a layer below it. They run in the top-level testbench
(``hd_tb_tests_fill.svh``).

``fill_one_layer`` codes one tile of two components and one layer, so every
pass can be cut. ``+shape`` fixes the tile size, the ROI shift and style of
each component, the budget and the lossless size, and ``+index`` draws the
other values: precision, signedness, transform and steps, levels, code
blocks, guard bits (set so that the shift is the component's largest Mb),
precincts, progression, SOP, EPH, tile-part split, origin, ROI rectangles
and image. A tile whose lossless size differs from the shape's is an error.
The tile then goes through the encoder and is checked against the model as
in every top-level test. Each layer above its budget prints a ``FILL`` line
with its bytes, budget, percentage and the row of the fill table that holds
for it, and a layer below 97% is an error whatever its row. With
``+search=N`` the model alone lists the indices from ``+index`` on whose tile
has the shape's lossless size, with its fill and row, and no tile goes
through the encoder. The CI lines use the shapes and indices below. Each
budget lies far above the tile's empty total, and no component has bypass
or terminate-all.

.. list-table::
   :header-rows: 1

   * - Test
     - Shape, index
     - Tile
     - ROI shifts
     - Styles
     - Budget
     - Lossless
   * - ``fill_one_layer_11x5``
     - 0, 200633
     - 11 x 5, 5-bit 9/7
     - 11, 14
     - 0x00, 0x2A
     - 90
     - 156
   * - ``fill_one_layer_8x8``
     - 1, 7628
     - 8 x 8, 12 and 15-bit 5/3
     - 14, 21
     - 0x1A, 0x2A
     - 422
     - 443
   * - ``fill_one_layer_11x24``
     - 2, 400
     - 11 x 24, 14-bit 9/7
     - None
     - 0x0A, 0x00
     - 68
     - 82

``fill_sweep`` draws ``+tiles`` tiles (40 unless given) from ``+first`` on.
Tile i draws from its own generator, seeded from the test seed and i, so
``+first=i +tiles=1`` repeats one tile of a longer run. A tile has one or two
components of 1 to 16 bits and 1 x 1 to 32 x 32 samples, 0 to 3 levels,
code blocks of 4 to 32 samples a side, a random style (none in one component
of four), 5/3 or 9/7, ROI in about a third of the tiles, any progression,
SOP, EPH and tile-part split, and one layer or two to six. The budgets lie
between 30% and 95% of the tile's lossless size and do not decrease, and in
one multi-layer tile of four the last layer is left open. The model alone
codes every tile, and every layer above its budget is put in a row of the
fill table whether or not it reaches 97% (``classify_every`` of the model's
tile), so a row counts the layers in which its test of section 2.2 holds.
The test prints a line a tile and a ``FILL_ROW`` line a row with its layers,
those below 97%, and the lowest fill with its seed, tile and layer. A layer
below 97% in no row of the table is an error, as in the scoreboard. Then
the lowest tile of each row, and after them the lowest tiles of all, go
through the encoder until ``+rtl`` tiles (one unless given) have run, each
of at most ``+rtl_bytes`` lossless bytes (3,000 unless given), and each is
checked against the model.

4. Cover Points
===============

Each cover point below is a covergroup of ``hd_tb_cover`` in the top-level
testbench. The scoreboard samples them once for every status entry, from
the job's descriptor, the model's tile and the status itself, so a job
counts only when the encoder has answered it. The component points are
sampled for each component of the job. The constrained-random test reaches
most bins by its weights, and the corner tests aim at the rest (empty and
one-sample-wide bands, carry into a stuffed 0xFF, blocks without a one bit
beside blocks that code every plane, an impossible budget).
``cover_jobs`` gives the CI list the bins that the constrained CI lines do
not draw (ROI, a budgeted single layer, progression with tile-part split,
one and two components with MCT and 1-bit signed samples), and
``cover_directed`` the sixteen-layer bins (sixteen layers with and without
budgets). The sixteen-layer jobs are a test of their own, because a test
that fails writes no coverage data, so a fault of sixteen layers would
otherwise keep every bin of the other jobs out of the CI figures.
Mb + s = 50 is reached with 16-bit samples and two guard bits, where HH has
an Mb of 19 and the largest shift of 31 is allowed. Section 7.3 gives the
bins that were hit.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Covergroup
     - Bins
   * - Components and MCT
     - ``components_mct``
     - 1, 2, 3, 4 components crossed with MCT on and off. MCT on one or
       two components is refused (encoder specification, section 13), and
       the refused job is sampled
   * - Precision
     - ``precision``
     - 1, 2 to 8, 9 to 15, 16, crossed with signedness
   * - Levels
     - ``levels``
     - 0 to 5
   * - Code-block size
     - ``block_size``
     - Each xcb and ycb from 2 to 6
   * - Style flags
     - ``style_flags``
     - Each of the six flags, none, all
   * - Progression
     - ``progression``
     - Five orders, crossed with tile-part split
   * - Tile origin
     - ``tile_origin``
     - Both coordinates on a multiple of the smallest precinct step on the
       reference grid (aligned), either coordinate odd, or neither
       (unaligned)
   * - Band shape
     - ``band_shape``
     - Empty, one sample wide, one sample high, full (at least one code
       block of the band's full size)
   * - Block content
     - ``block_content``
     - No one bit, a one in the top plane Mb + s - 1 (every plane coded),
       a cleanup run broken by a one in each of the four rows
   * - MQ termination
     - ``mq_termination``
     - Carry into a stuffed 0xFF, final 0xFF dropped from an MQ or raw
       segment
   * - Layers
     - ``layers``
     - 1, 2 to 15, 16, with and without budgets, impossible budget
   * - Result
     - ``result``
     - Every result code and every refusal reason
   * - ROI
     - ``roi``
     - Shift zero, shift equal to the component's largest Mb, Mb + s = 50

The MQ termination and run bins come from counters in the model's MQ coder
and bit-plane coder, read before and after each job.

5. Design Review Coverage
=========================

Each finding of the design review is listed below with the tests that cover
it. A test marked (planned) is not written yet. Section 6.4 gives the
top-level results.

.. list-table::
   :header-rows: 1

   * - ID
     - Case
     - Test
   * - R1
     - DWT rows before columns
     - ``model_ffmpeg_s1`` .. ``s4`` (model side, 1x1 to 96x96 tiles at
       every level), ``dwt_r1``, top-level ``r1_2x2`` and ``r1_sweep``
   * - R2
     - Block summaries of tile n+1 during allocation of tile n
     - ``r2_back_to_back``; ``constrained`` (budgeted multi-tile images)
   * - R3
     - Port A read deadlock behind a stalled front stage
     - ``r3_in_order``
   * - R4
     - Code-byte area too small for small blocks
     - ``model_ffmpeg_s1`` .. ``s4``, ``mq_area_s11`` .. ``s13``,
       ``r4_odd_offsets``, ``constrained`` (4x4 blocks, odd origins, every
       style flag set)
   * - R5
     - ROI shift beyond the coefficient word
     - ``model_ffmpeg_roi_s1`` (fails, section 6.3), ``model_refusal``
       (Mb + s above 50), ``corner_roi_planes`` (16-bit samples, shift 31),
       ``roi_bypass`` (bypass under shift 11), ``constrained`` (ROI at the
       largest Mb and at the deepest shift)
   * - R6
     - Sixteen budgeted layers too slow from DRAM
     - ``perf_lossy`` (``make perf``)
   * - R7
     - MQ coder idle during sparse passes
     - ``bpc_rand_s1``, ``perf_lossless``, ``perf_lossy``, ``perf_cb32``
   * - R8
     - Later tile with other coding values
     - ``model_ffmpeg_vary_s1``, ``model_ffmpeg_vary_lossy_s2``,
       ``model_refusal`` (SIZ change), ``constrained`` (later tiles with
       other levels, blocks, style, guard bits, precincts, steps,
       progression, layers, SOP and EPH)
   * - R9
     - Tag-tree nodes at BLOCKS_MAX
     - ``model_refusal`` (``BLOCKS``, and ``NODES`` with 4,068 blocks and
       9,040 nodes), ``top_r9_blocks_max`` (planned)
   * - R10
     - Precinct positions from an unaligned origin
     - ``model_ffmpeg_r10_rpcl``, ``_pcrl``, ``_cprl``,
       ``model_ffmpeg_pcrl_unaligned``, ``model_ffmpeg_cprl_unaligned``,
       ``constrained`` (small precincts, origins up to 300, all five
       progressions)
   * - S1
     - Port B results read before their writes complete
     - The DRAM model's read-after-write check in every top-level test
   * - S2
     - Tile COD cancelling a main COC
     - ``model_ffmpeg_vary_s1``, ``model_ffmpeg_vary_lossy_s2``,
       ``constrained`` (a later tile that changes component 0 alone under
       a main-header COC for component 1, on 10% of images)
   * - S3
     - Budget fill beyond threshold truncation
     - ``model_ffmpeg_s1`` .. ``s4``, ``model_ffmpeg_bypass_s5``,
       ``constrained`` (the 97% rule on every budgeted layer),
       ``perf_lossy``
   * - S4
     - Pass cache overflow with 32x32 blocks
     - ``perf_cb32`` (``make perf``)
   * - S5
     - Effective budget of an early layer
     - ``model_ffmpeg_s1`` .. ``s4``, ``constrained`` (close budget pairs
       and open last layers), ``corner_tiny_budget``

6. Results
==========

6.1 Runs
--------

The model self-check and the lane testbench were built once with the flags
of ``scripts/run_tests.py`` and every line of both test lists was run on
three cores, as follows.

.. code-block:: sh

   python3 scripts/run_tests.py --only lane_tb,model_ffmpeg --jobs 3

Every one of the 21 ``lane_tb`` tests passed, among them
``lane_tb_bypass_s21``, ``lane_tb_style_mix_s27``, ``lane_tb_area_tiny_s45``
and ``lane_tb_area_mix_s35``, which check the raw padding, the raw pass
lengths and the area stop of the encoder specification. Each took under 8 s.
The results of the model self-check are listed below.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``model_ffmpeg_s1`` .. ``s4``
     - Pass, every codestream bit exact
   * - ``model_ffmpeg_bypass_s5``
     - Pass
   * - ``model_ffmpeg_bypass_pterm_s6``
     - Pass
   * - ``model_ffmpeg_lossy_s1``, ``s2``
     - Pass
   * - ``model_ffmpeg_vary_s1``, ``model_ffmpeg_vary_lossy_s2``
     - Pass
   * - ``model_ffmpeg_target``
     - Pass, about 5 s including the decode
   * - ``model_refusal``
     - Pass
   * - ``model_ffmpeg_r10_rpcl``, ``_pcrl``, ``_cprl``
     - Pass
   * - ``model_ffmpeg_pcrl_unaligned``
     - Pass
   * - ``model_ffmpeg_cprl_unaligned``
     - Fails in cases 3, 6, 20 and 23, ffmpeg (section 6.3)
   * - ``model_ffmpeg_rpcl_empty_res``
     - Fails, ffmpeg (section 6.3)
   * - ``model_ffmpeg_roi_s1``
     - Fails in cases 1, 9, 17 and 22, ffmpeg (section 6.3)

The longest test, ``model_ffmpeg_s1``, takes about 50 s on a loaded machine.
Every failing test stays in the list.

Of 159 budgeted layers, 2 stayed below 97 % of their budget although the
lossless size was larger. Both are layer 0 of tile (2, 2) in case 12 of seed
1, a 7 x 19 tile of 10-bit noise of 435 bytes in all with a first budget of
380 bytes. It reached 344 bytes (90.5 %) reversible and
354 bytes (93.2 %) in the 9/7 run. Most of its blocks stop one pass short of
the end. That last cleanup pass adds no distortion, so it is no hull point
for fill step 1, and it ends a segment, so fill step 2 may not split it. The
specification has no step that adds such a pass, which the 97 % target
needs when a budget falls among the final passes. In every other test the
lowest fill was at least 98.6 %. No layer exceeded its budget, and 9
contributions ended inside a pass. These figures leave out
``model_ffmpeg_bypass_pterm_s6``, in which 3 of 26 budgeted layers stayed
below 97 % and the lowest fill was 63.0 % (layer 0 of case 18, 51 of 81
bytes, 16 x 4 blocks of an all-zero image). No contribution of that test
ended inside a pass.

6.2 Further lane runs
---------------------

The lane testbench was also run on five seeds outside its test list, with
small code areas on 100 % of the blocks and 60 blocks each. A copy of the
model built for these runs reported every block in which a pass after the
first unfitting one would still fit, which is where the area-stop reading
of section 1.4 matters. The results are listed below.

.. list-table::
   :header-rows: 1

   * - Plusargs
     - Area stops
     - Result
   * - ``+seed=61 +style=1``
     - 25
     - Pass, one block where the reading matters, and the lane agrees
   * - ``+seed=62 +style=17``
     - 14
     - Fails at block 39, see below
   * - ``+seed=63 +style=-1``
     - 23
     - Pass
   * - ``+seed=64 +style=5``
     - 23
     - Pass
   * - ``+seed=65 +style=-1``
     - 21
     - Pass

Block 39 of seed 62 is a 16 x 16 HH noise block with Mb 21 under bypass and
predictable termination, with an area of 400 bytes and no area stop. Its
raw significance pass 16 starts at byte 233 and ends just as it completes
byte 233, which is 0xFF. Bytes 234 to 236 are 0x02, 0x42 and 0x5D. The
model gives N_p = 234 and a length of 237. The lane writes 236, which
matches N_p = 233 and leaves the completed 0xFF out. Code bytes and every
other length agree. The encoder specification counts a completed 0xFF in
N_p of a raw pass, so the lane is at fault. The list tests above contain no
raw pass that ends on a completed 0xFF.

6.3 Decoder faults
------------------

Three features fail only in the installed ffmpeg (7.1). Each failing
codestream of the three tests was decoded again with OpenJPEG 2.5.3
(``opj_decompress``), and the judgement below rests on that second decoder.

ffmpeg reads CPRL packets from an unaligned tile origin in a wrong order.
For one component, T.800 B.12.1.4 and B.12.1.5 give PCRL and CPRL the same
packet order, and every CPRL codestream of ``model_ffmpeg_cprl_unaligned``
differs from the PCRL codestream of the same case in the progression byte of
COD alone. ffmpeg decodes every PCRL one exactly. The CPRL loop of ffmpeg
reads a precinct at the tile origin whether or not the origin of the
resolution is on a precinct boundary, while its own PCRL loop applies the
test of T.800 B.12.1.3. OpenJPEG decodes the CPRL codestreams of the four
failing cases (3, 6, 20 and 23) to exactly the samples of their PCRL twins,
so the codestreams are right and the test stays listed as an ffmpeg fault.

ffmpeg stops an RPCL progression at the first resolution in which no
component has a precinct. In ``model_ffmpeg_rpcl_empty_res`` (a 5 x 2 tile
at y = 29) component 0 has five levels and component 1 one level.
Resolution 2 is empty in component 0 and absent in component 1, so
resolutions 3 to 5 of component 0 are never read. T.800 gives an empty
resolution no packets and continues. OpenJPEG decodes the RPCL codestream to
exactly the samples of its LRCP twin, which differs in the progression byte
alone and which ffmpeg decodes exactly. The test stays listed.

ffmpeg 7.1 counts the zero bit-planes of a block from Mb, while the encoder
specification counts them from Mb + s. It then rejects a background block
("nonzerobits -4 invalid or unsupported") or decodes an ROI block s planes
too low. For this check a copy of ``tb_model_ffmpeg`` that also wrote the
source samples was run with the arguments of ``model_ffmpeg_roi_s1``.
OpenJPEG decodes cases 1, 9 and 22 exactly, so those stay listed as ffmpeg
faults. In case 17 OpenJPEG differs from the source in components 1 and 3,
the two with the bypass flag (style 0x05), and decodes its ROI component
without bypass exactly, while ffmpeg refuses the codestream. Case 24 (ROI
with bypass and predictable termination) decodes exactly in ffmpeg and
differs in OpenJPEG.

The fault on ROI with bypass is OpenJPEG's. T.800 D.6 and its Table D.9
code the significance and refinement passes raw from the eleventh coding
pass of a block, counted from its first coding pass, and end the codeword
segments on the same count. The max-shift method shifts the ROI indices
before bit-plane coding, which then proceeds as without ROI [Tutorial
III-M], so the count does not depend on the shift, and the encoder
specification, section 6, follows it. The text of T.800 itself was not
available here. D.6 and Table D.9 were read as the sources below quote and
implement them, and they agree on this count. The sources were read as
follows.

* OpenJPEG 2.5.3 splits the segments on this count (ten passes, then two
  and one, in ``opj_t2_init_seg``), and its encoder places the raw passes
  on it. Its block decoder (``opj_t1_decode_cblk``) starts its plane
  counter at the coded planes plus the shift s but takes the raw passes
  from four planes below the coded planes without s, so it reads s planes
  more with the MQ decoder than its own segment table holds.
  ``opj_compress -n 2 -M 1 -ROI c=0,U=12`` on a 32 x 24 8-bit noise image
  gives a codestream that ``opj_decompress`` decodes with 738 of 768
  samples wrong, and exactly without ``-M 1``.
* JJ2000 1.4.0 (``jai-imageio-jpeg2000``, the Java reference decoder) counts
  both its segments (``FIRST_BYPASS_PASS_IDX`` of ten) and its raw passes
  from the block's first coded plane, and removes the shift after block
  decoding (``ROIDeScaler``). It reads the OpenJPEG codestream above
  exactly. Its ImageIO reader turns ROI de-scaling off for every read, so
  ``hd_tb_jj2000.java`` builds the read state itself with de-scaling on.
  Its reader also clamps signed samples (199 of 384 samples of a signed
  12-bit OpenJPEG codestream), so the scoreboard gives it unsigned images
  only.
* ffmpeg 7.1 starts the raw passes after the fourth cleanup pass whatever
  the shift, so its ROI fault is the zero bit-plane count alone, which
  touches only blocks without an ROI coefficient.

``roi_bypass`` (shift 11, two 32 x 32 tiles) confirms this on the encoder's
own codestreams. ffmpeg and JJ2000 both decode them exactly, and OpenJPEG
does not. A copy of ``tb_model_ffmpeg`` that also wrote the source samples
was run with the arguments of ``model_ffmpeg_roi_s1``, and JJ2000 decodes
all four components of case 17 exactly.

JJ2000 also reads the final byte of a raw segment under predictable
termination differently from the encoder specification, section 7. Its
encoder and OpenJPEG's keep a final 0xFF there and add the padding byte
0x2A, and its decoder conceals a block whose raw segment does not end in
the padding pattern. The results of the runs on the unsigned components of
the two tests below are listed as follows. Signed components are left out,
because JJ2000's reader clamps them.

.. list-table::
   :header-rows: 1

   * - Model run
     - Raw segment end under predictable termination
     - Cases with an unsigned component that JJ2000 misreads
   * - ``model_ffmpeg_bypass_pterm_s6``
     - Final 0xFF dropped (specification)
     - 8, 11 and 15, each in components with style 0x11
   * - ``model_ffmpeg_roi_s1``
     - Final 0xFF dropped (specification)
     - 11 and 15, in the components with style 0x11 or 0x3F
   * - Both, on a model copy
     - 0xFF kept and 0x2A added
     - None

ffmpeg decodes the same cases exactly in both forms (all 20 of the first
test and 21 of the 25 of the second, whose other four are its ROI fault),
and every other unsigned component decodes exactly in JJ2000. Without the text of
T.800 on raw termination the rule was left as it is (Known Issues, section
4).

OpenJPEG also refuses MCT over components with different level counts
("Tiles don't all have the same dimension"), which ffmpeg decodes exactly
(cases 6, 14 and 23 of the same run).

Where a CPRL image is also one that OpenJPEG refuses, no decoder reads it,
and ffmpeg's misread headers then end in a refusal of their own, which can
name a feature that ffmpeg does not implement. Three regression images were
taken apart with ``hd_tb_j2kwalk.py``, a packet walker written from T.800
B.9, B.10 and B.12 without the model, which decodes every packet header and
fails unless the packets of each tile fill its tile-parts exactly, and which
writes the same packets in LRCP order (the LRCP twin).

* ``c26_1`` of ``constrained_s26``: 5/3 with RCT, three 9-bit unsigned
  components with 4, 1 and 4 levels, styles 0x2E, 0x13 and 0x00, CPRL,
  three layers, six tiles of 45 x 16 on a grid at (64, 15) with the image
  at (69, 21). ffmpeg prints "prc ... outside limits" and stops with "Block
  with length beyond 16 bits is not implemented" (its check is Lblock plus
  floor(log2) of a block's new passes above 16), and OpenJPEG stops with
  "Tiles don't all have the same dimension. Skip the MCT step". The walker
  ends every one of the 882 packets of the six tiles exactly at its
  tile-part end, and no length field is wider than 8 bits. ffmpeg decodes
  the LRCP twin, and OpenJPEG decodes the original packet order with MCT
  cleared and the components declared 10-bit. With the inverse RCT applied,
  that decode equals ffmpeg's decode of the twin in every sample. The
  codestream, which the encoder matches byte for byte, is therefore right,
  and neither the model nor the specification is wrong. The first refusal
  is ffmpeg's CPRL fault at the unaligned origin of tile 0, and the second
  OpenJPEG's MCT limit.
* ``c17_0`` of ``constrained_s17``: two 15-bit unsigned 9/7 components,
  CPRL with tile-part split, tiles one sample wide. ffmpeg prints "prc 0 0
  outside limits 0 3" and stops with "Too many passes is not implemented"
  (a block's pass count reaching 100, against at most 64 in this image).
  OpenJPEG decodes the codestream, ffmpeg decodes its LRCP twin, and both
  reconstruct the source exactly.
* ``c16_2`` of ``constrained_s16``: ICT over three 12-bit components with
  5, 5 and 2 levels, CPRL. ffmpeg stops with "Block length 1 or lengthinc
  62 is too large", OpenJPEG with its MCT limit. ffmpeg decodes the LRCP
  twin, and the 9/7 check passes on it (worst judged difference 0.152 dB).

The top-level testbench applies these findings as its waiver rules
(Hoddesdon-J2K Top-Level Testbench, section 3.3): a stated ffmpeg limit
falls back to OpenJPEG, and an image that neither decoder reads for a
listed reason is read through the twins. No codestream was found on which both
decoders agree with each other and differ from the model.

6.4 Top-level runs
------------------

The default and small builds of the top-level testbench were compiled with
the scoreboard rules of section 2.2 and run on a loaded machine, two tests
at a time. The CI lines went through the project's runner, and the regress
lines ran from the built binary with the arguments of their lines. The
results are listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Result
   * - ``constrained_s1``, ``small_constrained_s1``
     - Pass. Two tiles of image ``c1_0`` end with ``BUDGET_IMPOSSIBLE``,
       and on the small build a third is cut at its budget (55 of 55
       bytes). Both decoders read them and agree on every sample, and the
       other tiles match the source.
   * - ``constrained_s3``
     - Fails on the runner's 900 s wall-clock limit before its first
       status. Run by hand with a CPU limit of 2,400 s, the tiles of both
       images matched the model, and layer 0 of ``c3_0.t0`` (182 of 191
       bytes) was excused as the later-budget case. The decode of that run
       was lost to a full disk.
   * - ``random_style_s1``, ``random_style_s3``, ``model_style_s1``,
       ``model_style_s2``
     - Pass
   * - ``random_style_s2``
     - Fails as before, component 1 codes one more bit-plane
   * - ``constrained_s14``, ``constrained_s25``
     - Pass
   * - ``constrained_s10``, ``constrained_s17``, ``constrained_s26``
     - Fail, a codestream differs from the model (Known Issues, section 1)
   * - ``constrained_s4`` to ``s9``, ``s11`` to ``s13``, ``s15``, ``s16``,
       ``s18`` to ``s24``
     - Fail on the 120 s CPU limit of their lines. The 56 status entries
       that came before it matched the model.
   * - ``small_constrained_s3`` to ``s5``
     - Fail on the same limit. The 11 status entries that came before it
       matched the model.

Ten budgeted layers stayed below 97% of their budget, nine as the
later-budget case and one as the case of terminated passes. None fell
outside the fill table. Two 9/7 components were judged, both in image
``c25_1`` of ``constrained_s25`` (12 bits, 551 samples), with differences of
0.016 and 0.014 dB, so the worst margin seen is 0.184 dB. The other 9/7
images that reached the check had fewer than 256 samples or left passes out
in every tile. Tiles that leave passes out were met in three images, and
both decoders agreed on every one of their samples. Section 6.6 gives the
cause of the differences seen at high precision. The lines
``constrained_s27``, ``constrained_big_s1`` and ``s2``, ``constrained_s2``,
``small_constrained_s2`` and ``corner_tiny_budget`` were not run on this
revision.

6.4.1 Regression lines, measured
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the rate stage's sixteen-layer fix, every line of
``dv/top/regress.list`` was run once from one default-build binary of commit
05ab822, and the lines of ``dv/top/top_small/regress.list`` from one small
build of the same commit. The runs went two at a time on a loaded
eight-core machine, with the arguments and limits of their lines and the
runner's pass rule. The CPU limits of both lists were then set to twice the
CPU seconds below, rounded up to a minute and at least 120 s. Every status
entry of every line matched the model byte for byte. The failures are
checks of the decoded images, listed below with their cases.

Every constrained line but ``constrained_s21`` was then run a second time
with its new limit, one run at a time, and each gave the same result within
it. The largest share of a limit taken in that run was 62.6 of 120 s
(``constrained_s10``), and ``constrained_s9`` took 515 of 1,020 s. The CI
list of the same binary, run one line at a time, passed all 56 lines in
654 s of CPU.

The constrained lines and their results are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 10 10 62

   * - Line
     - Result
     - CPU s
     - Case
   * - ``constrained_s2``
     - Pass
     - 31
     - ``c2_0`` completes. Its only tile leaves passes out, so no 9/7
       component is judged
   * - ``constrained_s3``
     - Pass
     - 34
     - Layer 0 of ``c3_0.t0`` (182 of 191 bytes) is the later-budget case
   * - ``constrained_s4``, ``s5``, ``s6``
     - Pass
     - 132, 159, 198
     - The sixteen-layer tiles that stopped before (``c4_3.t0``,
       ``c6_1.t0``) complete and match the model
   * - ``constrained_s7``, ``s8``
     - Pass
     - 31, 40
     -
   * - ``constrained_s9``
     - Pass
     - 480
     - The 9/7 components of ``c9_0`` that had missed by up to 1.1 dB are
       now within the 0.2 dB rule
   * - ``constrained_s10``
     - Fail
     - 54
     - 0.2 dB rule on component 0 of ``c10_2`` (10 x 13 samples, 10-bit
       unsigned 9/7 with five levels, ROI, LRCP). Its codestream matches
       the model. The encoder's indices give 61.251 dB against the double
       model's 60.768 dB (0.877 square LSB), a difference of 0.483 dB.
       Exactly one index differs from the double quantizer: band 2 of
       resolution 2 at row 0, column 0, 124 against 125, where the double
       coefficient is 125.0004 steps. ``c10_0.t0``, with its two impossible
       layers, matches the model
   * - ``constrained_s11``, ``s12``, ``s13``
     - Pass
     - 59, 59, 21
     - ``c11_3`` is within the 0.2 dB rule (0.000 dB on every component)
   * - ``constrained_s14``, ``s15``, ``s16``
     - Pass
     - 8, 46, 62
     -
   * - ``constrained_s17``
     - Pass
     - 31
     - ``c17_0`` is judged on OpenJPEG as a decoder limit (ffmpeg: "Too
       many passes")
   * - ``constrained_s18``, ``s19``
     - Pass
     - 25, 93
     - ``c19_0.t0`` (sixteen budgeted layers) completes
   * - ``constrained_s20``
     - Fail
     - 155
     - Decode of ``c20_1`` (46 x 12, three 5-bit unsigned 5/3 components
       with RCT, levels 5, 3 and 3, styles 0x22, 0x0D and 0x00, eight
       layers, CPRL, three ROI rectangles). ffmpeg's sample (5, 0) of
       component 1 is 1 against 0, OpenJPEG refuses MCT over other level
       counts, and its MCT-free twin gives 8 against 0 at (0, 0) of
       component 0 after the inverse RCT. The codestream matches the model
   * - ``constrained_s21``
     - Pass
     - 1,999
     - Tile ``c21_3.t1`` (28 x 20, three 5-bit components, nine budgeted
       layers, ROI) takes 3,817,176 clocks in the rate stage, of which
       2,794,760 in bisection over 278 sweeps, against 517,463 for
       ``c21_3.t0`` of the same shape
   * - ``constrained_s22``
     - Pass
     - 135
     - ``c22_2`` is within the 0.2 dB rule
   * - ``constrained_s23``
     - Pass
     - 63
     - ``c23_1.t0`` (sixteen budgeted layers) completes
   * - ``constrained_s24``
     - Fail
     - 159
     - Decode of ``c24_3`` (10 x 9 in two tiles, three 10-bit unsigned 5/3
       components with RCT, levels 0, 0 and 3, component 2 with style 0x15,
       two layers, RPCL, two ROI rectangles). ffmpeg's sample (9, 0) of
       component 0 is 1 against 0, and OpenJPEG's MCT-free twin gives 27
       against 0 at (7, 0) of component 0 after the inverse RCT. The
       codestream matches the model
   * - ``constrained_s25``, ``s26``, ``s27``
     - Pass
     - 28, 76, 26
     - ``c26_1`` is judged as a decoder limit, and both twins match the
       source
   * - ``constrained_big_s1``, ``big_s2``
     - Pass
     - 20, 15
     - ``c102_0.t0`` (sixteen budgeted layers) completes
   * - ``small_constrained_s2`` to ``s5``
     - Pass
     - 9, 60, 30, 70
     -

The other 53 lines of ``dv/top/regress.list`` pass. Their CPU times are 1 to
23 s, except ``output_hold_s2`` (72 s), ``err_race_submit`` (56 s) and
``r1_full`` (216 s). ``small_r1_sweep`` passes in 2 s.

The lines of ``dv/top/top_mid/regress.list`` ran on one middle build of the
same commit, with the same rule for its limits. ``mid_constrained_s3``,
``mid_r1_sweep`` and ``mid_multi_tile`` pass (47, 8 and 1 s).
``mid_constrained_s2`` stopped on the default 120 s CPU limit and passed
when run again with a limit of 1,500 s, in 273 s. Its tile ``c2_0.t0`` (47 x
33, three 16-bit 5/3 components, ROI in two of them, one budgeted layer,
CPRL) took 1,178,075 clocks of its 1,373,512-clock watchdog window,
1,089,819 of them in the rate stage and 901,267 in bisection over 21 sweeps,
against 53,002 in the packet stage. ``mid_constrained_s1`` fails the 0.2 dB
rule on component 0 of ``c1_1`` (14-bit 9/7, three levels, style 0x15, 1,584
samples): 101.372 dB against the double model's 100.722 dB (0.0227 square
LSB), a difference of 0.649 dB. Its codestream matches the model, and
exactly one index differs from the double quantizer, in the LL band at row
2, column 3: -17,802 against -17,801, where the double coefficient is
-17,801.9985 steps.

The failures of ``constrained_s20`` and ``constrained_s24`` are one case.
Each image has ROI in a component with the bypass style and MCT over
components with different level counts. ffmpeg misdecodes ROI blocks
(section 6.3), OpenJPEG refuses the MCT, and its MCT-free twin is then
decoded with a fault of OpenJPEG's own. OpenJPEG 2.5.3's block decoder
(``opj_t1_decode_cblk``) counts the four planes that precede the bypass
passes from its plane count without the ROI shift, so with a shift s it
reads s planes more with the MQ decoder than T.800 D.6 gives. In ``c20_1``
the twin and ffmpeg's decode agree on component 0 (Y) and differ in
component 1, the bypass component, and in component 2. In ``c24_3`` they
differ in 25 samples of component 2, the bypass component, and in one
sample of each of the others. No decoder of that run read these images
correctly, so the two lines failed. With JJ2000 as the third decoder
(section 6.3), run from the top-level binary with the arguments of the
lines, ``c20_1`` decodes exactly and ``constrained_s20`` passes (115 s of
CPU). In ``c24_3`` JJ2000 differs from the source at sample (9, 2) of
component 0, so ``constrained_s24`` still fails. Its bypass component also
has predictable termination (style 0x15), which JJ2000 checks (Known
Issues, section 4).

The failures of ``constrained_s10`` and ``mid_constrained_s1`` are one
case. A single index one step off, on a coefficient within 0.002 steps of a
quantizer threshold, moves the PSNR of a component whose double-model error
is below 1 square LSB by about 0.5 dB. The rule applies to every 9/7
component whose double-model error is above zero, so both lines fail. Note that in both the encoder's reconstruction is the
closer one to the source.

6.4.2 Far-grid runs
~~~~~~~~~~~~~~~~~~~

The ``grid_*`` tests were run through the project's runner on the default
build, first on the revision before the reference-grid mend of the rate,
packet, front, coding and control units, then with it. The results are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Test
     - Before the mend
     - With the mend
   * - ``grid_precinct_x``, ``grid_precinct_y``
     - Fail on ``a_node_range`` of the rate stage's header coder
     - Pass, 106 and 108 bytes, both decoders exact without a twin
   * - ``grid_last_x``, ``grid_last_y``
     - Fail, the codestream differs from the model at its first packet
       byte (``grid_last_x`` gives 89 bytes with every block absent)
     - Pass, 126 bytes each, both decoders exact on the grid twin
   * - ``grid_last_x0``, ``grid_last_y0``
     - Fail in the same way
     - Pass, 106 and 108 bytes, both decoders exact on the grid twin
   * - ``grid_column``
     - Fail, tile 15 alone differs from the model at its first packet
       byte
     - Pass, tile 15 alone 308 bytes, and the sixteen-tile image exact in
       both decoders on the grid twin
   * - ``grid_hang_rpcl``, ``grid_hang_pcrl``, ``grid_hang_cprl``
     - Fail on the watchdog, no status entry 30,000 clocks after the submit
     - Pass, 106 bytes each after about 2,100 clocks, both decoders exact
       on the grid twin
   * - ``grid_random_s2``
     - Fails on ``a_node_range``
     - Pass in 62 s of CPU. Four images are read through the grid twin.
       The RPCL image is ffmpeg's known fault class and OpenJPEG is exact,
       and in the CPRL image ffmpeg states "Large Dimensions" on the twin
       while OpenJPEG's MCT-free twin is exact
   * - ``grid_random_s1``
     - Fails, the codestream of ``g1_0`` differs from the model in the
       first packet of resolution 1
     - Ends on the CI line's 120 s CPU limit after seven matching status
       entries; run from the binary with a 900 s limit it passes in 176 s,
       and the line moved to ``make regress`` with a limit of 360 s
   * - ``grid_model``
     - Not run
     - Pass in 4 s of CPU. The three directed images decode exactly in
       both decoders, the two far ones on the grid twin. Of the ten random
       images, five are exact in both decoders and one 9/7 image passes
       the 0.2 dB rule. ffmpeg states "Large Dimensions" on three
       twins, which OpenJPEG judges (one through its MCT-free twin), and
       one image with MCT over other level counts is judged on ffmpeg
       alone

6.5 Unit testbench runs
-----------------------

The unit testbenches of ``hd_bpc``, ``hd_mq``, ``hd_rdhull`` and ``hd_cs``
and the lane smoke test were run on the same RTL twice with two jobs, first
with the models of their own that they held before and then against the
entry points of section 1.2, as follows.

.. code-block:: sh

   make test T=bpc,mq,rdhull,cs,lane JOBS=2

The results are listed below.

.. list-table::
   :header-rows: 1

   * - Folder
     - Tests
     - Own models
     - Reference model
   * - ``dv/unit/bpc``
     - 12
     - 12 pass
     - 12 pass
   * - ``dv/unit/mq``
     - 20
     - 20 pass
     - 20 pass
   * - ``dv/unit/rdhull``
     - 4
     - 4 pass
     - 4 pass
   * - ``dv/unit/cs``
     - 7
     - 7 pass
     - 7 pass
   * - ``dv/unit/lane``
     - 6
     - 6 pass
     - 6 pass

No stimulus depends on the expected values, so both runs drew the same
blocks and tiles. Every test printed the same totals in both (symbols and
clocks of every block, pairs, raw bits, code bytes, carry and stopped
blocks, passes, hull points and tile sizes). The reference model therefore
agrees with each former model on every value that these tests compare. The
one printed figure that changed is the longest renormalization of
``mq_area_s13`` (7 before, 6 after), because the former model went on
coding a block up to the byte that crossed its area and the reference
model codes it only up to the last pass that fits. The bit-plane testbench
formerly took TS and TR from the generated package that the RTL uses, and
now takes them from the model, which computes them from their formulas.

The model self-check was run again after the entry points were added. Its
results are those of section 6.1, and all 981 files that it writes are
identical to those of the earlier model, apart from addresses in ffmpeg's
messages. The assembled-lane testbench was run with both models as well
(``make test T=lane_tb JOBS=2``). All 34 of its tests passed both times with
identical logs, among them ``lane_tb_raw_ff_s62``,
``lane_tb_ff_raw_open_s65`` and ``lane_tb_ff_raw_pterm_s67``, which the lane
testbench document still lists as failing.

6.6 9/7 accuracy
----------------

The differences between the decoders and the double-precision model seen in
the model-only runs were traced with a NumPy copy of the encoder
specification's forward path: the Q14 ICT, the 9/7 lifting with Q14
constants and rounded products on words with 8 fraction bits, and the
quantizer's reciprocal and shift. Its indices, reconstructed at the
midpoint with an exact double-precision inverse, were compared with the
decoders on the 70 irreversible components of the model-only runs of
seeds 1 and 2 (``+lossy``). The results are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Comparison
     - Result
   * - ffmpeg against the copy of the encoder path
     - Within 0.06 dB on every component, and at most 0.013 square LSB
       between the two sets of samples
   * - OpenJPEG against ffmpeg
     - Up to 2.4 dB apart on components above 79 dB, within 0.05 dB on
       the others
   * - Double model against the copy of the encoder path
     - The 14.4 dB of a 15-bit component and the 8.5 dB of a 14-bit one
       are reproduced
   * - Q14 lifting constants alone, exact elsewhere
     - 90.3 dB against 105.5 dB on the 15-bit component
   * - Q14 scaling constants alone
     - 81.7 dB on the same component
   * - 8 fraction bits alone, exact constants
     - No change larger than 0.3 dB on the three deepest images

The step sizes given to the double model are therefore those the decoders
use, and ffmpeg adds nothing measurable. The differences come from the
encoder's specified arithmetic. The rounding of the lifting and scaling
constants to Q14 changes the gain of every band by 1e-5 to 4e-5 for each
filter pass, so the error grows with the signal and the level count. It
reaches 3.8 square LSB on a 16-bit component over four levels. The steps
of one four-component image (12, 13 and 16 bits) were then made coarser in
powers of two. Every component came within 0.2 dB of the double model
only from steps of about 32 LSB. Below that, the 13-bit component of single
bright pixels differed by 1.0 to 2.6 dB, with the encoder the better,
because a few coefficients fall on the other side of a quantizer
threshold.

The encoder specification now gives the lifting and scaling constants in
Q24 and the ICT constants in Q20, and the model follows it. The figures
above were measured with the Q14 constants. ``lossy_accuracy`` and
``model_lossy_accuracy`` check the rule on the present arithmetic, on every
component whose double-model error is above zero.

At the finest steps the decoders' own inverse 9/7 and inverse ICT set the
error, so a decoder's PSNR measures the decoder and not the encoder. The
rule is therefore judged on the encoder's quantized indices, dequantized at
the midpoint and brought back by the double model's own inverse 9/7 and
inverse ICT, against the double model at the same steps. The
difference is the error of the encoder's fixed-point forward path alone.
The decoders' PSNR is printed beside it and is not judged (Hoddesdon-J2K
Top-Level Testbench, section 3.3).

The results of ``make test T=model_lossy_accuracy,lossy_accuracy`` on the
RTL with the Q24 lifting and Q20 ICT constants are listed below. The
encoder matched the model byte for byte on all six tiles, so both tests
give the same figures. Both fail on ``lossy_0``.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Tile
     - Worst difference
     - Margin
     - Decoder difference (ffmpeg, reported only)
   * - ``lossy_0``, 16 bits, ICT, comp 1
     - 0.272 dB
     - -0.072 dB
     - 0.904 dB (comp 2)
   * - ``lossy_1``, 15 bits
     - 0.036 dB
     - 0.164 dB
     - 0.014 dB
   * - ``lossy_2``, 14 bits, ICT
     - 0.001 dB
     - 0.199 dB
     - 0.001 dB
   * - ``lossy_3``, 12 bits
     - 0.000 dB
     - 0.200 dB
     - 0.006 dB
   * - ``lossy_4``, 8 bits, 35 samples
     - 0.076 dB
     - 0.124 dB
     - 0.076 dB
   * - ``lossy_5``, 16 bits
     - 0.065 dB
     - 0.135 dB
     - 0.184 dB

On ``lossy_0`` the double model's error is only 0.10 to 0.24 square LSB.
The model's indices differ from the double quantizer's by one on about 1%
of the coefficients and equal them elsewhere, and at an error this small a
few such indices move the PSNR by tenths of a dB. The one LL index that
differs (Cb) accounts for 0.13 dB of component 1's difference. Component 2
misses by 0.006 dB.

6.7 Layer fill
--------------

The fill tests of section 3.3 were built from commit f50e6ec. The CI lines
ran through the project's runner, as below, and the two regression lines
ran from the built binary with the arguments of their lines, side by side
on two cores.

.. code-block:: sh

   make test T=fill_one_layer_11x5,fill_one_layer_8x8,fill_one_layer_11x24,fill_sweep_s1 JOBS=2

Every tile that went through the encoder matched the model byte for byte.
The results are listed below, and the figures of each row of the fill
table over both regression lines are given in the Known Issues, section 3.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Result
   * - ``fill_one_layer_11x5``
     - Fails, 81 of 90 bytes (90.0%) after sixteen whole-pass trials
   * - ``fill_one_layer_8x8``
     - Fails, 301 of 422 bytes (71.3%) after sixteen whole-pass trials
   * - ``fill_one_layer_11x24``
     - Fails, 60 of 68 bytes (88.2%) after sixteen whole-pass trials
   * - ``fill_sweep_s1``
     - Pass in 34 s of CPU. Of 81 layers above their budget, 8 ended below
       97%, five as a later budget leaves too little room (lowest 73.4%)
       and three after sixteen whole-pass trials (lowest 53.0%, in a tile
       of 37,250 lossless bytes that is coded by the model only)
   * - ``fill_sweep_s1_400``
     - Fails, layers 0 to 2 of tile 137 end below 97% (lowest 88.1%) in no
       case of the fill table
   * - ``fill_sweep_s2_400``
     - Pass in 26 s of CPU

7. Coverage
===========

7.1 Measurement
---------------

Coverage is collected on the test builds themselves, so it adds no build to
CI. ``make test COVERAGE=1`` builds every testbench with Verilator's line
coverage (``--coverage-line``) and user coverage (``--coverage-user``, which
holds covergroups and cover properties). Each test writes its own data file
into the ``coverage`` folder of its build, beside a list of the tests run
and their results. ``make coverage`` merges the data files of the passing
tests with ``verilator_coverage`` and reports the figures below, by unit and
in total.

.. list-table::
   :header-rows: 1

   * - Figure
     - Counted
   * - Lines
     - Every source line in a block that Verilator instruments, taken from
       the lcov export of the merged data. A line is hit when any test
       reached it in any instance.
   * - Branches
     - Both arms of every ``if`` and every conditional operator, one per
       source position, taken from the merged data. An arm is hit when any
       instance took it. Case items are counted as lines.
   * - Cover points
     - The bins of each covergroup of section 4, from
       ``verilator_coverage --report hier``

A unit is the name after ``hd_`` in a file name, so ``hd_bpc_emit.sv``
belongs to ``bpc``. The files of ``rtl/axi``, ``rtl/lib``, ``rtl/if``,
``rtl/pkg`` and ``rtl/top`` are reported by folder.

The target is 90% of lines and 90% of branches in total, and every cover
point bin. ``make coverage`` prints the figures and exits nonzero when any
of the following holds:

* A passing test has no data file, a data file is not a complete
  Verilator coverage file, or the test run of a folder did not finish.
* A design file of ``rtl/hd_top.f`` that holds an ``always`` block has no
  data, because no test built it.
* The line or branch total is under 90% and ``coverage_total`` is not
  listed in ``dv/known_failures.list`` with an expression that matches the
  printed shortfall (``total under 90% (lines ..., branches ...)``).
* A cover point bin is missed and ``coverage_points`` is not listed there
  with an expression that matches ``N cover point bins missed``, or there
  is no cover point data at all.

A failing test is not counted, and the report names it. The testbenches
end a failing test in ``$fatal``, which aborts before the data file is
written. Toggle coverage is not collected, because of its cost. On the
``dwt`` folder it made the tests about six times slower than line coverage
alone (451 s against 77 s for 18 tests) and wrote 80 MB of data.

7.2 Exclusions
--------------

The files below are left out of the instrumented builds by
``dv/coverage.vlt``, and the lane files also by ``dv/coverage_top.vlt`` in
the top-level builds. The report also drops any file outside ``rtl/`` or
inside ``rtl/chk``. No line of the design is excluded from every build.

.. list-table::
   :header-rows: 1

   * - Files
     - Reason
   * - ``dv/`` (testbenches, reference model, unit models)
     - Not design. Their coverage says nothing about the RTL.
   * - ``rtl/chk/`` (bound checkers and binds)
     - Assertions, not logic that is taped out. A failing assertion fails
       its test.
   * - The simulator's standard package
     - Not project code
   * - ``hd_bpc*``, ``hd_mq*``, ``hd_rdhull`` and ``hd_lane*`` in the
       top-level builds only (``dv/coverage_top.vlt``)
     - The sixteen lanes multiply their counters by sixteen, and the unit
       tests of ``bpc``, ``mq``, ``rdhull``, ``lane`` and ``lane_tb`` reach
       every line and branch that the top-level tests reach in them. The
       files keep their coverage from those unit tests.

7.3 Results
-----------

The figures below come from one ``.ci/run`` on a clean clone of this
revision (six cores, ``JOBS=6``), in which ``make test COVERAGE=1`` ran the
whole CI test list and ``make coverage`` merged the 308 data files of the
passing tests. The ten known failures wrote no data and are not counted.
The ``top_mid`` folder, ``make regress`` and ``make perf`` were not run with
coverage. The CI lists, the checkers of the top-level builds and the lane
exclusion of section 7.2 came later, and ``make coverage`` has not been run
on them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``axi``
     - 160 of 160 (100.0%)
     - 62 of 62 (100.0%)
   * - ``bpc``
     - 761 of 763 (99.7%)
     - 194 of 196 (99.0%)
   * - ``cbsched``
     - 420 of 422 (99.5%)
     - 148 of 148 (100.0%)
   * - ``cs``
     - 258 of 259 (99.6%)
     - 111 of 114 (97.4%)
   * - ``ctrl``
     - 859 of 869 (98.8%)
     - 336 of 346 (97.1%)
   * - ``dwt``
     - 677 of 678 (99.9%)
     - 223 of 224 (99.6%)
   * - ``ingest``
     - 337 of 344 (98.0%)
     - 117 of 120 (97.5%)
   * - ``lane``
     - 111 of 111 (100.0%)
     - 44 of 44 (100.0%)
   * - ``lib``
     - 44 of 45 (97.8%)
     - 25 of 26 (96.2%)
   * - ``mq``
     - 492 of 497 (99.0%)
     - 175 of 178 (98.3%)
   * - ``quant``
     - 425 of 429 (99.1%)
     - 145 of 148 (98.0%)
   * - ``rate``
     - 993 of 1,001 (99.2%)
     - 355 of 362 (98.1%)
   * - ``rdhull``
     - 218 of 218 (100.0%)
     - 84 of 84 (100.0%)
   * - ``t2``
     - 1,216 of 1,223 (99.4%)
     - 391 of 402 (97.3%)
   * - Total
     - 6,971 of 7,019 (99.3%)
     - 2,410 of 2,454 (98.2%)

The line and branch totals meet the target. Note that Verilator counts
only lines inside procedural blocks, so declarations, continuous
assignments and instances are not in these figures.

100 of the 127 cover point bins were hit, so the cover point target is
missed and ``coverage_points`` is listed as a known issue. The missed bins
are listed below. Most of them are reached only by the constrained-random
tests, which fail and are not counted.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins hit
     - Bins missed
   * - ``components_mct``
     - 13 of 14
     - One component crossed with one MCT setting
   * - ``precision``
     - 13 of 14
     - One bit crossed with one signedness
   * - ``progression``
     - 6 of 17
     - CPRL, RLCP and RPCL, and most orders crossed with tile-part split
   * - ``layers``
     - 7 of 12
     - Sixteen layers, and budgeted crosses of one and sixteen layers
   * - ``roi``
     - 0 of 3
     - All
   * - ``style_flags``
     - 2 of 8
     - Every single flag, and all flags together

Every bin of ``band_shape``, ``block_content``, ``block_size``,
``levels``, ``mq_termination``, ``result`` and ``tile_origin`` was hit.

After the split of section 4, ``make test COVERAGE=1
T=cover_jobs,cover_directed`` was run on this revision with two jobs.
``cover_jobs`` passed (53 s of CPU), and ``cover_directed`` failed: its
first job, ``cover_budget_16`` (fifteen budgeted layers and an open
sixteenth), gave no status before the 120 s CPU limit. ``make coverage`` on
that run, which counts ``cover_jobs`` alone, found all 3 ``roi`` bins, all
17 ``progression`` bins, one component with MCT, 1-bit signed samples and
the budgeted single layer hit. The three sixteen-layer bins of ``layers``
(sixteen layers, and sixteen crossed with budgeted and not) stay missed
while ``cover_directed`` fails. The whole CI list was not run with coverage
on this revision.

With the rate stage's sixteen-layer fix (commit 05ab822), both tests were
run again without coverage. ``cover_jobs`` passed in 18 s of CPU and
``cover_directed`` in 23 s, so the split adds well under a CPU-minute to CI.
Coverage was not measured again on that commit, so the sixteen-layer bins
are not counted as hit here.

7.4 Cost
--------

The cost of the instrumentation was measured by building and running the
same tests with and without ``COVERAGE=1`` on two cores. Test times are
summed over the tests of the folder. The machine was shared with other
jobs at a load of about 20 on eight cores, so the times vary by up to a
third between runs (two coverage builds of ``dwt`` took 98 s and 67 s).
The times are listed below.

.. list-table::
   :header-rows: 1

   * - Folder
     - Tests
     - Build without
     - Build with
     - Tests without
     - Tests with
   * - ``mq``
     - 20
     - 51 s
     - 53 s
     - 36 s
     - 39 s
   * - ``dwt``
     - 18
     - 54 s
     - 67 s
     - 54 s
     - 77 s
   * - ``top_small``
     - 2
     - 243 s
     - 318 s
     - 24 s
     - 32 s

Coverage added 4% to 31% to the build times and 7% to 43% to the test
times, and about a third to both on the top-level build. The whole
unit-level suite took 40 minutes of wall time with coverage on two cores,
26 minutes of it in builds. Merging the 215 data files and reporting takes
about 4 s.

8. Not Run
==========

The T2 comparisons against the model have not been run from this test
list, and the ``top_mid`` folder has not been run with coverage. The bypass and
area-stop runs of section 6.2 are not in the lane test list. The top-level
results are those of section 6.4, with the limits stated there.
