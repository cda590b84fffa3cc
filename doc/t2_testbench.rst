===============================
Hoddesdon-J2K T2 Testbench
===============================

1. Design
=========

The T2 testbench runs ``hd_rate`` and ``hd_t2`` together, with the rate
stage's allocation passed straight to the packet stage, or ``hd_t2`` alone
with an allocation made by the testbench. Both units are driven through
their ports only: ``hd_job_if``, one ``hd_axi_rd_if`` client each,
``hd_alloc_if``, ``hd_done_if`` and ``hd_pkt_if``. The testbench is written
from the encoder specification and the units' port lists.

Expected values come from the reference model ``hd_model_pkg``. The
testbench writes descriptor words, from which the model's job decoder and
tile class build the geometry, the block numbering and the precincts. Every
block then gets a synthetic pass table and code bytes, and the model
allocates the layers (section 10 of the encoder specification) and codes the
packets (section 11). The testbench holds no packet or rate model of its
own.

All stimulus comes from one xorshift generator seeded by ``+seed``. Each
memory model has its own generator, seeded at reset from ``+seed`` and its
stream number, so two tests that differ only in seed run different tiles.
The packet sink draws its stalls from a further generator, so the tiles of
a test do not change when the units' clock counts change.

2. Components
=============

The files of the testbench are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Content
   * - ``tb_t2.sv``
     - Top module ``tb_t2``: both units, tile generator, model calls,
       packet sink and scoreboard
   * - ``t2_mem.sv``
     - DRAM model behind one read client, with random ``ARREADY``, read
       latency and data stalls, and optionally port B's limit of open
       bursts
   * - ``files.f``, ``tests.list``
     - Verilator file list and the test lines

3. Stimulus
===========

3.1 Tiles
---------

The tile parameters are drawn as listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Parameter
     - Values
   * - Components
     - 1 to 3, or the count of ``+comps``
   * - Tile
     - Origin 0 to 40 and size 1 to 40 in each direction
   * - Levels, code blocks
     - 0 to 3 levels, xcb and ycb 2 to 4, per component
   * - Precincts
     - PPx and PPy 1 to 6 (2 to 6 above resolution 0), PPx 15 one time in
       ten, per resolution
   * - Layers, order
     - 1 to 4 layers, all five progression orders
   * - Markers
     - SOP, EPH and tile-part split at random, no split with PCRL
   * - Style flags
     - 0 to 63 per component, or the value of ``+style``

``+levels`` and ``+layers`` fix the levels of every component and the layer
count. With ``+small_tiles=1`` the tile is redrawn smaller after these
draws: 2 to 4 components (or the count of ``+comps``), a size of 1 to 16 in
each direction, 1 to 5 levels, and xcb and ycb of 2 or 3. Tiles with more
than 600 blocks (60 with budgets) or more than 1,200
tag-tree nodes are drawn again, except the directed tiles.

3.2 Blocks
----------

A block has no pass one time in five, otherwise 1 to ``+passes`` passes, and
0 to 20 zero bit-planes. Each pass adds 0 to 30 bytes, or 100 to 3,000 one
time in twenty. A pass ends a codeword segment where the style flags put the
end: the last pass always, every pass under terminate-all, and under bypass
pass 9 and, from pass 10 on, every refinement and cleanup pass. Hull points
are chosen at random with falling slopes. The code bytes are random, with
every third byte 0xFF in one block of four, and keep the lane's rules: no
0xFF is followed by a byte above 0x8F, and no pass ends on 0xFF. The pass
table is written in the layout of section 9 of the encoder specification.
With ``+ones=1`` every pass adds 2^k - 1 bytes (k from 1 to 6), so that
length fields of one bits fill header bytes with 0xFF.

The table stride holds the longest table of the tile or of ``+passes``
passes, or of ``+table_passes`` passes when that is larger. The encoder
sizes its stride from the largest Mb + s of the tile (section 9 of the
encoder specification), so ``+table_passes=31`` gives the 272-byte tables
of 8-bit components with two guard bits, whose pass-table heads are not cut
by the stride.

