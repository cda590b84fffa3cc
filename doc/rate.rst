================================
Hoddesdon-J2K Rate Stage Unit
================================

1. Allocation
=============

``hd_rate`` takes a tile when ``hd_ctrl`` offers ``job_rate`` after the
tile's last block has retired. It loads the tile's pass tables once and
lays out the tile's tag trees while they load, then allocates the layers
in order. Every size it compares with a budget is the exact byte count of a
dry run of the packet header coder of ``hd_t2`` (``hd_t2_coder``, with its
own node memories), fed one code-block contribution a clock from the rate
stage's block state. The rules are those of the encoder specification,
section 10.

A layer is searched when it or a later layer of the tile has a budget. The
searched layers come first, and the layers after the last budgeted one take
every pass. The modules of the stage are listed below.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``hd_rate``
     - Connections of the stage
   * - ``hd_rate_job``
     - Job, loading and layout order, tile-parts, allocation offer
   * - ``hd_rate_ctrl``
     - Effective budgets, bisection, fill steps and commit of one layer
   * - ``hd_rate_walk``
     - Tag-tree layout of the tile and the packets of one layer
   * - ``hd_rate_source``
     - Operation in hand, marking and fill moves of each block
   * - ``hd_rate_window``
     - Window of a block and the next pass of a fill trial
   * - ``hd_rate_beat``
     - Coder operation of the block in hand
   * - ``hd_rate_segments``
     - Segment lengths of a contribution of several segments
   * - ``hd_rate_bound``
     - Byte bound of a fill step 1 move (section 1.6)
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

The set-up of a tile starts in the clock after the job is taken. The loader
starts its reads (section 1.1), and in the same clock ``hd_rate_walk``
starts to compute the precinct grids with ``hd_t2_geom``. The walker then
clears the coder's tag trees and walks every precinct once in the canonical
order of section 1.3, sending the zero bit-planes of each block as committed
state. A layout operation reads the block's record, so the walker holds it
until the loader has written that block's summary in an earlier clock,
because the record banks do not pass a write to a read in the same clock
(section 4). The loader gives the summaries in block order on
``info_valid`` and ``info_k``, so the walker keeps only the index after the
last one. Band beats read no record and never wait. The layer sequence
starts when both the load and the layout walk have ended, so a tile beyond
the pass cache is known as streamed before its first sweep.

``hd_rate_chk`` asserts that the summaries come in block order, that no
layout operation reads a block whose summary has not been written, and that
the layer sequence starts only after the last summary, the end of the load
and the end of the layout walk.

1.1 Loading
-----------

The loader reads every block's pass table in block order. A table is read
as a head, which starts with the block's summary, and, when the block has
more passes than the head holds, a rest of exactly the remaining entries.
The summary gives the pass count, the zero bit-planes and the block's first
index in the pass cache, which go to the block record. The entries of the
head and the rest are written into the cache, two a beat, and no entry is
written past the block's own passes.

A block's rest is asked for in the clock after its summary arrives, ahead
of any further head, so no table waits on the heads of later blocks. Port B
returns the stage's reads in order, and a queue of eight tags in request
order tells each beat whether it belongs to a head or a rest and gives a
rest's cache index. The stage's reader holds eight requests, which bounds
both the tags and the rests waiting to be asked for.

A head is as long as the read latency needs. The tile's first head is the
summary alone, and the clocks from its request to its first beat, counted
at the loader, set the length of every head asked for after that beat, as
listed below. Heads asked for before it are also the summary alone. A
request holds one of the reader's eight places for the latency and its own
beats, so heads of b beats keep up a beat a clock while 7b covers the
latency, and a small block at short latency does not pay for entries that it
does not have. A head stops at the table stride and at a 4 KB page end.

.. list-table::
   :header-rows: 1

   * - Clocks to the first beat
     - Head beats
     - Entries in a head
   * - 1 to 7
     - 1
     - 0
   * - 7b - 6 to 7b
     - b, from 2 to 15
     - 2b - 2
   * - 106 or more
     - 16
     - 30

Once the running pass total of a tile exceeds 8,192, the tile is beyond the
cache. No further entry is written, rests already asked for are read but
not written, and later heads are the summary alone. Each window of such a
tile is read from the tile slot when it is needed, at two passes a beat.

The stage's port B reader keeps 256 beats in a two-port memory and issues
a burst only with room for all of it. Port B keeps at most eight bursts of
a client open, so at one beat a clock the load covers a read latency of up
to about 110 clocks on bursts of 16 beats. A streamed window whose scan
stops early is dropped, and the next window is asked for at once, while
the rest of the dropped one still arrives. ``hd_rate_port`` counts the
streamed windows up to their last beats, so a cut byte is asked for only
after them.

1.2 Block state
---------------

