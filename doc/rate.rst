================================
Hoddesdon-J2K Rate Stage Unit
================================

1. Allocation
=============

``hd_rate`` takes a tile when ``hd_ctrl`` offers ``job_rate`` after the
tile's last block has retired. It loads the tile's pass tables once, then
allocates the layers in order. Every size it compares with a budget is the
exact byte count of a dry run of the packet header coder of ``hd_t2``
(``hd_t2_coder``, with its own node memories), fed one code-block
contribution a clock from the rate stage's block state. The rules are those
of the encoder specification, section 10.

A layer is searched when it or a later layer of the tile has a budget. The
searched layers come first, and the layers after the last budgeted one take
every pass. The modules of the stage are listed below.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``hd_rate``
     - Job, loading, sequencing of the tile, allocation
   * - ``hd_rate_ctrl``
     - Effective budgets, bisection, fill steps and commit of one layer
   * - ``hd_rate_walk``
     - Tag-tree layout of the tile and the packets of one layer
   * - ``hd_rate_source``
     - Coder operations, windows and segment lengths of each block
   * - ``hd_rate_slots``
     - Block records and the three contribution slots of every block
   * - ``hd_rate_step``
     - Four pass entries of a window a clock, point choice and segment terms
   * - ``hd_rate_reader``
     - Window reads from the pass cache or from DRAM
   * - ``hd_rate_tally``
     - Sweep totals and tile-part bins
   * - ``hd_rate_records``
     - Fill records of the tile
   * - ``hd_rate_port``
     - Port B requests of the loader, the streamed windows and the cut bytes
   * - ``hd_rate_load``
     - Block summaries and pass tables from the tile slot
   * - ``hd_rate_cache``
     - Pass cache of 8,192 entries in four banks
   * - ``hd_rate_stream``
     - Pass entries from DRAM in groups of four, for tiles beyond the cache

1.1 Loading
-----------

The loader reads every block summary and keeps the pass count, the zero
bit-planes and the block's first index in the pass cache. When the tile
holds at most 8,192 passes, the pass entries follow into the cache, two a
beat. Otherwise each window is read from the tile slot when it is needed,
at two passes a beat. The walker then clears the coder's tag trees and sends
the zero bit-planes of every block as committed state.

1.2 Block state
---------------

Each block has a record and three contribution slots. The record holds the
pass count, zero bit-planes, cache index, Lblock and the committed end
(passes and bytes sent through the last committed layer). A slot holds one
contribution through the layer in hand, with the terms of its codeword
segments. The fields of a slot are listed below.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``passes``
     - 8
     - Passes through the layer
   * - ``length``
     - 24
     - Code bytes through the layer
   * - ``segments``
     - 8
     - Segments closed in this contribution (a pass with the segment bit)
   * - ``width``
     - 5
     - Largest length bits less floor(log2 p) of the closed segments
   * - ``open_pass``, ``open_byte``
     - 8, 24
     - Start of the open segment

The slots hold the contribution at the upper bisection threshold (the last
that fitted), at the lower threshold (the last that did not) and at the
running trial. Their roles are kept once for the tile and change together
after each bisection decision, so such a decision writes no memory. A kept
fill trial writes the new point into the upper slot of its one block. Each
layer starts with the upper slot at the committed end and the lower slot at
the block's last pass.

1.3 Sweeps
----------

A sweep is one walk of the packets of the layer in hand. Every sweep except
the commit sweep takes them in the canonical order of the encoder
specification, section 10, which is also the order of the fill steps: a nest
of counters over component, resolution and the precinct grid of
``hd_t2_geom`` gives one precinct a clock, so no position of the reference
grid is stepped over. ``hd_rate_blocks`` sets up the three bands of a
precinct once, one band a clock in a three-stage pipeline, then gives each
band and its blocks one beat a clock, and walks them again from the same
set-up for the code walk, for the kept and the trial run of a fill trial and
for a resumed search. A packet therefore costs its blocks twice (marking and
code) and about a dozen clocks. For every packet the walker sends a marking
walk of the packet's blocks, the packet start, a code walk when any block
contributes, and the packet end. The operations are those of the packet
stage datasheet, section 2.

The commit sweep still walks the job's progression order through the
one-layer mode of ``hd_t2_iter``, so that the fill records reach
``hd_t2_fill``, which holds one queue a layer, in the order of the packet
stage's walk. The packet totals do not depend on the order.

On a marking operation the source reads the block's record and slots and
forms the trial contribution. A trial reads only the pass entries between
the upper and the lower slot, four a clock, and stops at the first hull
point below the threshold, because hull slopes fall along a block. The
result goes into the trial slot. A block with an empty window is marked in
one clock and reads no entry. On a code operation a contribution of one
segment is sent in one beat from the trial slot alone. A contribution of
several segments (terminate-all, bypass) reads its entries again from the
committed end and sends the segment lengths four to a beat. A cut pass that
ends a segment stays in the open segment.

