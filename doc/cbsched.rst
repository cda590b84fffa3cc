===============================
Hoddesdon-J2K Block Scheduler
===============================

1. Design
=========

``hd_cbsched`` turns the block-row reports of ``hd_quant`` into code blocks,
gives each block to a lane, reads the block's coefficients into the lane's
block buffer, and retires the blocks in the order in which it dispatched
them. It holds up to three tiles, one for each work-area slot, so that the
reports of a tile are counted even while an earlier tile is still being
coded, and ``hd_quant`` never waits on the coding stage.

A block passes through four owners: the scheduler, which holds it until a
lane has room; one lane, from assignment to completion; the reorder buffer,
until every earlier block has retired; and none, once it has retired. Up to
32 blocks are in flight. ``done_coding`` is offered when the last block of a
tile retires. Blocks of the next tile are dispatched while the last blocks of
the current tile are still coding.

2. Ports
========

The ports of ``hd_cbsched`` are listed below.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - input
     - Clock and synchronous reset, active low
   * - ``flush``
     - input
     - Drops every tile held (section 7)
   * - ``job``
     - ``hd_job_if.unit``
     - Tile job, offered together with the front stage's
   * - ``rowrdy``
     - ``hd_rowrdy_if.dst``
     - Block-row reports, always accepted
   * - ``axi``
     - ``hd_axi_rd_if.client``
     - Port A read client, ID 1
   * - ``lanes``
     - ``hd_lane_if.sched`` [``NUM_CODERS``]
     - Fill, start and completion of each lane
   * - ``done``
     - ``hd_done_if.unit``
     - ``done_coding`` to ``hd_ctrl``

The parameters are listed below.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_CODERS``
     - 16
     - Lanes
   * - ``CB_MAX_LOG2``
     - 6
     - Largest code-block exponent of the build

3. Tiles and Readiness
======================

A job is taken when the context of its slot is free and no band setup is
running. The band setup walks the 64 bands of the tile (four components of
16 bands each) in 14 clocks a band and writes, for every band, the index of
its first block, its Mb and its log weight W_b. The weights come from the
tables of ``hd_dist_tables_pkg``, as the encoder specification defines them.

The walk takes about 900 clocks but never holds dispatch back for the
whole of it. A band's block rows can be expanded as soon as the band's entry
is in the table, one clock after its write, so the first bands of a tile are
dispatched while the walk writes the later ones. The job is normally taken
together with the front stage's, long before the first report of the tile.

Every report adds one to a counter of ready block rows for its slot and
band. Because the rows of one band become ready in order, the counter and a
count of rows already expanded are enough to know which block row comes
next. Reports are counted whether or not the tile's setup has finished.

4. Dispatch
===========

The oldest tile that still has blocks to dispatch is served. Its lowest
numbered band with a ready block row is taken, and the block row is expanded
into blocks from left to right. The expansion finds the band bounds, the
block exponents after precinct clipping and the block-row bounds, and forms
the block index and the code and table addresses by shift and add. It then
emits one block every third clock. Each block gets a reorder-buffer entry
and its descriptor is stored by entry. Blocks are numbered in this dispatch
order, which is the order of retirement.

Band and block bounds are 32-bit reference-grid values. The grid cell of
the last block of a band at the top of the grid ends at 2^32, so a cell end
is formed in 33 bits before it is clipped to the band end, which is at most
2^32 - 1.

The descriptor fields follow from the tile as listed below.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``index``
     - k, numbered as the encoder specification, section 1.1
   * - ``width``, ``height``
     - Block size after clipping to the band
   * - ``xcb``
     - Row stride exponent of the lane buffer, xcb' but at least 2
   * - ``mb``, ``log_weight``
     - Mb and W_b of the band
   * - ``roi_shift``, ``style``, ``irreversible``
     - The component's values
   * - ``coef_addr``
     - ``layout.base + k * layout.coef_stride``
   * - ``code_addr``, ``code_area``
     - ``layout.code_base + k * layout.code_stride``, ``layout.code_stride``
   * - ``table_addr``
     - ``layout.table_base + k * layout.table_stride``