Each block has a record and three contribution slots. The record holds the
pass count, zero bit-planes, cache index, Lblock, the committed end (passes
and bytes sent through the last committed layer) and the fill mark of the
layer in hand (section 2.1). A slot holds one contribution through the layer
in hand, with the terms of its codeword segments. The fields of a slot are
listed below.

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
the block's last pass. Only the pass count of the lower slot is ever read,
so only that count is stored for it (section 4).

1.3 Sweeps
----------

A sweep is one walk of the packets of the layer in hand in the canonical
order of the encoder specification, section 10.2: component, resolution,
then the precincts of the resolution in raster order, and inside a packet
the blocks band by band in raster order. ``hd_rate_walk`` holds a nest of
counters over the precinct grids that ``hd_t2_geom`` computes once a tile,
as offsets from each resolution's first precinct (packet stage datasheet,
section 1.6), and moves to the next precinct in one clock, or one clock more where a
component and resolution holds no precinct. Only the commit sweep walks the
job's progression order, through ``hd_t2_iter`` in its one-layer mode,
because ``hd_t2_fill`` keeps one queue of fill records a layer and looks
them up in the order of ``hd_t2``'s walk (section 2.1).

``hd_rate_blocks`` sets up the bands of a precinct once a packet, one band
a clock through a three-stage pipeline (the precinct's cells clipped to
the band, the products of the leaf base and of the first block, the band's
set-up), and counts the packet's blocks. It holds two set-ups in two banks.
A walk gives a band beat and the band's blocks in raster order, a beat a
clock, and gives them again from the same bank for the code walk, the kept
and the trial run of a fill trial and a resumed search. For every packet
the walker sends a marking walk of the packet's blocks, the packet start, a
code walk when any block contributes, and the packet end. The operations
are those of the packet stage datasheet, section 2.

In the canonical walk the precinct counters move on as soon as the packet
in hand has its bank, and the next precinct is set up in the other bank
while the packet is walked. The next marking walk then starts in the clock
after the packet end is taken. The code walk is started while the packet
start waits, and is dropped when no block contributes, so its first beat
can go in the clock after the packet start. A packet costs its blocks
twice, a band beat a band in each walk, and two clocks of packet start and
end, or three when no block contributes, besides the clocks in which the
coder holds its ready low. After a packet too short to cover the next
set-up, or where the component or resolution changes, the next marking walk
waits for the rest of that set-up, which takes six clocks. The commit
sweep, which walks the job's order through ``hd_t2_iter``, looks ahead in
the same way. The iterator moves on to the next packet of the layer while
the packet in hand is walked, passing over the packets of other layers, and
that packet is set up in the other bank.

On a marking operation the source reads the block's record and slots and
forms the trial contribution. A trial reads only the pass entries between
the upper and the lower slot, four a clock, and stops at the first hull
point below the threshold, because hull slopes fall along a block. The
result goes into the trial slot. A block with an empty window is marked in
one clock and reads no entry. A block with a window is marked in the clock
of its last group of entries, the first of which comes two clocks after
its slots, except a candidate of fill step 1, which waits for its bound,
and a block read ahead (below). On a code operation a contribution of one
segment is sent in one beat from the trial slot alone. A contribution of
several segments (terminate-all, bypass) reads its entries again from the
committed end and sends the segment lengths four to a beat. A cut pass that
ends a segment stays in the open segment.

In a threshold sweep the source takes the blocks and band beats of a
marking walk up to three ahead of the operation in hand, while that
operation is a band beat or a block whose record and slots it already
holds in registers. The record and slots of a block taken ahead are
registered in the clock after it is taken. When its window is one group
(at most four entries) and the cache port is free, that group is read in
the same clock, and the block is marked in its first clock in hand. A
short window that missed its read, because the reader held the port for a
longer window, is read in hand with one cache read and marked two clocks
later. That read waits while a block behind it is read ahead, so the blocks
behind a missed read do not miss theirs in turn. A longer window goes
through the reader. Only an operation that follows another one is taken
ahead, so a walk without windows keeps one clock a block. The packet start is taken only when every
block taken ahead has been marked, so the read-ahead never crosses a packet
start, and a code operation never reads a block whose mark is still in
flight. Other sweeps, and tiles whose windows are streamed, take one
operation at a time.

The target cost of a sweep (design review, V1) is one clock a block
and two a packet, plus the window scans and 25 clocks for the start and
drain of the sweep. A threshold sweep in which no block has a window to
scan must therefore take at most N_B + 2 N_P + 25 clocks, for a layer of
N_B blocks in N_P packets. This build does not meet it, because each
packet is walked twice, as described below and in section 6.1.