Every sweep except the commit sweep is a trial of the coder, so its tree
updates are dropped with it. The sweep total is the sum over the packets of
the layer of the coder's SOP, header and EPH bytes and of the body bytes
counted on the marking walk. A trial fits when the committed bytes of the
earlier layers, the sweep total and 14 bytes for each tile-part opened
through this layer are together within the effective budget.

A fill trial changes one block, and the headers of the other packets do not
depend on it, so a fill sweep codes one packet. The walk first searches,
marking blocks without sending them to the coder, until the packet that
holds the block to try. That packet is then coded twice, with the kept
contributions and with the block's trial point, each as a coder trial of
its own. The sweep total is the kept total less the bytes of the first run
plus those of the second. The coder must be empty before the second run,
because it stamps tree writes with the trial number current at the write.
The walk then stays on that packet, and the next fill sweep takes up its
search there unless the block it starts from lies earlier in the walk, in
which case the search starts from the first packet. The kept totals are
those of the base sweep, then of each sweep or fill trial that is kept.

1.4 Layer sequence
------------------

Each searched layer runs the sweeps below, in this order.

1. One sweep with no new contribution. Its packet count gives the effective
   budget, one later layer a clock. If this sweep does not fit, the layer
   keeps T_l = T_(l-1), the flag ``BUDGET_IMPOSSIBLE`` is raised, and the
   commit sweep follows at once.
2. Sixteen bisection sweeps at mid = (lo + hi) >> 1. A fitting trial becomes
   the upper slot, another the lower slot. T_l is the final hi.
3. Fill step 1. One one-packet sweep per block with a hull point after its
   point, trying that point. A sweep names its block by its place in the
   walk and passes over blocks without a candidate, so such a block costs
   no sweep.
4. Fill step 2. One-packet sweeps that add the block's next pass whole
   while it fits.
   The first pass that does not fit is cut. The byte count is bisected on
   the total without header bit stuffing, then steps down, skipping counts
   whose last byte (read from the tile slot) is 0xFF, until the exact total
   fits. A segment-ending pass is cut only in the tile's last layer.
5. The commit sweep, with the coder's committed state. It moves every
   block's committed end and Lblock on, adds the packet bytes to the
   tile-part bins, and writes a fill record for every block that a fill
   step moved in this layer.

A layer that takes every pass runs only its commit sweep.

1.5 Byte count
--------------

Tile-parts are binned as the encoder specification, section 12, gives: by
layer for LRCP, by resolution for RLCP and RPCL, by component for CPRL, and
one bin otherwise. The main header and the marker segments of a tile-part
header other than SOT and SOD are outside every budget.

2. Commit
=========

After the last layer the used bins, in order, become the tile-parts.
``hd_rate`` then sends the fill records and offers the allocation on
``hd_alloc_if``. Once ``hd_t2`` has taken it, completion is reported on
``done``. The allocation fields are listed below.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``valid``, ``ready``
     - 1
     - Handshake, once a tile
   * - ``tok``
     - token
     - Tile token
   * - ``every_pass``
     - 16
     - Layer takes every pass of every block
   * - ``threshold``
     - 16 x 17
     - Layer slope threshold, used where ``every_pass`` is clear
   * - ``parts``
     - 5
     - Tile-part count
   * - ``part_bytes``
     - 16 x 32
     - Exact packet bytes of each tile-part
   * - ``flags``
     - 8
     - Status flags, bit 0 ``BUDGET_IMPOSSIBLE``

The completion carries result ``OK``, the same flags, and in ``bytes`` the
packet bytes of the tile.

2.1 Fill records
----------------

For every block that a fill step moved in layer l, ``hd_rate`` sends one
record with the block's final point in that layer, one record a clock,
before it raises ``valid`` for the same tile. Records come layer by layer
and, within a layer, in the order of that layer's packets. The record
fields of ``hd_alloc_if`` are listed below.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``fill_valid``, ``fill_ready``
     - 1
     - Handshake of one record
   * - ``fill_layer``
     - 4
     - Layer l
   * - ``fill_block``
     - 12
     - Block index k
   * - ``fill_passes``
     - 8
     - Pass count of the block through layer l
   * - ``fill_bytes``
     - 24
     - Code bytes of the block through layer l

A block without a record in layer l ends that layer at its threshold point,
the last hull point with slope at least ``threshold[l]``, or at its point of
layer l - 1 if that is later. A record replaces that point. Its
``fill_passes`` is always above the point of layer l - 1, and
``fill_bytes`` lies above the cumulative length of pass
``fill_passes - 2`` and at most that of pass ``fill_passes - 1``. Below the
latter, that pass is cut there, and the rest of it goes with the block's
next contribution in the same codeword segment.