3.3 Budgets
-----------

With ``+budgets=1`` the lossless size of the tile is found first, and the
cumulative budgets are made from it in one of the kinds below, chosen at
random or by ``+budget_kind``. Budgets are then raised where needed so that
they never fall from one layer to the next.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Kind
     - Budgets
   * - 0
     - First budget of 1 to 6 bytes, below the tile's headers, later ones
       loose
   * - 1
     - Loose, with the last layer's budget above the lossless size
   * - 2
     - Tight, every layer between 85% and 100% of the lossless size
   * - 3
     - Close pairs: a first budget of 10% to 70%, each later one above the
       one before by up to twice the empty-packet bytes of a layer plus four
   * - 4 to 9
     - Loose: rising shares of the lossless size, some layers without a
       budget, the last layer with one half of the time

The directed tiles 9 to 13, 16 and 17 (section 3.5) get fixed budgets, some taken from
the model's exact total at the points that the bisection must choose.

3.4 Fill Records
----------------

With ``+chain=0`` and ``+budgets=1`` the rate stage is not run. The model
allocates the tile, and the testbench sends ``hd_t2`` the model's thresholds,
``every_pass`` set for the layers after the last budget, and one fill record
for every block whose point in a searched layer differs from its threshold
point or ends inside a pass. The records of a layer are sent in the order of
that layer's packets, with random gaps, before the allocation. They are
driven at the falling clock edge.

3.5 Directed Tiles
------------------

