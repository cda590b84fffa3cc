================================
Hoddesdon-J2K Rate Stage Unit
================================

1. Allocation
=============

``hd_rate`` takes a tile when ``hd_ctrl`` offers ``job_rate`` after the
tile's last block has retired. It allocates the layers in order by
bisection over the 16-bit log slope, and every trial is an exact dry run of
the packet engine of ``hd_t2`` on the rate stage's own tag-tree, block-state
and segment memories. The engine is described in the packet stage
datasheet, section 1.

A layer is searched when it or a later layer of the tile has a budget. The
searched layers always come first, and the layers after the last budgeted
one take every pass. A tile without any budget skips the search and runs
the engine once, so its first layer carries every pass and the later layers
are empty packets.

1.1 Bisection
-------------

Layer l starts with lo = 0 and hi = T_(l-1), or 65536 for the first layer.
Each of the 16 iterations runs the engine with mid = (lo + hi) >> 1 as the
threshold of layer l, the committed thresholds of the earlier layers, and a
threshold of 65536 for every later layer, so the later packets are empty.
The run fits when the cumulative bytes through every budgeted layer k >= l
are within the budget of k. hi takes mid when the run fits, and lo takes
it otherwise. T_l is the final hi.

Because the later layers are run as empty packets, each later budget is
checked against the empty-packet bytes it still has to hold. This is the
effective budget of the encoder specification, section 10, without a
separate table of empty-packet sizes.

1.2 Byte count
--------------

The engine reports the bytes of every layer's packets (SOP, header, EPH
and body). The check adds 14 bytes for the SOT and SOD markers of each
tile-part. When tile-parts split by layer (LRCP with ``TP_SPLIT``) a
layer's markers are counted with it, and otherwise every tile-part's
markers are counted from the first layer on. The layer sums are added one
layer a clock and compared a clock later.

The main header and the optional marker segments of a tile's first
tile-part header (COD, COC, QCD, QCC, RGN) are not part of the count,
because they are decided in ``hd_cs``.

1.3 Impossible budget
---------------------

When no trial of a layer fits, one more run is made at hi, which gives the
layer no new contribution. If that run does not fit either, the status flag
``BUDGET_IMPOSSIBLE`` is raised. In both cases the layer keeps
T_l = T_(l-1), the later layers are still allocated, and the tile
completes.

1.4 Final run
-------------

After the last searched layer, one more run with every committed threshold
gives the tile-part count and the exact packet bytes of each tile-part. The
run bins each packet by the split rule of the encoder specification,
section 12: the layer for LRCP, the resolution for RLCP and RPCL, the
component for CPRL, and one bin otherwise.

2. Commit
=========

``hd_rate`` offers the allocation on ``hd_alloc_if`` and, once ``hd_t2`` has
taken it, reports completion on ``done``. ``hd_t2`` takes the allocation into
a buffer of its own at once, so the rate stage is free for the next tile
while the packet stage writes this one. The fields of the allocation are
listed below.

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

2.1 Fill choices
----------------

The fill steps move some blocks past their threshold point. The fill steps
and these records are not in this build (section 4). For every block that a
fill step moved in layer l, ``hd_rate`` sends one record with the
block's final point in that layer, one record a clock, before it raises
``valid`` for the same tile. Records come layer by layer and, within a
layer, in packet order. The record fields of ``hd_alloc_if`` are listed
below.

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
layer l - 1 if that is later. A record replaces that point. When
``fill_bytes`` is below the cumulative length of pass ``fill_passes - 1``,
that pass is cut there, and the rest of it goes with the block's next
contribution, in the same codeword segment.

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
     - Port B reads of block summaries and pass entries
   * - ``alloc``
     - ``hd_alloc_if.src``
     - Committed allocation to ``hd_t2``
   * - ``done``
     - ``hd_done_if.unit``
     - Tile completion

The descriptor and slot layout are only valid during the job handshake, so
the first run starts at the handshake and later runs restart the engine
with the job it already holds (``rerun``).

4. Build State
==============

The parts of the allocation are listed below with their state in this
build.

.. list-table::
   :header-rows: 1

   * - Part
     - State
   * - Truncation of a block at a slope threshold
     - Built in the engine
   * - Exact tile total through a layer by dry run
     - Built
   * - Bisection, 16 iterations a layer
     - Built
   * - Effective budgets through empty later layers
     - Built
   * - ``BUDGET_IMPOSSIBLE``
     - Built
   * - Fill steps after the bisection, and the fill records of section 2.1
     - Not in this build
   * - Pass cache of 8,192 entries, block state with three slots, sweeps of
       one contribution a clock through the shared header coder
     - Not in this build

Without the fill steps a layer can stop well short of its budget when one
hull step adds a large share of it. Every run is a whole engine run, which
reloads the block summaries, clears the tag-tree nodes and reads the pass
entries from the tile slot. A run costs about 20,000 clocks on the small
test tiles, and a tile with four searched layers needs 65 to 70 runs, so the
stage is far slower than the tile period on large tiles.

5. Verification
===============

``dv/unit/t2`` runs ``hd_rate`` before ``hd_t2``. Budgeted tiles are checked
against a rate model written from the encoder specification, section 10,
on top of the packet model. The model computes the effective budgets from
the empty-packet bytes, runs the bisection with whole packet-model runs,
and tests every layer for the impossible case at its previous threshold.
The tests are listed below, all with random stalls on every channel and
random initial state.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
     - Result
   * - ``t2_budget_s15``
     - Four budgeted tiles, thresholds and flags against the model, every
       budget met, packets and tile-part sizes byte for byte
     - pass
   * - ``t2_budget_stall_s16``
     - The same with 50% stalls and 60-clock read latency
     - pass
   * - ``t2_budget_impossible_s17``
     - First-layer budget of 1 to 6 bytes, flag raised and the tile
       completes
     - pass
   * - ``t2_budget_reset_s19``
     - Reset 150,000 clocks into the first tile's search, then the tile
       again and a second tile
     - pass
   * - ``t2_budget_fill_s18``
     - Every layer whose lossless size exceeds its budget must reach 97%
       of it
     - fail, 6 of 8 layers below 97% without the fill steps

A bound assertion checks that the real run of ``hd_t2`` produces the
tile-part sizes of the final dry run, and the testbench compares every real
header with its dry-run size. The checker also asserts that the search
interval stays ordered, that committed thresholds never rise from one layer
to the next, and that a run starts only on an idle engine. Throughput has
not been measured.