When a canonical walk ends, the walker sets up the first precinct again in
the free bank while the coder drains, so the next canonical sweep of the
layer starts its first marking walk at once. A sweep then costs about 25
clocks beyond its operations: about 21 for the last packet's header to leave
the coder, the clock in which the sweep total is taken, and the coder trial
that opens the next sweep. The next sweep starts in the clock after that,
while the slots change roles, because its first slot read comes two clocks
later at the earliest. Only a kept fill trial holds it a clock more, because
the tally keeps that trial's totals then.

Every sweep except the commit sweep is a trial of the coder, so its tree
updates are dropped with it. The sweep total is the sum over the packets of
the layer of the coder's SOP, header and EPH bytes and of the body bytes
counted on the marking walk. A trial fits when the committed bytes of the
earlier layers, the sweep total and 14 bytes for each tile-part opened
through this layer are together within the effective budget. The tally
also keeps the largest header of a packet of the last kept full sweep,
which fill step 1 needs.

A fill trial of step 2 changes one block, and the headers of the other
packets do not depend on it, so it codes one packet. The walk first
searches, marking blocks without sending them to the coder, until the
packet that holds the block to try. That packet is then coded twice, with
the kept contributions and with the block's trial point, each as a coder
trial of its own. The sweep total is the kept total less the bytes of the
first run plus those of the second. The coder takes the trial of the
second run only with its tree levels empty, so the kept packet has left the
tree before the second run starts (packet stage datasheet, section 3.4).
The walk then stays on that packet, and the next fill sweep takes up its
search there unless the block it starts from lies earlier in the
walk, in which case the search starts from the first packet.

1.4 Layer sequence
------------------

Each searched layer runs the sweeps below, in this order (encoder
specification, section 10.3).

1. One sweep with no new contribution. Its packet count gives the effective
   budget, one later layer a clock. If this sweep does not fit, the layer
   keeps T_l = T_(l-1), the flag ``BUDGET_IMPOSSIBLE`` is raised, and the
   commit sweep follows at once (section 10.5).
2. Sixteen bisection sweeps at mid = (lo + hi) >> 1. A fitting trial becomes
   the upper slot, another the lower slot. T_l is the final hi. The last
   exact total is that of the last sweep kept.
3. Fill step 1, one full sweep a round. On the marking walk of each packet
   the source scans each block's window from its upper slot to its next
   hull point, forms the byte bound of section 1.6 in five more clocks and
   accepts the move while the last exact total plus the bounds accepted so
   far in the round fits the effective budget and the fill records leave
   room. An accepted block writes that point into its trial slot, and its
   fill mark names the round when the block has none yet; any other block
   writes its upper slot into its trial slot. The code walk then codes the
   packet at those choices, so the sweep's total is the round's exact check
   and no separate dry run is needed. If it fits, the slots change roles as
   for a fitting bisection trial, and another round follows while fewer
   than eight have run and the gap is more than a 32nd of the effective
   budget. If not, the upper slots still hold the round's start, the marks
   of that round are not taken, the cover point ``c_fill1_fallback`` counts
   the case, and step 2 follows.
4. Fill step 2. A search sweep finds the first block whose next pass can be
   cut and covers the gap, and tries that pass whole (trial 1). After a
   trial that does not fit, the next count is the count just tried less
   that trial's overshoot, one byte less where the code byte before its
   end (read from the tile slot) is 0xFF, and the next trial codes it when
   the count ends past the rest of a pass that an earlier layer cut. A cut
   makes four trials at most, because the exact total is not monotonic in
   the count. When the cut keeps nothing, or no such block exists, search
   sweeps walk the blocks again from the first, other than the cut block,
   and try the whole next pass of a block whose next pass is no longer than
   the gap left; a kept pass is followed by a trial of the same block's
   following pass. A longer pass that can be cut is cut in the same way.
   The walk makes sixteen trials at most, its cut trials included.
5. The commit sweep, with the coder's committed state. It moves every
   block's committed end and Lblock on, adds the packet bytes to the
   tile-part bins, and writes a fill record for every block that a fill
   step moved in this layer.

A layer that takes every pass runs only its commit sweep.

1.5 Byte count
--------------

Tile-parts are binned per packet as the encoder specification, section
10.2, gives: by layer for LRCP, by resolution for RLCP and RPCL, by
component for CPRL, and one bin otherwise, so a walk in any order sums the
same bins. The main header and the marker segments of a tile-part
header other than SOT and SOD are outside every budget.

1.6 Fill step 1 bound
---------------------

The encoder specification, section 10.4.1, defines the byte bound beta_k
of a move of fill step 1. The sum of the bounds of the moves accepted in a
round is never below their exact effect on the tile total, for these
reasons.

* Only packets of layer l change, and each only through its own blocks, so
  the effect is a sum over packets P of the growth of P's body and header.
  SOP and EPH are the same for an empty and a non-empty packet.