The directed tiles of ``+directed`` are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Value
     - Tile
   * - 1
     - One 4 x 4 block of ``+passes`` passes of 1 to 3 bytes and no zero
       bit-plane. With 148 passes the header starts with 0xFF and the next
       byte with a stuffed zero bit.
   * - 2
     - One block with one pass of 2,047 bytes. The header is EF F7 FF
       followed by 0x00.
   * - 3
     - A 1,024 x 1,024 tile of 4,096 blocks of 16 x 16 and 5,461 tag-tree
       nodes.
   * - 4
     - Two blocks in one precinct, whose header bits are chosen so that the
       first block's codes end on bit 24, which completes the byte 0xFF.
       The second block's codes start behind the stuffed bit. The header
       starts E1 BE FF 6A.
   * - 5
     - One block under terminate-all with segments of 5, 200, 3, 1,000, 2
       and 40 bytes over three layers, so Lblock grows from 3 to 8 and then
       to 10 in contributions of several segments.
   * - 6
     - One block of ``+passes`` passes under terminate-all, each its own
       segment. With 148 passes, the most that the specification allows,
       the contribution carries 148 lengths.
   * - 7
     - Random geometry, three layers, SOP and EPH, and no pass in any
       block. Every packet is SOP, 0x00 and EPH.
   * - 8
     - A 96 x 48 tile of 18 blocks in 18 precincts with SOP and EPH, so an
       empty packet holds 9 bytes, and budgets of 10,000 and 10,100 bytes.
       The first layer's effective budget is 9,938 bytes.
   * - 9
     - A 32 x 24 tile of 48 blocks in one packet with SOP and EPH. Every
       block has a first pass of 20 bytes, which layer 0 takes exactly.
       Block 0 then has 1,000 bytes at a high slope and block 47 a pass of
       9 bytes at a lower one, so the layer-1 packet is empty at the
       bisection result and only fill step 1 can add block 47, with the
       whole cost of a non-empty packet. Layer 1 has room for it and 40
       bytes more.
   * - 10
     - A 32 x 32 tile at one level, with one precinct a resolution. The 16
       LL blocks take 20 bytes in the bisection, HL block 16 has a pass of
       1,000 bytes at a higher slope than HH block 54's single pass of 9
       bytes, and layer 0 has 60 bytes of room, so fill step 1 first
       includes block 54 in layer 0 of an empty packet.
   * - 11
     - Tile 10 with twelve layers. Layers 0 to 9 end exactly at their
       budgets, so block 54 is first included by fill step 1 in layer 10,
       after ten empty layers of its packet.
   * - 12
     - A 16 x 16 tile at one level with 8 x 8 blocks and a budget of 3,000
       bytes. The LL block, first in canonical order, has 120 passes of 2 to
       4 bytes at low slopes. The HL block has 1,500 bytes, then a pass of
       3,000 bytes that the bisection cannot take, which fill step 2 must
       cut to reach 97%.
   * - 13
     - A 1 x 6 tile of three components at one level, LRCP, EPH, and
       budgets of 33, 38 and 72 bytes, so the first two layers are
       impossible and the third has four bytes of room.
   * - 14
     - The shape of the top-level tile ``cover_layers_16.t0``: a 20 x 20
       tile of one component at two levels, 8 x 8 blocks (16 blocks, one
       precinct a resolution) and sixteen layers, with random blocks. It
       has no budget unless ``+budgets=1`` is given, which sets sixteen
       budgets 0.4 octaves apart below 95% of the lossless size, as in
       ``perf_lossy``. The rate stage must end after layer 15, whose layer
       number is the last value of its 4-bit counter.
   * - 15
     - The shape of the top-level tile ``c2_0.t0`` of ``constrained_s2``: a
       10 x 26 tile of three components at 1, 1 and 5 levels, code blocks
       of 4 x 16, 8 x 64 and 32 x 8, styles 0x2C, 0x00 and 0x25, random
       precinct sizes, RPCL with SOP, one layer and a tile-part a
       resolution, with random blocks. The budget kind comes from
       ``+budget_kind``.
   * - 16
     - An 8 x 8 tile at one level with 4 x 4 blocks and three layers. The
       LL block (300 bytes) and the LH block (200 bytes) are taken in layer
       0 exactly. The HL block has a first pass of 3,000 bytes at a low
       slope, then 50 bytes, and layer 1 has 1,000 bytes of room, so fill
       step 2 cuts the first pass of a block not yet included. Its trial
       codes the resolution-1 packet a second time in a row.
   * - 17
     - One 4 x 4 block and two layers. Layer 0 takes its first pass of
       2,100 bytes, so Lblock is 12. Layer 1 has room for 0x1FE bytes of
       the 600-byte second pass, whose header is then 16 bits with the
       length field last. Trial 1 overshoots, the count 0x1FF ends the
       header on 0xFF and overshoots by one byte again, and 0x1FE fits on
       the third trial. No code byte before these counts is 0xFF.
   * - 18
     - A 47 x 33 tile of three components after the top-level
       ``mid_constrained_s2`` tile ``c2_0.t0`` (CPRL with SOP, a tile-part a
       component, one budgeted layer, levels 1, 3 and 3, terminate-all in
       components 1 and 2, 8 x 8 precincts). One block in 16 lies inside an
       ROI with Mb + s of 48 to 50, the others 1 to 10 planes below it.
   * - 19
     - Tile 18 with 8 x 8 blocks and one block in four inside the ROI, so
       its passes exceed the pass cache.
   * - 20
     - A 128 x 128 tile of one component at three levels with 16 x 16
       blocks and one precinct a resolution, so its packets hold 1, 3, 12
       and 48 blocks. Every block has one pass of 20 to 60 bytes at slope
       60,000, above the first bisection threshold, and the one layer has
       a budget 1,000 bytes above the lossless size, so every threshold
       sweep after the first has no window to scan.
   * - 21
     - A 32 x 32 tile of one component with no levels, 4 x 4 blocks and one
       layer without a budget, after the top-level ROI tile whose
       pass-table load the rate stage's bound covers. The upper five block
       rows have Mb + s of 37 and the others Mb of 18, every block has
       three zero bit-planes (block 0 has four), so the tile holds 5,029
       passes. With ``+passes=109`` the table stride is that of the
       top-level tile, 896 bytes.
   * - 22
     - A 1 x 8 tile of four components at five levels, 4 x 4 blocks, one
       precinct a resolution and one layer without a budget, LRCP. Its
       samples alternate between 0 and 255 down the column, which leaves
       only the level-1 LH coefficients, all 255. That block of each
       component has 22 passes and two zero bit-planes. The other three
       blocks of a component (LL and the LH blocks of levels 2 and 3) have
       none, and every other band is empty, so N = 16 and Q = 88. With
       ``+passes=31`` the tables are 272 bytes apart, as in the encoder.