Each lane has a queue of two blocks. A block goes to the lane with the fewest
assigned samples (width times height, summed over the lane's queue) among the
lanes with a free entry, the lowest index on a tie. The choice is made in two
clocks, so the loads compared are those of the clock before the assignment.
A completion in between can only lower a load, so the chosen lane always has
room.

5. Fetch and Start
==================

The entries of a lane queue are started in order. Entries already started
wait for their completion, and the first entry not yet started is the
lane's next block. When the lane reports ``idle`` and its next block has not
been fetched, the block is read from the coefficient area into the lane's
block buffer. A lane raises ``idle`` when its passes have finished reading
the block buffer, so the next block is fetched while the MQ coder, the hull
and the writer of the lane still finish the previous one, and a lane may
hold two started blocks.

The lane reads row r of its buffer from beat r * 2^(xcb - 2), so every row
must start on a beat. For xcb' of 2 or more, beat j of the block area goes to
``fill_addr`` j. A block as wide as its row stride is read as one run of
``height * 2^xcb' / 4`` beats, and a narrower block is read row by row,
``ceil(width / 4)`` beats a row, which skips the unused part of each row.

A block with xcb' of 0 or 1 has its rows packed four or two to a beat in the
coefficient area. It is read one beat a row: row r is a burst of one beat at
the beat that holds it, its words are moved down to word 0, and it goes to
``fill_addr`` r. The lane is given the descriptor with ``xcb`` 2, a row
stride of one beat. Such a block of h rows costs h bursts, so with eight
bursts outstanding its fetch takes about h / 8 read latencies. It occurs only
with precincts one or two samples wide.

Bursts are at most 16 beats and never cross a 4 KB boundary. Up to eight
bursts are outstanding, which covers a 100-clock read latency with full
bursts. The data goes straight to the lane buffer, which is always free, so
``ARVALID`` never waits for room and ``RREADY`` is always high.

After the last beat of the block the lane is offered ``start_valid`` with the
descriptor, which the lane takes when it can start. ``blk`` changes only when
the next fetch begins, so the lane must capture the descriptor at the start
handshake. The lane signals completion with ``done_valid``, in start order,
which is always accepted. The oldest started block then leaves the queue for
the reorder buffer.

6. Retire and Tile Completion
=============================

The reorder buffer retires its head block when that block has completed, one
block a clock. A tile is complete when its last report has arrived, all its
block rows have been expanded, and every block dispatched for it has
retired. ``done_coding`` then carries the tile's token, result ``OK`` and the
``AREA_OVERFLOW`` flag if any of its blocks reported it. Tiles complete in
the order in which their jobs were taken.

7. Reset and Flush
==================

While ``rst_n`` is low, ``job.ready``, ``rowrdy.ready``, ``ARVALID``,
``RREADY``, every lane output and ``done.valid`` are low. A flush drops every
tile, every counter and every block in flight. A read address already offered
stays up until it is taken, and read data that arrives during the flush is
accepted and dropped. No job is taken during a flush.

In the encoder the arbiter answers every address offered during a flush, so
no address is left when the flush ends. The fetch engine does not rely on
this. An address still offered when ``flush`` falls is marked stale. It is
sent when the port takes it, its data is accepted and dropped, and the rest
of that block is not read. No new block is fetched until the stale address
has been taken.

8. Checks
=========

The bound checker ``hd_cbsched_chk`` asserts the rules below, each as a
clocked property of one expression and again as a sequence for simulation.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - ``a_lane_owner``
     - A block is in exactly one lane queue when it is lane-owned, else in
       none
   * - ``a_sched_owner``
     - A block is scheduler-owned exactly when it is the block waiting for a
       lane
   * - ``a_window``
     - A block is owned exactly when its entry lies between head and tail
   * - ``a_owner_step``
     - An owner changes only from free to scheduler, lane, reorder buffer and
       back to free
   * - ``a_complete_once``
     - A completion takes a lane-owned block, so a block completes once
   * - ``a_retire_head``
     - Only the completed head block retires
   * - ``a_least_loaded``
     - The chosen lane has the fewest samples, lowest index on a tie
   * - ``a_started``
     - The started entries of a lane queue never outnumber its entries
   * - ``a_fill_idle``
     - A lane buffer is written only while the lane is idle

9. Verification
===============

The unit test in ``dv/unit/cbsched`` uses six stub lanes with random coding
times, tiles of one to four components, random report orders (each band's rows in order, bands interleaved)
and a read slave with a latency of 100 to 120 clocks. Up to nine tiles run
back to back with three in flight. It checks that every block starts exactly
once with the descriptor of a specification model, that the lane buffer holds
the block's coefficients at the row stride of the descriptor's ``xcb``, that no block is read before its row was reported,
burst alignment, length, the 4 KB rule and the outstanding limit, that tiles
complete in order after all their blocks, and the area flag. Reset and flush
are applied in the middle of traffic. The least-loaded rule and the
ownership rules are checked by the bound checker.

The tests in ``tests.list`` were run with ``scripts/run_tests.py --only
cbsched`` and pass. The results are listed below.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
     - Result
   * - ``cbsched_rand_s1``, ``cbsched_rand_s2``
     - Four tiles, blocks of the next tile start before the current tile
       completes
     - pass
   * - ``cbsched_fast_s3``
     - Coding times of 1 to 20 clocks
     - pass
   * - ``cbsched_skew_s4``
     - Coding times of 1 to 3,000 clocks
     - pass
   * - ``cbsched_tiles_s5``
     - Nine small tiles
     - pass
   * - ``cbsched_large_s6``
     - Tiles up to 160 x 160, the reorder buffer fills
     - pass
   * - ``cbsched_reset_s11``, ``cbsched_reset_early_s13``
     - Reset in mid-traffic
     - pass
   * - ``cbsched_flush_s12``, ``cbsched_flush_s18``
     - Flush in mid-traffic
     - pass
   * - ``cbsched_big_s7``
     - Blocks up to 64 x 64 in tiles up to 200 x 200
     - pass
   * - ``cbsched_release_s8``
     - Stub lanes raise ``idle`` when their passes end and complete later,
       at least one beat is filled while its lane finishes a block
     - pass
   * - ``cbsched_pipelined_s9``
     - As above, and a lane starts its next block before the previous one
       completes, at least one lane holds two started blocks
     - pass
   * - ``cbsched_pipelined_flush_s19``
     - Flush in mid-traffic with pipelined stub lanes
     - pass
   * - ``cbsched_flush_offered_s20``
     - The slave takes no address around a flush, so the flush ends with a
       block address offered. That burst is answered later with a marker
       word, which must reach no lane, and the next tiles must complete
       normally.
     - pass
   * - ``cbsched_walk_s10``
     - Reports every few clocks, at least one block row is expanded while
       its own tile's band walk still runs
     - pass
   * - ``cbsched_narrow_s21``
     - 64 tiles 7 samples wide and 1 to 64 rows high, four components with
       xcb' of 0 to 3, so blocks 1 to 4 wide start at every height from 1
       to 64
     - pass
   * - ``cbsched_top_x_s22``, ``cbsched_top_y_s23``, ``cbsched_top_xy_s24``
     - Tiles ending at most eight samples below 2^32 - 1 in x, in y or both,
       with components of no levels, at least one block cell ending at 2^32
       in each direction tested
     - pass
   * - ``cbsched_far_s25``
     - 16 tiles at random places on the whole 32-bit grid, a quarter of the
       edges within 200 samples of its top
     - pass

The proofs of ``make formal-cbsched`` (k-induction, a bounded check of 22
clocks and the cover task) were run with the one-beat-a-row fetch and pass.
They let a flush end with a read address still offered, which the fetch
without the stale mark fails at depth 20. Their lane model starts one block
at a time, so a lane with two started blocks is covered by
``cbsched_pipelined_s9`` only. Before the one-beat-a-row fetch,
``cbsched_narrow_s21`` failed with a block buffer mismatch, and the other
tests passed only because their model read the buffer at the packed stride.

The suite builds the testbench with six lanes. Before the lane overlap and
the dispatch during the band walk were added, the tests were also run with
four and with sixteen lanes (``-GCODERS=4`` and ``-GCODERS=16``) and passed.
They were not run again with those lane counts since. With sixteen lanes the
two-entry queues alone can hold all 32 blocks, and the reorder buffer fills
in every test.