* The body of P grows by exactly the sum of L_k(q_k) - e_k of its moves.
* The header bits of P grow by at most the sum D of the d_k of its moves.
  Pass count, Lblock increase and length fields depend only on the block's
  committed Lblock and its own passes and bytes, so Q_k(q_k) - Q_k(p_k) is
  exact, and the inclusion bit of a block included earlier is sent either
  way. Within one packet a tag-tree node emits its bits once, from
  max(stored lower bound, parent's value) up to min(value, threshold) plus a
  1 when its value is reached and not yet known, whatever block first
  passes it. A first inclusion in layer l lowers the value of each node on
  the block's path to l. A path node that was coded before emits the same
  number of bits as before (its zeros to l and a 1, against zeros to l + 1);
  a path node or a child of a path node that the coding did not reach
  before emits at most one bit now. So the inclusion tree grows by at most
  the number of children of the path nodes, at most 4 * (V_k - 1), and for
  several first inclusions in one band every node of the union of their
  paths and children is counted at least once. The zero bit-plane nodes
  that a newly included block codes first form the end of its path; their
  zeros add up to at most its leaf value z_k less its top node's floor, and
  each emits at most one 1, so z_k + V_k bits. A packet that was empty at
  the last exact total had one bit; non-empty at the old values it holds
  the non-empty bit, one inclusion bit for each block included earlier and
  the inclusion tree of the others. Of that tree only the frontier nodes
  (value above l, parent known or none) emit bits, at most l + 1 each, and
  every frontier node heads a subtree of its own with a block not yet
  included, so 1 + N_P * (l + 1) bits bound it. The term is charged to the
  first accepted move of a packet that is not open at it, and a packet that
  is open at a block holds a contribution or an earlier move, so it is not
  empty.
* A header of N data bits has at most floor(N / 8) bytes 0xFF, each holding
  eight data bits, and each adds one stuffed bit or the closing 0x00, so it
  takes at most ceil(9 N / 64) + 1 bytes, and at least ceil(N / 8). With the
  old header of h bytes and N <= 8 h bits, the new one of at most N + D bits
  takes at most h + ceil(h / 8) + ceil(9 D / 64) + 1 bytes. The sum of
  ceil(9 * d_k / 64) over the moves is at least ceil(9 D / 64), and F_k adds
  ceil(H / 8) + 1 >= ceil(h / 8) + 1 once a packet.

The bound of a block with a move is formed in five registered steps while
the block waits in the source, from the block's record (committed passes and bytes, Lblock, zero bit-planes), its
upper slot (p_k and the header terms of that contribution), the window up to
q_k read four entries a clock, the precinct band's tree depth and block
count from the tables of the canonical walk, a packet flag for open and for
a move taken, and the largest header byte count H that the tally keeps for
the upper slot's sweep.
The first step also takes the room left in the effective budget after the
last exact total and the bounds accepted so far in the round, so the last
step compares the bound with it and the decision on the marking operation
is a registered flag. Every input holds while the block waits, because the
round's accepted bounds change only as a block is marked.

2. Commit
=========

After the last layer each used bin, in order, is moved down in the tally to
the next tile-part, one bin a clock, so the bins then hold the bytes of the
tile-parts and no second copy is kept. A bin moves to a tile-part at or
below its own index, so no bin is overwritten before it is read, and the
bins past the last tile-part end at zero. ``hd_rate`` then sends the fill
records and offers the allocation on ``hd_alloc_if``. Once ``hd_t2`` has
taken it, completion is reported on ``done``. The allocation fields are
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

The records of a tile are held in a memory of 4,096 entries. Fill step 1
accepts a move only while the records of the earlier layers and its moves
leave sixteen entries, and fill step 2, which moves at most sixteen blocks,
runs only when sixteen are left (encoder specification, section 10.3), so a
record is never lost. The preparation pass clears every block's fill mark
at the start of a layer. A move of fill step 2 marks the block, and a move
of fill step 1 marks the first round that moved it, which gives a record
only when that round's exact check fitted.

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
wrappers, with the macros that ``make memories`` chooses for them on commit
5136c0c.

.. list-table::
   :header-rows: 1

   * - Memory
     - Size
     - Wrapper
     - Macros
   * - Pass cache, two entries a word
     - 4 x 1,024 x 64 bits
     - ``hd_ram_1p``
     - 4 x 1P 1024x64
   * - Block records with the fill marks
     - Two banks of 2,048 x 61 bits
     - ``hd_ram_banked``
     - 2 x 2 x 1P 1024x64
   * - Upper and trial slots
     - 2 x two banks of 2,048 x 59 bits
     - ``hd_ram_banked``
     - 4 x 4 x 1P 512x64
   * - Lower slot pass counts and flags
     - Two banks of 2,048 x 9 bits
     - ``hd_ram_banked``
     - 2 x 4 x 1P 512x16
   * - Fill records, low 32 bits of two records a word
     - 2,048 x 64 bits
     - ``hd_ram_1p``
     - 1P 2048x64
   * - Fill records, upper 7 bits
     - 4,096 x 7 bits
     - ``hd_ram_1p``
     - 1P 4096x8
   * - Port B read beats (``hd_t2_fetch``)
     - 256 x 128 bits
     - ``hd_ram_2p``
     - 4 x 2P 256x32
   * - Coder nodes
     - 26 banks, 10,356 x 30 bits in all (packet stage datasheet,
       section 3.1)
     - ``hd_ram_1p``
     - 22, levels 8 to 12 in flops
   * - Band table (``hd_t2_geom``)
     - 64 x 128 bits
     - ``hd_ram_1p``
     - 2 x 1P 64x64

``hd_ram_banked`` holds the even and the odd block indices in two one-port
banks of 2,048 words. A read takes its bank in its clock. A write whose bank
is read, or whose bank still has older writes waiting, goes into that bank's
queue of three entries and is written in the next clock in which the bank is
not read. A read of a word that waits in a queue returns the newest queued
word, and a write in the clock of the read is not seen, as with a two-port
memory. Along a row of a band the source reads block k + 1 in the clock
in which it writes block k back, or block k + 3 when it reads ahead at one
block a clock, so the two meet different banks. Where
blocks of one parity follow each other, across bands or rows, a write waits,
and while a queue holds two entries the source takes no operation
(``prepare_busy``), so a queue never overflows. This costs a clock where
blocks of one parity meet a queue twice before it drains. The preparation
pass reads block k while it writes block k - 1, so it never waits. During
the set-up the loader's summary writes meet the reads of the layout walk,
and the same rule holds the walk while a queue holds two entries.
``hd_ram_banked_chk`` asserts that no write finds its queue full.

The source decides on the read data of the records and slots in the clock in
which it arrives, so their banks are built from short macros
(``DEPTH_MAX``). The block records take 1,024-word macros in two rows,
because a 2,048-word macro delivers its data about 1.7 ns later at the slow
corner. The slots, which feed the longest paths of the stage, among them the
Lblock width of a contribution, take 512-word macros in four rows, which
deliver their data sooner still. Only layout, marking and code operations
read the records and slots. The record of a committed block is written a
clock after its code operation, with its new Lblock formed from the
registered record and trial slot, and ``hd_rate_slots_chk`` asserts that no
operation reads that block in the clock of the write.

Only the pass count of the lower slot is ever read, so two memories hold
whole slots, for the upper and the trial roles, and a third holds the
lower slot's pass count with a flag. A kept trial exchanges the roles of
the two whole memories. A rejected bisection trial leaves its contribution
in the trial memory as the new lower slot, and its pass count is read there
until the block is marked again. That mark writes the count to the lower
memory beside the new trial contribution. Every rejection toggles a flag,
which is stored with each count, so a count written before the last
rejection is known as old and the count in the trial memory is read
instead. A bisection sweep marks every block, so no stored count is two
rejections old. A decision therefore still writes no memory.
``hd_rate_slots_chk`` compares the pass counts read for the three roles
with a shadow of three whole slots written by role.

A fill mark is written with the rest of the record word as read: by the
preparation pass, by a move of fill step 1 as the block is marked, and for
a kept trial of fill step 2 a clock after the record of its block is read
again, while no operation runs. ``hd_rate_slots_chk`` asserts that the
record port has at most one writer a clock.

Lengths and byte counts are stored in 15 bits, because a block's bytes
never pass its code-byte area, at most 31,168 bytes (encoder specification,
section 9). The source forms the length of the open segment in the same
15 bits, which keeps the path from the slot reads to the coder short.
``hd_rate_slots_chk`` and ``hd_rate_records_chk`` assert that no stored
length loses a bit.

The commit sweep writes every fill record before the offer reads the first,
so the fill records share one port. The low 32 bits of two records share a
word of a 2,048-word memory, so that it fills the PDK's 64-bit macro, and
the upper 7 bits of each record are kept in a memory of their own.
``hd_rate_records_chk`` asserts that a read and a write never meet.

A pass entry is cached in 32 bits: the slope, the segment bit and 15 length
bits. Two entries share a 64-bit word, and consecutive words lie in
consecutive banks. The four entries of a read span at most three words and
the two of a write at most two, so the words of one access always lie in
different banks. The hull bit is read back as a slope other than 0, which
holds for every pass table (encoder specification, section 8.4).
``hd_rate_chk`` asserts that every entry written to the cache has that form.

5. Build State
==============

The state of the parts of the stage in this build is listed below.

.. list-table::
   :header-rows: 1

   * - Part
     - State
   * - Bisection, effective budgets, ``BUDGET_IMPOSSIBLE``
     - Built, equal to the reference model on every budgeted T2 test
   * - Canonical walk (stage a)
     - Built: every sweep but the commit sweep walks the canonical order
       from counters over the precinct grids, with the next precinct set
       up during the packet before it, and a packet costs its blocks twice
       (marking and code walk), its band beats twice and two or three
       clocks (section 1.3). The commit sweep walks the job's order through
       ``hd_t2_iter`` for the order of the fill records, with the same look
       ahead, and a canonical walk that ends sets up the first precinct for
       the next one
   * - Bounded fill steps (stage b)
     - Built: fill step 1 is one full sweep a round with the byte bound,
       coded at the round's choices as its exact check, up to eight rounds,
       with the fall-back cover point;
       fill step 2 makes at most four trials a cut and sixteen trials in
       its walk, each a one-packet trial
   * - Pass cache, block state with three slots, windows
     - Built
   * - Tile set-up
     - Built: the load and the layout walk run together (section 1). On
       ``t2_load_short_l2`` (``make test T=t2_load_short_l2`` on commit
       f86318a) the stage takes 738 clocks against the bound of 884 of the
       encoder specification, section 10.6, with 360 clocks of set-up, in
       which the loader is busy for 289 and the walker for 358. At L = 100
       (``t2_load_short_l100``) it takes 860 clocks against 1,080, with 482
       of set-up, the loader busy for 480 and the walker for 389. The
       layout walk sets up each precinct only after the one before it has
       been walked, so at short latencies the walker, not the load, sets
       the length of the set-up
   * - Windows beyond the pass cache
     - Read one block at a time, so every block with a window waits for
       the read latency of port B. ``t2_stream_cost_s78`` (``make test
       T=t2``) takes 615,381 clocks in the stage on commit 5136c0c against
       the bound of 387,565 of the encoder specification, section 10.6. It
       took 625,340 on commit d1a1969, and 657,969 on commit 7574a85,
       before the rest of a dropped window overlapped the next request
   * - Header terms of a contribution of several segments
     - Read again from its pass entries at each code operation, so such a
       contribution costs a clock for every four of its passes
   * - Fill trials
     - One packet each, with the search kept from one trial to the next.
       A search still walks the packets between two tried blocks, marking
       their blocks without the coder, so a trial costs the walk of those
       packets and two runs of one packet through the coder
   * - One block a clock into the coder
     - Not built. The coder needs every inclusion mark of a packet before
       its first code beat, and a band beat before each band's blocks, so a
       packet is walked twice with its band beats in each walk
       (``t2_rate_sweep_bound_s76`` fails, section 6.1)
   * - Timing at 64 MHz, slow corner
     - Met before placement with 0.974 ns of setup slack (``make synth
       U=rate`` on commit 605fad6), on a path from a slot macro through the
       source to the input stage of the coder. On commit f8ab09b, before
       the modules of section 1 were split, the worst path lay inside the
       coder's packer with 0.621 ns. Hold slack before placement is
       -0.878 ns
   * - Macro area
     - 7.87 mm² in 62 macros against the 8 mm² budget (``make memories``
       on commit 5136c0c). The coder's node memories hold 1.87 mm² of it,
       the upper and trial slots 2.40 mm², the lower pass counts 0.36 mm²,
       the block records 1.06 mm², the pass cache 1.06 mm², the fill
       records 0.64 mm², the port B reader 0.39 mm² and the band table
       0.10 mm²
   * - Logic size
     - 215,508 cells and 33,485 flops (``make synth U=rate`` on commit
       605fad6) against the budget of 90,000 cells and 15,000 flops, and
       216,045 cells and 33,505 flops on commit f8ab09b. In an earlier run
       the header coder of the packet stage held 92,352 cells and 12,411
       flops of it, and ``hd_t2_geom`` 27,859 cells and 8,031 flops. The
       largest tables in flops of the rate stage's own modules have 16
       entries (the bin bytes, in which the tile-parts are also formed, and
       the tally's queue of packet bodies), each below 1 kbit. The
       read-ahead of section 1.3 adds about 3,150 flops (three queued blocks
       with their slots and groups, the block in hand and two pipeline
       stages), counted from the register widths of commit c207dbe. Neither
       its size nor its timing has been synthesized yet
   * - Clocks of the stage on a 1,024 x 1,024 tile of 16 x 16 blocks
     - Not measured in full. ``perf_big16`` (``make perf``, one component,
       9/7 with sixteen budgeted layers, 4,096 blocks) on commit 2f81536
       took 5,967,703 clocks for layer 0 alone, of which 4,992,643 were
       bisection, 501,683 fill step 1 and 456,784 fill step 2, in 30
       sweeps. The tile's period at 1.1 cycles a sample is 1,153,434
       clocks. The run ended on the testbench's CPU-time limit in layer 1,
       more than 7.4 million clocks into the stage. It was not hung,
       because the stage's port B pass-table reads continued at every
       progress line of a second run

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
   * - ``t2_fill_empty_packet_s58``
     - A packet empty at the bisection result opened by fill step 1
       (design review U1)
   * - ``t2_fill_first_inclusion_s59``, ``t2_fill_late_inclusion_s60``,
       ``t2_fill_late_inclusion_direct_s61``
     - First inclusions by fill step 1 at layer 0 and after ten empty
       layers (U1)
   * - ``t2_fill_small_passes_s62``
     - Small passes of the first block before a large cuttable pass, with a
       3,000-byte budget (U3)
   * - ``t2_impossible_layers_s63``
     - A 1 x 6 tile of three 1-bit components with two impossible layers,
       the shape of ``constrained_s10``
   * - ``t2_budget_parts_lrcp_s64`` to ``t2_budget_parts_cprl_s68``
     - Tile-part bins of every progression (U4)
   * - ``t2_budget_rpcl_levels_s69``
     - RPCL with five levels and one tight layer
   * - ``t2_budget_layers16_s71`` (regress list)
     - Sixteen budgeted layers
   * - ``t2_roi_cost_s76``
     - A 47 x 33 tile of three components with ROI-sized blocks (Mb + s of
       48 to 50, terminate-all in two components) and 7,320 passes, with
       the clock bound of the encoder specification, section 10.6
   * - ``t2_stream_budget_s77``
     - The same shape with 8 x 8 blocks and more passes than the pass cache
       holds, so every window is read from the tile slot
   * - ``t2_stream_cost_s78``
     - As ``t2_stream_budget_s77``, with the clock bound at two passes a
       beat (a known failure, section 5)
   * - ``t2_cut_trials_s79``
     - Budgets of 4,388 to 4,400 bytes on the shape of
       ``t2_fill_small_passes_s62``, with the cut pass in the HH block, so
       that its length field ends the packet header. Tile 6 keeps its cut
       at the third trial, after the count one byte below an overshoot of
       one byte ends the header on 0xFF (design review V5)
   * - ``t2_rate_sweep_bound_s76``
     - Packets of 1, 3, 12 and 48 blocks of one pass each. The 15
       threshold sweeps after the first have no window to scan and are held
       to the target cost of section 1.3 (design review V1). It fails on
       this build (known issues)

Tests from ``t2_budget_fill_s18`` on also check the 97% rule where the
encoder specification, section 10.1, requires it, and print the case of
the table for a layer below it. The model checks each fill step 1 bound
against an exact dry run of the same moves. Every test above passed
against the model when the rate stage was built. ``make test T=t2`` on
commit 5136c0c passed every test of the folder's list but the two known
failures ``t2_rate_sweep_bound_s76`` and ``t2_stream_cost_s78``.
``t2_budget_layers16_s71`` is in the folder's regress list, because the
model takes many CPU minutes on its sixteen layers, and was not run there.
Streamed windows are run without budgets by ``t2_full_tile_s13`` and with a
budget by ``t2_stream_budget_s77``. The testbench computes the clock bound
of the encoder specification, section 10.6, from the job and the model's
pass tables when ``+rate_bound=1`` is given, and fails a tile whose rate
stage takes longer. A bound assertion checks
that the real run of ``hd_t2`` produces the tile-part sizes of the final
dry run. The checker also asserts the port handshakes, that fill records
come before the allocation, that the search interval stays ordered, that
thresholds never rise from one layer to the next, that the three slots
always have three roles, that a sweep starts only after the one before
it, and that the tile-parts are formed in the bins only while no sweep
runs. The cover point ``c_fill1_fallback`` counts fill step 1 rounds whose
exact check failed, which a correct bound never gives.

The bound checker ``hd_rate_perf_chk``, in its own checker file and
bound beside ``hd_rate_chk``, counts each tile's clocks from the job to the
completion by step and prints one line a tile, which ``make perf`` collects::

  PERF rate tile=N clocks=C load=.. prepare=.. base=.. bisection=..
    fill1=.. fill2=.. fill2_trials=.. commit=.. sweeps=.. fallbacks=..
    impossible=.. setup=.. tables=.. layout=..

``load`` holds the clocks outside the layer sequence (loading, layout,
tile-parts, records and the offer). Fill step 1's exact check is the code
walk of its own sweep, so its clocks count in ``fill1``. Three more fields
end the line: ``setup`` counts the clocks from the job to the start of the
layer sequence, ``tables`` those of them in which the loader is busy, and
``layout`` those in which the walker computes the geometry, clears the
trees or walks the layout. The load and the layout walk run together, so
``setup`` is at least the larger of the two.

The same checker prints one line a layer as the layer's commit sweep ends,
with the clocks of that layer from its preparation to the end of its
commit sweep, by step::

  PERF rate_layer tile=N layer=L clocks=C prepare=.. base=.. bisection=..
    fill1=.. fill2=.. fill2_trials=.. commit=.. sweeps=.. fallbacks=..

A layer that never reaches the end of its commit sweep prints no line, so
the last line of a stalled tile names the last layer that completed.

6.1 Clocks by cause
-------------------

The checker also gives every clock of a step of the layer sequence one
cause, and prints one line a step as the tile completes::

  PERF rate_cause tile=N step=S clocks=C sweeps=.. block=.. band=..
    packet=.. window=.. stall=.. queue=.. setup=.. drain=.. between=..

A clock in which no sweep runs counts as ``between``. In a sweep, a clock
in which the source takes an operation counts by the operation, and
otherwise the coder's ready comes first, then the source, and a clock in
which the walk offers nothing is charged to the walk's own state. The
causes of a step therefore add up to its clocks. They are listed below.

.. list-table::
   :header-rows: 1

   * - Cause
     - Clock counted
   * - ``between``
     - No sweep runs (preparation, effective budgets, decisions)
   * - ``block``
     - The source takes a layout, marking or code operation
   * - ``band``
     - The source takes a band beat
   * - ``packet``
     - The source takes or awaits a packet start or end or a coder trial,
       or the walk is between the walks of a packet
   * - ``stall``
     - The coder holds its ready low under an operation
   * - ``window``
     - The source still scans a window, packs segment lengths or forms a
       bound
   * - ``queue``
     - A queue of the block-state banks holds two writes
   * - ``drain``
     - The walk has ended, or waits for the coder to empty before a trial
       run
   * - ``setup``
     - The walk has nothing to offer (precinct set-up and look-ahead)

The average bisection sweeps of two tiles are listed below. The first is
tile 0 of ``t2_budget_s15`` (``make test T=t2_budget_s15`` on commit
c207dbe, 64 sweeps over four layers of 54 blocks, 53 precinct bands and 23
packets). The second is tile 0 of the 32 x 32 target tile ``perf_cb32``
(run alone from the list of ``make perf`` on commit c207dbe, 256 sweeps
over sixteen layers of 210 blocks, 48 precinct bands and 18 packets).

.. list-table::
   :header-rows: 1

   * - Cause
     - ``t2_budget_s15``
     - ``perf_cb32``
   * - ``block``
     - 83.7
     - 400.5
   * - ``band``
     - 82.5
     - 81.7
   * - ``packet``
     - 57.4
     - 42.3
   * - ``window``
     - 58.6
     - 337.2
   * - ``stall``
     - 1.4
     - 0
   * - ``queue``
     - 0
     - 0
   * - ``setup``
     - 13.7
     - 11.4
   * - ``drain``
     - 21.1
     - 21.0
   * - ``between``
     - 1.0
     - 1.0
   * - Total
     - 319.3
     - 895.0

The block and band counts follow the cost of section 1.3. Every block has
a marking operation (54 and 210 a sweep) and, in a packet that
contributes, a code operation (29.7 and 190.5), and band beats go the same
way. The packet clocks are two a packet and a third for each packet
without a contribution. The set-up waits come after packets too short to
cover the next precinct's set-up of six clocks, and coder stalls stay
below two clocks a sweep.

Window scans lie outside that cost. Before the read-ahead of section 1.3
they took 59.5 and 425.7 clocks a sweep (commits d3be743 and 605fad6), for
totals of 320.6 and 983.5. A block read ahead with a window of one group
now costs one clock in hand, as a block with an empty window does. The
first block of each marking walk is not read ahead, a window of more than
one group still waits two clocks for its first group and one for each
further group, and a short window that missed its read waits two clocks.
The checker does not tell these cases apart, so the share of each in the
remaining window clocks is not measured. The first tile, with about two
blocks a packet, gains little.

The target cost of section 1.3 is 125 clocks a sweep on the first tile and
271 on the second, before windows. Its blocks, two clocks a packet, the
drain and the decision clock take 122.1 and 268 of the measured clocks.
The two walks add 137.2 and 289.8 clocks a sweep (the code operations,
every band beat, the third clock of an empty packet and the set-up waits).
Band beats weigh most on the first tile, which has about one band a block,
so one walk a packet meets the target only if it sends them within its
packet terms. With one walk a packet and the windows of this build, a sweep
of the target tile would still take about 605 clocks. On commit 987aa37,
before a missed read gave way to the blocks behind it, the target tile
took 337.6 window clocks and 895.4 in all.