3.6 Tiles Far from the Origin
-----------------------------

``+grid`` places the tile on the reference grid away from the origin. The
descriptor then carries its own image and tile grid, and the testbench
checks that the model's tile bounds equal its own. Values 1 to 6 are one
8-bit component with 4 x 4 blocks and one layer in the order of ``+prog``
(LRCP by default), as listed below. ``+levels`` replaces their levels.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Value
     - Tile
   * - 1
     - A 4 x 4 tile without levels from x = 0x40007 (Xsiz 0x4000B, XOsiz
       0x40007, XTOsiz 0x40003, XTsiz 16) with 16 x 16 precincts, so its
       blocks are the second and third of precinct 0x4000
   * - 2
     - Tile 1 in y
   * - 3
     - A 4 x 4 tile at one level with 4 x 4 precincts from x = 0xFFFFFFFB
       (Xsiz 0xFFFFFFFF, XOsiz 0xFFFFFFFB, XTOsiz 0xFFFFFFF7, XTsiz 8), so
       its last code blocks end at the last cell of the grid
   * - 4
     - Tile 3 in y, without levels
   * - 5
     - A 31 x 8 tile of 8 x 8 blocks in tile column 15 of 16 (Xsiz
       0xFFFFFFFF, XOsiz 0xFFFFFE05, XTOsiz 0xFFFFFE00, XTsiz 0x20), from
       0xFFFFFFE0 to the end of the grid
   * - 6
     - Tile 3 without levels at the corner of the grid in x and y
   * - 7
     - Random tiles of section 3.1 moved on the 32-bit grid: in each
       direction a sixth each just below a multiple of 2^16, of 2^20, of
       2^30 and of 2^31 so that the tile crosses it, against the end of the
       grid, and anywhere. The tile grid starts up to 64 samples before the
       tile.

4. Checks
=========