The records of a tile are held in a memory of 4,096 entries. A layer stops
its fill steps when the marks it has made could overflow the entries left,
so a record is never lost.

3. Ports
========

The ports of ``hd_rate`` are listed below, besides ``clk``, ``rst_n`` and
``flush``.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Use
   * - ``job``
     - ``hd_job_if.unit``
     - Tile job, descriptor and slot layout
   * - ``axi``
     - ``hd_axi_rd_if.client``
     - Port B reads of block summaries, pass entries and code bytes
   * - ``alloc``
     - ``hd_alloc_if.src``
     - Fill records and committed allocation to ``hd_t2``
   * - ``done``
     - ``hd_done_if.unit``
     - Tile completion

A code byte for a cut is requested only when no streamed window is still
arriving, so a late pass entry is never taken for it.

4. Memories
===========

The memories of the stage are listed below, all behind the project's
wrappers.

.. list-table::
   :header-rows: 1

   * - Memory
     - Size
     - Wrapper
   * - Pass cache
     - 4 x 2,048 x 64 bits
     - ``hd_ram_1p``
   * - Block records
     - 4,096 x 65 bits
     - ``hd_ram_2p``
   * - Contribution slots
     - 3 x 4,096 x 77 bits
     - ``hd_ram_2p``
   * - Fill marks
     - 4,096 x 5 bits
     - ``hd_ram_2p``
   * - Pass counts for loading
     - 4,096 x 8 bits
     - ``hd_ram_2p``
   * - Fill records
     - 4,096 x 48 bits
     - ``hd_ram_2p``
   * - Coder nodes
     - as in the packet stage datasheet, section 6
     - ``hd_ram_1p``

5. Build State
==============

The state of the parts of the stage in this build is listed below.

.. list-table::
   :header-rows: 1

   * - Part
     - State
   * - Bisection, effective budgets, ``BUDGET_IMPOSSIBLE``
     - Built, equal to the reference model on every budgeted T2 test
   * - Both fill steps and the commit sweep after them
     - Built, equal to the reference model on every budgeted T2 test
   * - Pass cache, block state with three slots, windows
     - Built
   * - Header terms of a contribution of several segments
     - Read again from its pass entries at each code operation, so such a
       contribution costs a clock for every four of its passes
   * - Fill trials
     - One packet each, with the search kept from one trial to the next.
       A search still walks the packets between two tried blocks one
       precinct at a time, so a fill trial costs the walk of those packets
       and two runs of one packet through the coder
   * - Timing at 64 MHz, slow corner
     - Met before placement with 0.481 ns of setup slack (219,855 cells),
       on a path from a slot macro through the source's operation handshake
       into the walker. Hold slack before placement is -0.650 ns.
   * - Clocks of the stage on a 1,024 x 1,024 tile of 16 x 16 blocks
     - Not measured, because ``make perf`` has no such tile yet

6. Verification
===============

``dv/unit/t2`` runs ``hd_rate`` before ``hd_t2``. Budgeted tiles are
compared with the reference model, which allocates by the encoder
specification, section 10. The thresholds, the impossible-budget flag, the
tile-part sizes of the dry run and every packet byte must equal the model,
with random stalls on every channel and random initial state. The budgeted
tests are listed below.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``t2_budget_s15``
     - Four budgeted tiles
   * - ``t2_budget_stall_s16``
     - 50% stalls and 60-clock read latency
   * - ``t2_budget_impossible_s17``
     - First-layer budget of 1 to 6 bytes, flag raised and the tile completes
   * - ``t2_budget_fill_s18``
     - Every layer above its lossless size reaches 97% of its budget
   * - ``t2_budget_reset_s19``
     - Reset 150,000 clocks into the first tile's allocation
   * - ``t2_four_comps_budget_s22``
     - Four components
   * - ``t2_budget_loose_s23`` to ``t2_budget_small_s27``
     - Loose, tight, close pairs of, above-lossless and too-small budgets
   * - ``t2_budget_styles_s28`` to ``t2_budget_bypass_s30``
     - Random style flags, terminate-all, bypass
   * - ``t2_budget_prog_s31``
     - All five progressions with SOP and EPH
   * - ``t2_budget_pair_s32``
     - Close budget pair with SOP and EPH, 18 packets

Tests from ``t2_budget_fill_s18`` on also check the 97% rule where the
encoder specification, section 10.1, requires it. Every test above passes.
No budgeted test yet has more than 8,192 passes in a tile, so the streamed
windows are run only without budgets (``t2_full_tile_s13``). A bound assertion checks
that the real run of ``hd_t2`` produces the tile-part sizes of the final
dry run. The checker also asserts the port handshakes, that fill records
come before the allocation, that the search interval stays ordered, that
thresholds never rise from one layer to the next, that the three slots
always have three roles, and that a sweep starts only after the one before
it.