Every check stops the test at its first failure with a ``TEST FAILED``
line, except the two clock bounds (sweep clocks and rate stage clocks). A
missed bound prints an ``ERROR`` line and fails the test at its end, so the
model comparisons after it still run. The checks are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Allocation
     - Every-pass flag and threshold of every searched layer equal the
       model's, and the impossible-budget flag of the completion and the
       allocation equal the model's
   * - Dry run
     - Tile-part count and the packet bytes of every tile-part equal the
       model's
   * - Packets
     - Every byte equals the model's, in order, checked as it arrives, and
       every tile-part starts where the model's does
   * - Markers
     - No 0xFF is followed by a byte above 0x8F outside the SOP segment
       (whose ``Nsop`` can hold 0xFF) and EPH, and no tile-part ends on 0xFF
   * - Tile-part plan
     - The plan of ``hd_pkt_if`` comes once a tile, with the tile's token,
       before its first packet byte. Every beat flagged ``part_start``
       starts where the plan's sizes put a tile-part, no other beat does,
       no beat crosses a tile-part start, and the plan's sizes add up to
       the bytes of the stream. This holds the real header sizes of
       ``hd_t2`` to the dry-run sizes of ``hd_rate`` without the model.
   * - Budgets
     - The model's allocation holds the budget of every layer that is not
       impossible
   * - 97% rule
     - With ``+fill_check=1``, every budgeted layer whose lossless size is
       larger reaches 97% of its budget, or lies in a case of the fill
       table of the encoder specification, section 10.1. The case and the
       model's reason are printed for each such layer and counted by case.
       A layer in no case of the table fails the test.
   * - Fill step 1 bound
     - With ``+bound_check=1`` the model dry-runs every candidate of fill
       step 1 and stops when the exact growth of the accepted moves with
       the candidate exceeds the sum of their byte bounds. The fall-backs
       of the exact check, which a correct bound never reaches, are
       counted.
   * - Directed tiles
     - The header bytes, Lblock, packet shapes and layer sizes given in
       section 3.5. For tiles 16 and 17 the model's cut block, the kept
       count and the number of cut trials (at least two and three), and
       each trial's total recomputed as the kept total less the trial
       packet's kept bytes plus its bytes at the trial count
   * - Fill records
     - Through the chain, the rate stage's fill records of a tile equal, in any order, one record for every block
       whose model point in a searched layer is not its threshold point
   * - Headers with 0xFF
     - Packet headers of budgeted layers holding an 0xFF byte outside SOP
       and EPH are counted. With ``+ff_headers=1`` a test without one fails
   * - Sweep clocks
     - On directed tile 20, the rate stage runs 16 threshold sweeps, and
       each after the first takes at most N_B + 2 N_P + 25 clocks from its
       start to its total, for the tile's N_B blocks and N_P packets (the
       target cost of the rate stage datasheet, section 1.3)
   * - Rate stage clocks
     - With ``+rate_bound=1``, the rate stage's clocks of a tile, from the
       job's acceptance to its result, are held to the bound of the
       encoder specification, section 10.6, and printed with N, Q, L and
       whether the tile is within the pass cache. The rate stage's reads
       are reported too, from its first address to its last beat, with
       their bursts and beats, and so are the clocks from its first read
       address to the packet stage's
   * - Pass cache
     - With ``+within_cache=1`` a tile of more than 8,192 passes fails the
       test
   * - Read port
     - ``ARADDR`` 16-byte aligned, at most 16 beats, no burst across 4 KB,
       ``RREADY`` never low with read data
   * - Watchdog
     - The test fails after ``+limit`` clocks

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
   * - ``+tiles=N``
     - 4
     - Tiles run
   * - ``+chain=0``
     - 1
     - ``hd_t2`` alone, with random thresholds and every-pass flags, or
       with the model's allocation and fill records under ``+budgets=1``
   * - ``+passes=N``
     - 40
     - Largest pass count of a block
   * - ``+comps=N``, ``+style=N``, ``+prog=N``, ``+sop=N``, ``+eph=N``,
       ``+tp=N``
     - random
     - Fixed component count, style flags, progression, SOP, EPH and
       tile-part split
   * - ``+budgets=1``, ``+budget_kind=N``
     - 0, random
     - Budgeted layers and their kind (section 3.3)
   * - ``+fill=0``
     - 1
     - Model allocation without the fill steps, for a rate stage that has
       none yet
   * - ``+fill_check=1``
     - 0
     - Fail on a layer below 97% of its budget
   * - ``+directed=N``
     - 0
     - Directed tile of section 3.5
   * - ``+grid=N``
     - 0
     - Tile far from the origin of section 3.6
   * - ``+every=N``
     - random
     - Every-pass flag of every layer with ``+chain=0``
   * - ``+stall=P``, ``+latency=N``
     - 30, 20
     - Percent of stalled clocks on every channel, largest read latency
   * - ``+exact=1``
     - 0
     - Every burst answered exactly ``+latency`` clocks after its address
   * - ``+bursts=N``
     - none
     - At most N bursts of a client open, and the address a clock later,
       as port B's read arbiter gives them (N = 8 for the encoder)
   * - ``+reset_tile=N``, ``+reset_delay=N``
     - none, 3000
     - Reset in the middle of tile N after the given clocks, then the tile
       again
   * - ``+model_only=1``
     - 0
     - Model and checks of section 4 that need no RTL, without the units
   * - ``+levels=N``, ``+layers=N``
     - random
     - Fixed levels of every component and layer count
   * - ``+ones=1``
     - 0
     - Pass lengths of 2^k - 1 bytes (section 3.2)
   * - ``+ff_headers=1``
     - 0
     - Fail when no header of a budgeted layer holds 0xFF
   * - ``+records_check=0``
     - 1
     - No comparison of the rate stage's fill records with the model
   * - ``+bound_check=0``
     - 1
     - No dry run of each fill step 1 candidate
   * - ``+small_tiles=1``
     - 0
     - Small random tiles (section 3.1)
   * - ``+table_passes=N``
     - 0
     - Passes that the table stride holds at least (section 3.2)
   * - ``+within_cache=1``
     - 0
     - Fail on a tile beyond the pass cache
   * - ``+limit=N``
     - 4,000,000
     - Watchdog in clocks

6. Tests
========

The tests of ``tests.list`` are listed below. They run with
``make test T=t2``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Content
   * - ``t2_chain_*``, ``t2_position_s9``
     - Dry run then real run over random tiles, every order, SOP, EPH,
       tile-part split and unaligned origins
   * - ``t2_direct_*``
     - ``hd_t2`` alone with random thresholds and every-pass flags, so
       blocks enter in later layers and segments span layers
   * - ``t2_stuff_first_s6``, ``t2_stuff_last_s7``
     - Directed tiles 1 and 2
   * - ``t2_reset_*``
     - Reset during the rate stage, during a body and in the first clock
       of a tile, then the tile again
   * - ``t2_full_tile_s13``
     - Directed tile 3
   * - ``t2_budget_s15``, ``t2_budget_stall_s16``,
       ``t2_budget_impossible_s17``, ``t2_budget_reset_s19``,
       ``t2_four_comps_budget_s22``
     - Budgeted tiles with both fill steps, stalls, impossible first
       budgets, a reset in the rate stage and four components: thresholds,
       flags, every budget and every byte against the model
   * - ``t2_four_comps_*``
     - Four components
   * - ``t2_budget_fill_s18``, ``t2_budget_loose_s23`` to
       ``t2_budget_prog_s31``
     - Budgeted tiles with both fill steps and the 97% rule: random, loose,
       tight, close pairs, last budget above the lossless size, a first
       budget below the headers with SOP and EPH, random style flags,
       terminate-all, bypass, and every order with SOP and EPH
   * - ``t2_budget_pair_s32``
     - Directed tile 8
   * - ``t2_ff_boundary_s33``
     - Directed tile 4
   * - ``t2_lblock_termall_s34``, ``t2_lblock_termall_chain_s35``
     - Directed tile 5, with testbench thresholds and through the chain
   * - ``t2_max_passes_termall_s36``
     - Directed tile 6 with 148 passes
   * - ``t2_empty_packets_s37``
     - Directed tile 7
   * - ``t2_styles_s38``
     - Random style flags and up to 60 passes through the chain
   * - ``t2_fill_s39`` to ``t2_fill_styles_s45``
     - ``hd_t2`` alone with the model's allocation and fill records (section
       3.4): random, tight, close pairs, a first budget below the headers
       with SOP and EPH, terminate-all, bypass, random style flags
   * - ``t2_fill_lrcp_s46`` to ``t2_fill_cprl_s50``
     - The same, one progression order each, with SOP, EPH and tile-part
       split where the order allows
   * - ``t2_fill_pair_s51``
     - Directed tile 8 with ``hd_t2`` alone
   * - ``t2_one_pass_s52``, ``t2_one_pass_stall_s53``
     - ``hd_t2`` alone with blocks of one pass and every pass in every
       layer: directed tile 3 without stalls, and random tiles with stalls
   * - ``t2_empty_between_s54``, ``t2_empty_between_s55``
     - Every pass in every layer, RPCL and CPRL with SOP and EPH, so that
       the empty packets of later layers sit between full ones
   * - ``t2_read_stall_s56``, ``t2_read_stall_sop_s57``
     - Random thresholds with 50% to 60% stalls and read latency up to 100
       clocks, the second with SOP, EPH and up to 60 passes
   * - ``t2_fill_empty_packet_s58``, ``t2_fill_first_inclusion_s59``,
       ``t2_fill_late_inclusion_s60``, ``t2_fill_small_passes_s62``,
       ``t2_impossible_layers_s63``
     - Directed tiles 9 to 13
   * - ``t2_fill_late_inclusion_direct_s61``
     - Directed tile 11 with ``hd_t2`` alone
   * - ``t2_budget_parts_lrcp_s64`` to ``t2_budget_parts_cprl_s68``
     - Budgeted tiles with tile-part split, one progression order each
       (PCRL without split)
   * - ``t2_budget_rpcl_levels_s69``
     - RPCL with tile-part split, three components of five levels and one
       tight budgeted layer
   * - ``t2_layers16_s72``, ``t2_layers16_budget_s73``
     - Directed tile 14 (sixteen layers), without budgets, and with sixteen
       budgets, LRCP with tile-part split (sixteen tile-parts), SOP and EPH
   * - ``t2_constrained_rpcl_s74``, ``t2_fill_constrained_rpcl_s75``
     - Directed tile 15 with a tight budget and up to 60 passes, through
       the chain and with ``hd_t2`` alone
   * - ``t2_budget_termall_ff_s76``, ``t2_budget_bypass_ff_s77``
     - Budgeted terminate-all and bypass tiles with pass lengths of one
       bits, so that header bit stuffing decides the sizes
   * - ``t2_cut_first_inclusion_s78``, ``t2_cut_first_inclusion_sop_s80``
     - Directed tile 16, the second with SOP, EPH, 50% stalls and 60-clock
       read latency
   * - ``t2_cut_stuffed_header_s79``, ``t2_cut_stuffed_header_direct_s81``
     - Directed tile 17 through the chain and with ``hd_t2`` alone
   * - ``t2_roi_cost_s76``
     - Directed tile 18 with the rate-stage clock bound
   * - ``t2_stream_budget_s77``, ``t2_stream_cost_s78``
     - Directed tile 19 beyond the pass cache, byte-exact, and with the
       clock bound at two passes a beat (a known failure)
   * - ``t2_roi_load_s82``
     - Directed tile 21 with the rate-stage clock bound, port B answering
       exactly 100 clocks after each address with eight bursts open
   * - ``t2_load_short_l1`` to ``t2_load_short_l100``
     - Directed tile 22 with the rate-stage clock bound, port B answering
       exactly 1, 2, 4, 8, 24 or 100 clocks after each address with eight
       bursts open
   * - ``t2_load_sweep_l1_s401`` to ``t2_load_sweep_l100_s411``,
       ``t2_load_budget_l1_s412`` to ``t2_load_budget_l100_s420``
     - Small random tiles within the pass cache with blocks of up to 4 or
       8 passes in 272-byte tables, held to the rate-stage clock bound at
       the latency in the name under the same port B, without and with
       budgets
   * - ``t2_cut_trials_s79``
     - Directed tile 12 with budgets of 4,388 to 4,400 bytes, so that a cut
       is kept at its third trial (design review V5)
   * - ``t2_rate_sweep_bound_s76``
     - Directed tile 20 and its sweep clocks (design review V1), a known
       failure while each packet is walked twice
   * - ``t2_grid_precinct_x_s82`` to ``t2_grid_last_column_s86``
     - Grid tiles 1 to 5
   * - ``t2_grid_last_block_x0_s93``, ``t2_grid_last_block_y1_s94``
     - Grid tile 3 without levels and grid tile 4 at one level
   * - ``t2_grid_corner_rpcl_s87``, ``t2_grid_corner_pcrl_s88``,
       ``t2_grid_corner_cprl_s89``
     - Grid tile 6 in RPCL, PCRL and CPRL
   * - ``t2_grid_far_s90``, ``t2_grid_far_direct_s91``,
       ``t2_grid_far_budget_s92``
     - Grid tiles 7 through the chain, with ``hd_t2`` alone and with
       budgets and the 97% rule

The ``regress.list`` of the folder (``make regress``) holds longer seeds of
the budgeted kinds, sixteen budgeted layers (``t2_budget_layers16_s70``,
``t2_budget_layers16_s71`` and two more), tile-part split in every order,
``hd_t2`` alone with the model's records and the directed tiles 9 to 13.
It also holds ``t2_rg_load_sweep_*`` and ``t2_rg_load_budget_*``, five
seeds of the small tiles at each latency of 1, 2, 4, 8, 16, 24, 32, 48, 64,
80 and 100 clocks, three without budgets and two with.

7. Results
==========

The reference model allocates by the encoder specification, section 10,
with up to four trials a fill step 2 cut. The folder's list was run on
commit 9fbaebd, the model with that cut rule, and the lines added after it
on the commit that adds them. The results are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Tests
     - Result
     - Note
   * - ``t2_chain_s1`` to ``t2_fill_constrained_rpcl_s75`` (73 lines)
     - pass
     - 
   * - ``t2_budget_termall_ff_s76``, ``t2_budget_bypass_ff_s77``
     - pass
     - 67 and 4 headers of budgeted layers held 0xFF
   * - ``t2_cut_first_inclusion_s78``, ``t2_cut_first_inclusion_sop_s80``,
       ``t2_cut_stuffed_header_direct_s81``
     - pass
     - 
   * - ``t2_cut_stuffed_header_s79``
     - pass
     - Run again on commit b15dcbc
   * - ``t2_roi_load_s82``
     - pass
     - Rate stage 4,931 clocks against the bound of 5,537 on commit
       d0e009d, its reads 3,342 clocks from the first address to the last
       beat, in 218 bursts of 2,591 beats (5,041 clocks, 210 bursts on
       commit b15dcbc)
   * - ``t2_load_short_l1`` to ``t2_load_short_l100``
     - pass
     - Rate stage 738 clocks at L = 1, 2, 4, 8 and 24 and 769 at L = 100,
       against the bounds of 882, 884, 888, 896, 928 and 1,080, on commit
       d0e009d. At L = 2 the load reads 66 beats in 20 bursts, from clock
       5 to clock 77 of the stage. On commit b15dcbc the lines failed at
       1,026 to 1,220 clocks.
   * - ``t2_load_sweep_l1_s401`` to ``t2_load_sweep_l100_s411``
     - pass
     - 66 tiles on commit d0e009d, at most 83.7% of the bound (8 lines
       failed on commit b15dcbc, with 13 tiles over the bound by up to
       16.5%)
   * - ``t2_load_budget_l1_s412`` to ``t2_load_budget_l100_s420``
     - pass
     - 36 tiles on commit d0e009d, at most 57.9% of the bound

The ``t2_rg_load_*`` lines of ``regress.list`` were run with
``scripts/run_tests.py --list regress.list`` on commit d0e009d. All 55
lines pass, and no tile of the 396 is over the bound, at most 80.6% of it
without budgets and 72.6% with. On commit b15dcbc 46 tiles were over the
bound, by up to 15.5%, and 24 lines failed.

Each tile line of a log ends with the packet stage's clocks, from the job
handshake to the last packet byte, and the last lines give their sum over
the test. The packet stage datasheet, section 7, lists the sums of the
largest tests.

8. Not Checked
==============

The ports show the dry run's sizes only per tile-part, so a real packet
header is held to its dry-run size only through the tile-part plan and the
model. The rate stage's trial totals are not seen at its ports, so a cut is
checked through the kept count in its fill record, the dry-run sizes and
the packet bytes, and the number of trials only in the model. The rate
stage's clocks are held to their bound only in tests with
``+rate_bound=1``. The port interval of the encoder specification, section
10.6, from the rate stage's first read to the packet stage's first read, is
printed and not checked, because here it holds the testbench's own clocks
between the rate stage's result and the packet stage's job instead of the
encoder's job load. The top-level tests check it.
