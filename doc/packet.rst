===================================
Hoddesdon-J2K Packet Stage Units
===================================

1. Packet Engine
================

``hd_t2`` writes the packets of a tile and ``hd_cs`` frames them into
tile-parts and writes the codestream. Both take the tile at the job
handshake with ``hd_ctrl``, which offers ``job_t2`` and ``job_cs`` together.

The packets are produced by ``hd_t2_engine``. The dry run of ``hd_rate``
does not use the engine. It walks the packets with its own counters, uses
``hd_t2_geom`` and ``hd_t2_iter`` for its band table and its commit sweep,
and holds its own ``hd_t2_coder``, so the dry run of tile n + 1 never
touches the state of the real run of tile n. The parts of the packet stage
are listed below.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``hd_t2_engine``
     - Tile set-up, the stream of walk steps, coder operations, packet
       sizes
   * - ``hd_t2_reads``
     - Port B shared by the pass-entry and body readers, body reads in
       request order
   * - ``hd_t2_output``
     - Header queue, output of headers and bodies
   * - ``hd_t2_fill``
     - Fill records of the allocation, one queue a layer
   * - ``hd_t2_parts``
     - Packet bytes of every tile-part and every layer
   * - ``hd_t2_iter``
     - Precinct order of the node layout and packet order of the progression
   * - ``hd_t2_walk``
     - Precinct set-up of each packet and its walk steps, one a clock
   * - ``hd_t2_ahead``
     - Read-ahead: block state, fill record, slot addresses and read
       request of each step, the blocks in flight and the queue of steps
   * - ``hd_t2_block``
     - Steps in walk order: truncation, contributions, packet open and
       close, state update
   * - ``hd_t2_geom``
     - Block grid of every band and precinct grid of every resolution
   * - ``hd_t2_coder``
     - Header coder (section 3), one instance per engine
   * - ``hd_t2_fetch``
     - Port B reads of byte ranges with per-beat byte offset and count,
       beats held in flops or in a two-port memory

1.1 Tile start
--------------

At the job handshake the engine copies the descriptor and the slot layout,
and then runs three steps at once. The per-layer ``every_pass`` flags and
thresholds are not copied. The engine reads them from the allocation buffer
of ``hd_t2`` (section 1.5) through the whole run, because that buffer takes
the next allocation only after the run has ended.

1. ``hd_t2_geom`` fills its band table in block-numbering order through a
   three-stage pipeline, one band a clock: bounds, grids, then area and
   table write. Each entry holds the band's code-block cell range, the
   precinct to cell shift, the index k of its first block and the
   precinct grid of its resolution. The scan ends with the tile's last
   component, so three components take 48 entries and about 50 clocks
   (section 1.6).
2. The block summaries are read from the pass tables, one 16-byte read a
   block with up to 16 reads in flight, into the block-state memory. Each
   block keeps its pass count, zero bit-planes and final length.
3. ``COP_CLEAR`` was sent at the end of the previous tile, or is sent here
   after a reset or flush. It takes one clock, because the tag-tree nodes
   are never cleared (section 3.1).

The iterator then offers every precinct of the tile by component and
resolution, and each is walked with a ``COP_LAYOUT`` step a block, which
carries the block's zero bit-plane value up its tree as a running minimum
and starts every node of the tile afresh. The packets follow in the same
stream of steps as soon as the iterator has offered the last layout
precinct.

1.2 Packets
-----------

``hd_t2_walk`` takes the packet in hand at the iterator and selects its
three bands in the band table in three clocks while the iterator holds it.
A clock after its select, each band's block grid is clipped to the
precinct, and two pipeline stages then form its leaf base, its first block
index and the band's row step. The
descriptor waits in a queue of two, so the set-up of the next packet runs
while this one is walked. The walk visits the bands in the order LL, HL, LH,
HH and the blocks of each band in raster order, one step a clock, with the
next row's first block a band row further on. A packet is three walks over
its precinct, each ending in a step of its own:

1. Marking. A ``COP_BAND`` step for every non-empty precinct-band and a
   step a block, then an open step. A block with a fill record for the
   layer (section 1.4) takes the point of the record. Otherwise a block
   takes every pass when the layer's ``every_pass`` flag is set, or its
   remaining pass entries are read and the block stops at its last hull
   point whose slope is at least the layer's threshold, or at its point of
   the previous layer if that is later. The step keeps the end of the
   contribution in the block state: the record's byte count, the final
   length, or the length of the chosen pass. Every block is sent as
   ``COP_MARK``, flagged when this layer includes it for the first time.
   The open step sends ``COP_OPEN``, which writes SOP and the first header
   bit, whether any block of the packet contributes.
2. Header. The same bands and blocks as ``COP_CODE``, then a close step
   that sends ``COP_CLOSE``, which ends the header and writes EPH. Where the
   component's style has neither terminate-all nor bypass, a contribution
   is one codeword segment from the bytes already sent to the end kept by
   the marking step, and the step leaves in one clock without a read. The
   pass entries of a contribution that may hold several segments are read,
   two entries a clock. A codeword segment ends at every entry with the
   segment bit set and at the last pass of the contribution, and the
   contribution then takes one beat for every four segments. The first
   segment starts at the bytes already sent, so it also holds the rest of
   a pass cut in an earlier layer. ``Nsop`` counts the tile's packets from
   zero.
3. Body. A step a block, which reads the block's new code bytes, and an end
   step that marks the end of the packet's body among the reads.

An empty packet has no code or body walk. The open step reports the empty
packet to the walk, which goes to the packet's close and end steps at once,
and the steps of the two walks already in the pipeline leave without
effect.

The steps of all walks pass through the pipeline below in one stream, one
step a clock where nothing waits. No walk waits for the one before it to
drain. A step reads its block's state when it enters the read stage, and
the marking step of a block writes what its code step reads, which writes
what its body step reads, which writes what the marking step of the next
layer reads. So the read stage keeps the blocks of the marking, code and
body steps between itself and the block step, up to 18, and holds a step of
a block in that list until the earlier step has left the block step.
Within a walk every block is distinct, so the list only orders the walks
of one precinct. The open step follows the packet's marking steps through
the block step, so ``COP_OPEN`` knows whether the packet has a
contribution.

.. list-table::
   :header-rows: 1

   * - Stage
     - Module
     - Work
   * - Set-up
     - ``hd_t2_walk``
     - Three clocks a packet, ahead of the walk
   * - Walk
     - ``hd_t2_walk``
     - One step a clock, no clock at a row or band change
   * - Read
     - ``hd_t2_ahead``
     - Block-state read, blocks in flight, fill-record lookup
   * - Request
     - ``hd_t2_ahead``
     - Pass-table or code-byte address of the block from one multiplier,
       port B request
   * - Queue
     - ``hd_t2_ahead``
     - Up to 16 steps whose reads are in flight, in walk order, with the
       block state at the widths of the block-state memory
   * - Step
     - ``hd_t2_block``
     - Pass entries, contribution or packet end to the coder, block-state
       write

A read is requested only for a step that needs data: a marking step without
a fill record or ``every_pass``, a code step with new passes of a component
whose style may end a segment inside a contribution, and a body step with
new bytes. The requests of later steps are issued while the block step
still waits for the entries of an earlier one. A step without pass entries
leaves ``hd_t2_block`` in the clock in which it reaches the head of the
queue. A marking step with pass entries takes one clock a beat of two
entries and one clock more. A code step with pass entries takes one clock a
beat of entries, one clock, and one clock for every beat of four segments
after the first.

Pass entries and code bytes come from two readers (section 1.5), so the
pass entries of the next packets never wait behind a body. A packet's
header bytes wait in a queue of 64 beats, and its body bytes follow from
the body reader, so the coder goes on with the next packets while a body
leaves.

1.3 Progression orders
----------------------

All five orders are built. LRCP and RLCP loop over layers, resolutions,
components and precincts. RPCL, PCRL and CPRL loop over positions on the
reference grid, and a packet is emitted at a position that starts a
precinct of the component and resolution, by the test of T.800 B.12.1.3.
The layers of that precinct follow one another.

A component and resolution (a pair) starts its precinct rows at the
multiples of 2^(PPy + NL - r) on the reference grid, and its first row at
the tile origin where the origin cuts its first precinct. The columns
follow the same rule. The pairs in play are the components of the current
resolution for RPCL, the resolutions of the current component for CPRL and
every pair for PCRL. Because the steps are powers of two, the next row
start of any pair in play is a multiple of the smallest row step among
them, and within a row the next column start of any pair that starts that
row is a multiple of the smallest column step among those pairs. The
iterator therefore visits only these rows and columns, and every position
it visits starts at least one precinct.

The search is a pipeline of steps, each ending in registers, listed below.
When ``start_pkt`` starts a position order, the pairs are scanned once,
one a clock, for their steps, their origin flags and whether their
resolution holds precincts.

.. list-table::
   :header-rows: 1

   * - Step
     - Clocks
     - Work
   * - Outer loop
     - 2
     - Smallest row step of the pairs in play, first row
   * - Row
     - 3
     - Pairs that start the row, their smallest column step, first column
   * - Position
     - 1
     - Pairs that start a precinct at the position
   * - Pick
     - 1 a packet
     - Lowest such pair as the candidate, then the next position, row or
       outer value

The candidate waits in a register while the packet in hand is offered, and
the search goes on to the next one. The candidate is taken in the clock
after ``advance`` and refilled in the clock after it is taken, because
``advance`` comes late from the rate stage's walk and must reach only the
state register. A packet is offered four clocks after its candidate is
taken: its precinct column and row, then the precinct index over two
clocks. ``hd_t2_iter_chk`` asserts that a running search
never goes more than 17 clocks without a candidate, which is the cost of a
row after five resolutions without precincts.

Positions are 32-bit values of the reference grid, and the next multiple
of a step is formed in 33 bits. After the last precinct of the grid it is
2^32, which ends the row or the outer loop like any value at or past the
tile's end. The precinct column of a candidate at x is the low 11 bits of
ceil(x / 2^(NL - r)) / 2^PPx less those of the first precinct, and the row
likewise. ``hd_t2_iter_chk`` asserts that every searched position lies
inside the tile. No minimum over the pairs
lies on the position update, so the iterator of a previous revision, whose
one-clock minimum missed 64 MHz by 19 ns, is not needed.

With ``one_layer`` set at ``start_pkt``, ``hd_t2_iter`` offers only the
packets of ``walk_layer``, in the order of the job's progression. The rate
stage's commit sweep walks each layer this way, so its fill records come in
the order of the layer's packets. The engine leaves both inputs low.

1.4 Fill records
----------------

The fill steps of the rate stage move some blocks past their threshold
point. For each such block and layer, ``hd_rate`` sends one record on
``hd_alloc_if`` before the allocation of the same tile (rate stage
datasheet, section 2.1). ``hd_t2_fill`` stores up to 4,096 records a tile
and takes them only while the allocation buffer is empty, because the
records of tile n + 1 must not overwrite those that the run of tile n still
reads. The record memory is cleared when the run ends. Records are written
only between runs, and the head is read in every clock without a write, so
the memory has one port. ``hd_t2_fill_chk`` asserts that no record is
written from the clock before a run starts until the run ends.

Records arrive layer by layer, so the records of each layer form one queue
in the memory, with a read pointer a layer. A layer's records must come in
the order in which its blocks appear in the layer's packets, which is the
order of the marking walks. The read stage of ``hd_t2_ahead`` compares the
block index with the head of its layer's queue, takes the record on a match
and advances the pointer, so no search is made. The new head is read one
clock after the pointer moves, so the lookup after a take waits one clock.

The record's pass count replaces the block's point, and its byte count
becomes the end of the contribution. A byte count below the end of the last
pass means that pass is cut there. The cut pass counts in the layer's pass
count, and the block's next contribution starts at the cut, so the rest of
the cut pass is sent in the first codeword segment of that contribution.

The bound checker asserts that no record is left untaken when a run ends,
which catches a record out of packet order, and that no record arrives
beyond the memory.

1.5 Packet stream
-----------------

Besides the tile-part sizes the engine reports the packet bytes of every
layer (``layer_bytes``), which the rate stage checks against the budgets.
``hd_t2`` leaves them unused.

``hd_t2`` sends ``hd_cs`` the tile-part plan of the allocation first and then
the packet bytes, over ``hd_pkt_if``. Its signals are listed below.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``plan_valid``, ``plan_ready``
     - 1
     - Handshake of the tile-part plan, once a tile
   * - ``plan_tok``
     - token
     - Tile token of the plan
   * - ``plan_parts``
     - 5
     - Tile-part count, 1 to 16
   * - ``plan_bytes``
     - 16 x 32
     - Packet bytes of each tile-part, SOP and EPH included
   * - ``valid``, ``ready``
     - 1
     - Handshake of a beat of packet bytes
   * - ``data``
     - 128
     - Bytes of the beat, the first in bits 7:0
   * - ``count``
     - 5
     - Valid bytes of the beat, 1 to 16
   * - ``part_start``
     - 1
     - The beat is the first of a tile-part

A beat never holds bytes of two packets. A header beat holds the bytes of
one packer step (section 3.3), and body beats carry the bytes of one read
beat aligned to bit 0.

The coder's header beats enter a queue of 64 beats, a two-port memory ahead
of four beats in flops. The last beat of each packet is marked, with an
empty entry where ``COP_CLOSE`` adds no byte. The output takes a packet's
header beats from the queue, then its body beats from the body reader up to
the end step of its body walk, then the next packet's header. The queue
also marks the first beat of a packet whose tile-part bin differs from the
packet before, which becomes ``part_start``. The coder's size report moves
the bin comparison on to the next packet, so a packet whose only header
beat is still refused at its report keeps the mark formed before it. Each packet's bin and layer are
queued when its open step leaves the block step and its body bytes when its
close step does, and both leave with the coder's size report, which adds
the packet to its tile-part.

The run has two readers on port B, each a ``hd_t2_fetch``: one for the
summaries and pass entries with a 256-beat memory, one for code bytes with
a 128-beat memory. Either holds the eight bursts of 16 beats that port B
keeps open for a client, enough to stream against a read latency of 100
clocks. Each issues a burst only with room for all its beats. A burst of
either reader is offered on the port, pass entries first, and the reader of
every burst taken is queued (up to 64 bursts), so each returning beat goes
to the reader of the oldest open burst. The body reads and the end steps of
the bodies are queued in request order (up to 32), and the head tells the
output whether the next body beat belongs to the packet in hand.

The allocation from ``hd_rate`` is copied into a one-entry buffer as soon as
it is offered, and the job of the same tile is taken only while the buffer
is full. When the engine finishes, the sizes it counted must equal the dry
run's for every tile-part, which the bound checker asserts.

1.6 Band table
--------------

``hd_t2_geom`` holds the tile's band and precinct grids in a one-port RAM
of 64 entries behind ``hd_ram_1p``, filled once a tile at its start. The
entries of a component are its LL band and then the HL, LH and HH bands of
each resolution, 16 in all, so resolution 0 leaves no slot empty. Every
entry also holds the precinct grid of its resolution, so that one read
gives both outputs. Its ports are listed below.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``start``
     - in
     - Fill the table from ``job``
   * - ``ready``
     - out
     - The table is filled and ``band`` and ``res`` follow the selects
   * - ``sel_comp``, ``sel_res``, ``sel_band``
     - in
     - Entry to read; ``sel_band`` 3 reads band 0, so that ``res`` never
       depends on ``sel_band``
   * - ``band``
     - out
     - Block grid of the band, precinct to cell shifts and first block,
       one clock after the selects
   * - ``res``
     - out
     - Precinct grid of the resolution, one clock after the selects

The table is read in every clock in which it is not written. ``ready``
rises two clocks after the last write, so the first grid a consumer sees
after ``ready`` belongs to a select made after the fill.

Every cell of an entry is counted from the first precinct of the tile's
resolution, so the table is the same for a tile at the origin and for one
at the end of the 32-bit reference grid. A tile is at most 1,024 samples
wide, so a precinct offset and a band's cell count fit 11 bits, and a
band's first block lies at most 2^15 block cells past the start of the
first precinct. The counts are formed as differences of 32-bit cells and
taken in their low bits. An entry holds the 128 bits listed below.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``band.x0``, ``band.y0``
     - 16
     - Block cells from the start of the first precinct to the band's first
       block
   * - ``band.x1``, ``band.y1``
     - 16
     - Block cells from the start of the first precinct to the end of the
       band's last block
   * - ``band.xshift``, ``band.yshift``
     - 4
     - Block cells of a precinct as a power of two
   * - ``band.kbase``
     - 12
     - Block index k of the band's first block
   * - ``res.x0``, ``res.y0``
     - 11
     - Low bits of the first precinct's column and row
   * - ``res.cols``, ``res.rows``
     - 11
     - Precincts of the resolution across and down

A consumer names a precinct by its column and row offset from the first
precinct. The clip of precinct offset p to a band takes the cells from
p * 2^xshift to (p + 1) * 2^xshift in 26 bits against ``band.x0`` and
``band.x1``, and likewise in y.

Every consumer allows for the clock of the read. ``hd_t2_walk`` and the
rate stage's ``hd_rate_blocks`` register the precinct position with each
band select and clip the band when its grid arrives. ``hd_t2_iter`` keeps
the component and resolution of the grid on ``res`` and waits a clock in
each state that reads the grid after it has changed the pair, which costs
a clock each time the layout pass, LRCP or RLCP moves to another component
or resolution. The pair scan of a position order writes each pair's
precinct flag a clock after its step flags, and ends one clock later. The
rate stage's canonical walk takes a grid only when its select has held for
a clock. ``hd_t2_iter_chk`` asserts that the precinct index is never
formed from the grid of another pair. Over the t2 tests the packet stage
took 2,301,032 clocks against 2,296,843 with the table in flops, and the
rate stage 1,587,923 against 1,551,565 (``make test T=t2`` on commit
bf34bfd against f8ab09b), because its precinct set-up and its canonical
walk each take a clock more.

2. Contribution Interface
=========================

The header coder is shared by the dry run of ``hd_rate`` and the real run of
``hd_t2``. Each run has a packet iterator, a source of contributions and its
own coder instance, joined by three interfaces. The iterator walks the
blocks of each packet's precinct on ``hd_t2_walk_if``, which carries the
``COP_BAND`` fields and, for every block, its index and position. The source adds each block's
contribution, from its block state in ``hd_rate`` and from the pass tables
in ``hd_t2``, and sends it on ``hd_t2_contrib_if``. The coder returns header
bytes and packet sizes on ``hd_t2_hdr_if``. Every transfer is a valid/ready
handshake of one operation a clock, and the operations are listed below.

.. list-table::
   :header-rows: 1

   * - Operation
     - Fields
     - Action
   * - ``COP_CLEAR``
     - none
     - Starts a tile: drops the node each level holds and numbers the next
       packet 0, in one clock
   * - ``COP_BAND``
     - ``width``, ``height``, ``base``
     - Starts a precinct-band of ``width`` by ``height`` blocks whose leaves
       start at ``base``
   * - ``COP_LAYOUT``
     - ``x``, ``y``, ``zero_planes``
     - Carries the block's zero bit-planes up its tree as a running minimum,
       starting each node afresh at its first block
   * - ``COP_MARK``
     - ``x``, ``y``, ``first``, ``layer``
     - Carries the layer up the inclusion tree when ``first`` is set
   * - ``COP_OPEN``
     - ``sop``, ``eph``, ``nonempty``
     - Writes SOP with the packet's number (section 3.3) and the first
       header bit
   * - ``COP_CODE``
     - ``x``, ``y``, head and segments
     - Codes one block's inclusion, zero bit-planes, pass count, Lblock
       increase and segment lengths
   * - ``COP_CLOSE``
     - ``eph``
     - Pads the header, appends 0x00 after a final 0xFF, writes EPH and
       reports the packet size
   * - ``COP_TRIAL``
     - none
     - Starts a new trial

Within a band, blocks are sent in raster order, every block in every walk,
because the coder tracks the tree rows itself and its node memories rely on
that order (section 3.1). Each tree level has its own node memory, so one
contribution a clock reads and writes every level of its path. The leaves
of the precinct-bands of a tile occupy disjoint ranges of level 0 from
``base``, and the iterator places them precinct by precinct inside each
band, so ``base`` is the band's first block index plus the blocks of the
band before the precinct-band in that order. Level k >= 1 of a
precinct-band of n leaves holds at most floor(2n / (2^k + 1)) nodes, a
bound met by a band of 2^(k-1) + 1 blocks in one row, so level k starts at
floor(``base`` 2 / (2^k + 1)) and no two precinct-bands overlap. Every
``COP_LAYOUT`` of a tile comes before its first ``COP_MARK`` or
``COP_CODE``, and the layout walk visits every block of every precinct-band
of the tile once. A packet is sent as a
``COP_MARK`` walk over all bands of the precinct, then ``COP_OPEN``, then a
``COP_CODE`` walk when ``nonempty`` is set, then ``COP_CLOSE``. The inclusion
bit of a tree node depends on blocks later in raster order, which is why
every packet needs the marking walk before its code walk.

A contribution head is valid on the beat with ``first`` set. ``included``
tells that the block was included in an earlier layer, ``new_passes`` is zero
for a block without new passes, and ``lblock`` is the block's Lblock before
the packet. ``lblock_need`` is the largest, over the contribution's codeword
segments, of the bit length of the segment length less floor(log2 p) for a
segment of p passes. The coder sends max(0, ``lblock_need`` - ``lblock``) ones
and a zero, and the source keeps max(``lblock``, ``lblock_need``) as the new
Lblock in its own state. A beat carries up to four segments (``seg_count``),
each with its byte length and floor(log2 p), oldest first. A contribution of
n segments takes max(1, ceil(n / 4)) beats, one a clock, and ``last`` marks
its final beat.

The coder keeps 15 bits of a segment length and 4 bits of ``lblock`` and
``lblock_need``, because a block's bytes never pass its code-byte area, at
most 31,168 bytes (encoder specification, section 9), and Lblock never
exceeds the bit length of a segment length. A source must stay within these
widths, although the interface carries 5 bits of Lblock and the full
lengths. ``hd_t2_coder_chk`` asserts both on every coded beat. The
interface also carries ``packet`` on ``COP_OPEN``, which the coder does not
read.

The stuffing after a 0xFF header byte depends on the header bits, not only
on their count, so the dry run must give the true length of every segment.
With one segment a contribution the source takes it as the difference of the
block's cumulative lengths. Under terminate-all or bypass the source reads
the contribution's pass entries from the pass cache, four a clock, and sends
the segment ends as they arrive. Its block state holds the terms of the
closed segments, so ``lblock_need`` is known for the first beat.

With ``trial`` set, a ``COP_MARK`` or ``COP_CODE`` writes its node changes
to a trial copy, which the node's first ``COP_MARK`` in each trial starts
from the committed node (section 3.4). A rejected trial therefore leaves the
committed trees unchanged, and any number of trials may run between two
clears. A walk with ``trial`` clear, which is every walk of ``hd_t2`` and
the commit sweep of ``hd_rate``, writes the committed state.

The fields of ``hd_t2_hdr_if`` are listed below.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``valid``, ``ready``
     - 1
     - Handshake of a beat of header bytes, real run only
   * - ``data``
     - 128
     - Header bytes, the first in bits 7:0
   * - ``count``
     - 5
     - Valid bytes of the beat
   * - ``done``
     - 1
     - One-clock pulse after the last byte of a packet, never stalled
   * - ``packet``, ``bytes``
     - 16, 32
     - Packet index and its SOP, header and EPH bytes
   * - ``plain``
     - 32
     - The same count with the header taken as ceil(bits / 8) bytes, before
       stuffing
   * - ``idle``
     - 1
     - No operation in flight

3. Header Coder
===============

``hd_t2_coder`` takes one operation of ``hd_t2_contrib_if`` a clock, with no
stall of its own, and codes it in a pipeline of 20 register stages. The stages are listed below
in order.

.. list-table::
   :header-rows: 1

   * - Stage
     - Module
     - Work
   * - Address
     - ``hd_t2_coder``
     - Node address of the block at every tree level
   * - Levels 12 to 0
     - ``hd_t2_level``
     - One tag-tree level of both trees: node from its bank or the level's
       register, update, write-back of the node left
   * - Leaf
     - ``hd_t2_coder``
     - Register after level 0, whose node macro is the slowest to read
   * - Head
     - ``hd_t2_coder``
     - Inclusion code, zero bit-plane code, pass count and Lblock increase
   * - Segments
     - ``hd_t2_coder``
     - Two segment lengths a stage, in two stages
   * - Pack
     - ``hd_t2_pack``
     - Bit packing with stuffing, SOP, padding and EPH, packet size

With ``PAYLOAD_RAM`` set, which only the coder of ``hd_t2`` has, the fields
of a beat that only the head and segment stages read do not pass through
the tree levels: ``first``, ``included``, ``nonempty``, the restart bit of
section 3.3, the pass count, ``lblock``, ``lblock_need`` and the segments,
95 bits. The address stage writes them into a ring of 64 words in a
two-port memory, at a pointer that moves on with every advance of the
pipeline. Every tree level moves on the same advance, so they are read back
as the beat enters the leaf level and join it in the leaf register. The
tree registers carry zeros in their place, and the word read holds while
the pipeline waits. ``hd_t2_coder_chk`` compares every word read at the
leaf level with a shadow of the beats in flight.

3.1 Tree levels
---------------

Each tree level has its own node memory, so a contribution reads and writes
one node of every level on its path and the next contribution follows a
clock later. The levels are placed root first, and each passes its running
lower bound to the level below, as the tag-tree coding of T.800 B.10.2
requires. A level above the band's top level passes the contribution on
unchanged. Every step of a walk, ``COP_LAYOUT``, ``COP_MARK`` or
``COP_CODE``, visits its node whether it changes it or not, so each level
sees its nodes in the band's raster order; opens, closes, trials and band
starts pass as idle clocks.

A node word holds the value, the lower bound and the known flag of the
inclusion tree and the value and the known flag of the zero bit-plane tree,
18 bits. ``COP_LAYOUT`` and ``COP_MARK`` lower the values, and ``COP_CODE``
advances the lower bounds up to the layer for inclusion and up to the value
for the zero bit-planes, which are coded only on first inclusion. Because
every block is laid out before any coding, a zero bit-plane node's value is
final when it is first coded, and that coding ends with the node known at
its value, so its lower bound is zero before and the value after and is not
stored.

Each level's memory is two one-port banks, one for the even node addresses
and one for the odd. The node of the level's last step is kept in a
register, with its updates, until a step of another node comes, and only
then is it written back; a step of the same node takes it from the register
and reads nothing. The leaf level also writes its node back when the next
clock brings no step, and the upper levels keep theirs over idle clocks. A
read is therefore issued only when a step enters a new node, in the clock
before it reaches the level, and the node left is written back in that same
clock.

* Leaf level. Consecutive steps of a band are consecutive leaves, so the
  read and the write-back of a clock fall in different banks, and a band or
  walk starts after an idle clock (its ``COP_BAND``, ``COP_OPEN`` or
  ``COP_CLOSE``).
* Upper levels. A step enters a new node either inside a row, the next node
  on the right and so the other bank, or at the start of a row or a band.
  There the read and the write-back can meet in one bank, and the
  write-back then waits one clock in a one-entry buffer. The step after
  such an entry is always in the same node (the second block of the row or
  the band, as a level above the leaf level exists only for bands of two
  blocks or more), so the buffer is written in that clock, before another
  write-back can wait and before its node can be read again.

The coder never stalls for its node memories. ``hd_t2_level_chk`` asserts
that a write-back never waits behind another, that a waiting node is never
read and that the leaf level never waits.

The node address of level k is floor(``base`` F_k / 2^24), with F_k =
ceil(2^25 / (2^k + 1)) and F_0 = 2^24, plus the row and column of the
block's ancestor. At ``COP_BAND`` the coder forms the level base as
floor(``base`` f_k / 2^s_k) instead, with the narrowest factor f_k (13 bits
at most) that gives the same base for every ``base`` below 4,096, so each
level's constant multiply is 12 by 13 bits rather than 12 by 25. The
factors are listed in ``hd_t2_pkg``, and ``hd_t2_coder_chk`` compares the
two forms over every ``base`` at time zero. The row
base of every level is kept in a register and moved by the level's width
each time the block row crosses a node boundary of that level, so no
multiplier is used per block. A level visits only nodes below its node
count, so only the address bits of that range, ceil(log2) of the count,
travel down the tree, and ``hd_t2_coder_chk`` asserts that every walk step's
address at each level up to the band's top lies in that range. The levels
hold 10,349 nodes in all, and their depths are listed below; the tag-tree
bound is checked for every band of up to 4,096 blocks.

.. list-table::
   :header-rows: 1

   * - Level
     - Nodes
   * - 0
     - 4,096
   * - 1 to 4
     - 2,730, 1,638, 910, 481
   * - 5 to 8
     - 248, 126, 63, 31
   * - 9 to 12
     - 15, 7, 3, 1

The nodes are never cleared. A ``COP_LAYOUT`` step whose block sits at a
node's first block in raster order, column and row multiples of 2^k at
level k, is the node's first step of the tile, and it takes the cleared
node (values at their maximum, lower bounds zero, nothing known) in place of
the word read. ``COP_CLEAR`` only drops the node each level holds, which
belongs to the tile before, and restarts the packet numbers (section 3.3).
The clear of 4,096 addresses a tile is gone. ``hd_t2_coder_chk`` asserts
that no ``COP_LAYOUT`` follows a ``COP_MARK`` or ``COP_CODE`` of the same
tile, and ``hd_t2_level_chk`` that a coded zero bit-plane node has a value.

3.2 Header fields
-----------------

Each tree level adds its zeros and its one bit to the block's inclusion
and zero bit-plane codes, which are built from their top bit down in 32 and
64 bits, so a level sets one bit at the code's length and shifts nothing.
The head stage aligns both codes to bit 0 and joins the inclusion bits (a
single bit for a block included before), the zero bit-plane bits, the
pass-count codeword of T.800 Table B.4 and the Lblock increase. The two
segment stages append each length in Lblock + floor(log2 p) bits, at most
22 bits with Lblock at most 15 and floor(log2 p) at most 7. A beat holds up
to 224 bits, 136 of head and four segment fields.

3.3 Bit packer
--------------

The packer takes 48 bits of the beat a clock, so a beat of more than 48 bits
holds the coder for one clock more for every further 48 bits. From the
pending bits and the new ones it cuts up to eight bytes in order. A byte that
follows 0xFF takes seven bits behind a zero bit, and such a byte is never
0xFF, so stuffed bytes never follow each other. ``COP_OPEN`` writes SOP
before its bit, and ``COP_CLOSE`` pads the last byte with zeros, appends
0x00 when the header ends with 0xFF and writes EPH. The packet's SOP, header
and EPH bytes are then reported on ``hd_t2_hdr_if``.

The byte cuts form one chain through the eight bytes of a step, because each
byte's width depends on whether the byte before it is 0xFF. The bit count
taken in a clock is therefore registered with the beat, and a step's byte
count is added to the packet size in the following step, so the chain ends
at registers and no adder follows it.

The output is a register with a valid/ready handshake. The whole pipeline
advances together and stalls while the output is held or a long beat is
being packed. With ``DRY`` set the bytes are counted and never offered.

The packer numbers the packets for their SOP markers itself. ``Nsop`` is
the count of ``COP_OPEN`` operations since the last ``COP_CLEAR``, reset
or flush, modulo 2^16, and the packet index reported on ``hd_t2_hdr_if`` is
the same number. The beat of the first ``COP_OPEN`` after a clear carries a
restart bit, so the count does not travel with every beat. In ``hd_t2``,
which clears the coder once a tile, this numbers the tile's packets from
zero, and ``hd_t2_chk`` asserts that the number equals the ``packet`` field
that the engine sends.

3.4 Trials
----------

With ``TRIAL`` set, each node word also holds a trial copy, 30 bits in all.
A trial never lays out, so the copy holds what marking and coding change:
the inclusion value, lower bound and known flag and the zero bit-plane
known flag, and the zero bit-plane value is always the committed one.

A trial's ``COP_MARK`` walk of a packet visits every block of the packet's
precinct-bands in raster order before any other step of the trial reaches
them, so its step at a node's first block (column and row multiples of 2^k
at level k) is the node's first step of the trial. That step starts the
copy from the committed node and writes it, even where it changes nothing,
and every later step of the node in the same trial reads and writes the
copy. No trial number is kept. ``COP_LAYOUT`` ignores ``trial`` and writes
the committed node. ``COP_TRIAL`` and ``COP_CLEAR`` are accepted only when
the tree levels hold no operation, so the steps of a trial never share the
levels with those of the trial before, and a clear drops no node still in
use. ``hd_t2_level_chk`` counts the trials as they pass each level and
asserts that every trial step of a node follows the step that started its
copy in the same trial. The coder of ``hd_rate`` is built with ``TRIAL``,
and the coder of ``hd_t2`` without it.

4. Codestream Writer
====================

``hd_cs`` writes every marker segment of the tile, the tile-part headers and
the packet bytes, in order, to ``OUT_ADDR``. The markers are built from the
descriptor as the encoder specification, section 12, prescribes.

4.1 Headers
-----------

The first tile of an image writes SOC, SIZ, COD, COC, QCD, QCC and RGN.
``hd_cs`` keeps the coding, quantization and ROI values of every component of
that tile, and a later tile's first tile-part header is decided against them.
A header is built in three phases.

1. The enabled items of the main and tile-part headers are found by
   comparing records: coding values (levels, code-block size, style,
   transform, precinct sizes up to the component's levels), quantization
   values (guard bits, style, band values) and the ROI shift.
2. The byte length of every enabled item is summed, one item a clock, and
   each tile-part's ``Psot`` is found as 14 plus its packet bytes, plus the
   tile-part header items for tile-part 0.
3. Each marker is formed as a 64-byte image and shifted out a byte a clock.

The tile's ``TNsot`` is the plan's tile-part count. EOC follows the last
tile-part of a tile with the last-tile flag.

4.2 Output
----------

Bytes are packed into 16-byte words, in a 32-byte holding register, and the
words enter a 32-entry buffer. A burst is issued when the buffer holds as
many unsent words as the burst needs, or at the end of the tile. Its length
is the smaller of 16 beats and the beats left before the next 4 KB boundary,
so ``AWVALID`` is raised only with the whole burst buffered. W beats follow
their AW, at most four bursts are outstanding, and ``BREADY`` is high outside
reset.

Bytes at offsets of ``OUT_CAP`` and above are dropped before the packer, so
nothing is written past the capacity. The stream is still consumed to its end
so that the packet stage finishes the tile. The completion is reported after
the last B response, with the fields below.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``code``
     - ``AXI_B_WRITE`` after an error response, else ``OUT_FULL`` when the
       tile's bytes exceed ``OUT_CAP``, else ``OK``
   * - ``bytes``
     - Bytes written, the tile's byte count or ``OUT_CAP``
   * - ``MAIN_HEADER``
     - First tile, and the whole main header fits in ``OUT_CAP``
   * - ``EOC``
     - Last tile and no overflow

5. Ports
========

The ports of the two units are listed below. Every unit also has ``clk``,
``rst_n`` and ``flush``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Port
     - Type
     - Use
   * - ``hd_t2``
     - ``job``
     - ``hd_job_if.unit``
     - Tile job, descriptor and slot layout
   * - ``hd_t2``
     - ``alloc``
     - ``hd_alloc_if.dst``
     - Committed allocation and fill records from ``hd_rate``
   * - ``hd_t2``
     - ``axi``
     - ``hd_axi_rd_if.client``
     - Port B reads of summaries, pass entries and code bytes
   * - ``hd_t2``
     - ``pkt``
     - ``hd_pkt_if.src``
     - Tile-part plan and packet bytes
   * - ``hd_cs``
     - ``job``
     - ``hd_job_if.unit``
     - Tile job
   * - ``hd_cs``
     - ``pkt``
     - ``hd_pkt_if.dst``
     - Tile-part plan and packet bytes
   * - ``hd_cs``
     - ``axi``
     - ``hd_axi_wr_if.client``
     - Port B codestream writes
   * - ``hd_cs``
     - ``done``
     - ``hd_done_if.unit``
     - Tile completion

Each of the engine's readers holds up to 16 byte ranges in one store with
two read pointers. The address side takes a range before any of its beats
can return, and the beats on the way out retire it. A range keeps 16 bits
of byte count, enough for a block's pass entries (at most 255 of eight
bytes) or its code bytes. The reader keeps its beats in a two-port memory
(256 beats for pass entries, 128 for code bytes) ahead of four in flops,
and issues a burst only with room for all of its beats, so ``RREADY`` is
never low while read data is offered. A burst may follow the one being
accepted in the next clock, so a run of one-beat reads takes one clock each
while ``ARREADY`` is high. ``hd_rate`` uses the same reader
with a 256-beat memory.

6. Memories
===========

The memories of the real run are listed below with the macros that
``make memories`` chooses for them on commit 5136c0c. ``hd_rate`` holds its
own node memories and block records (rate stage datasheet).

.. list-table::
   :header-rows: 1

   * - Memory
     - Size
     - Wrapper
     - Macros
   * - Block state
     - Two banks of 2,048 x 80 bits
     - ``hd_ram_banked``
     - 2 x (1P 2048x64 + 2 x 1P 1024x16)
   * - Tag-tree nodes
     - 26 banks, 10,356 x 18 bits in all (section 3.1)
     - ``hd_ram_1p``
     - 44, levels 8 to 12 in flops
   * - Fill records
     - 4,096 x 39 bits
     - ``hd_ram_1p``
     - 2 x 1P 4096x16 + 1P 4096x8
   * - Beat payload ring of the header coder (section 3)
     - 64 x 95 bits
     - ``hd_ram_2p``
     - 3 x 2P 64x32
   * - Codeword segments of one block, four a word
     - 64 x 108 bits
     - ``hd_ram_1p``
     - 2 x 1P 64x64
   * - Header queue
     - 64 x 70 bits, and 4 x 70 bits in flops
     - ``hd_ram_2p``, ``hd_fifo``
     - 2 x 2P 64x22 + 2P 64x32
   * - Reader beats, pass entries
     - 256 x 128 bits, and 4 x 128 bits in flops
     - ``hd_ram_2p``, ``hd_fifo``
     - 4 x 2P 256x32
   * - Reader beats, code bytes
     - 128 x 128 bits, and 4 x 128 bits in flops
     - ``hd_ram_2p``, ``hd_fifo``
     - 4 x 2P 256x32
   * - Steps in flight
     - 16 x 138 bits
     - ``hd_fifo``
     - flops
   * - Blocks in flight
     - 18 x 12 bits and valid flags
     - none
     - flops
   * - Precinct descriptors
     - 2 x 200 bits, and one being set up
     - ``hd_fifo``
     - flops
   * - Reads in order: bursts, body reads
     - 64 x 1 bit, 32 x 1 bit
     - ``hd_fifo``
     - flops
   * - Band table
     - 64 x 128 bits (section 1.6)
     - ``hd_ram_1p``
     - 2 x 1P 64x64

The 71 macros take 4.94 mm² against the unit's budget of 5 mm² (``make
memories`` on commit 5136c0c), of which the block state takes 1.30 mm², the
tree levels 1.71 mm², the fill records 0.66 mm², the two readers 0.77 mm²,
the payload ring 0.16 mm² and the band table 0.10 mm².

A block's bytes never pass its code-byte area, at most 31,168 bytes
(encoder specification, section 9), so the block state and the fill records
keep lengths and byte counts in 15 bits, and Lblock, which never exceeds the
bit length of a segment, in 4. The block-state word holds the block's pass
count, zero bit-planes, Lblock, the passes and length sent before and in
the current layer, whether the current layer's point came from a fill
record, and the block's final length, 80 bits in all. The bound checkers
assert that every summary length and every fill record's byte count fits.

The block state is two one-port banks by block parity. A step reads its
block when it enters the read stage, and the block step writes the state
of an earlier step. A write whose bank is read in the same clock waits in a
two-entry queue of that bank, and a read of a waiting word takes it from
the queue. While a queue holds a write, the read stage takes no block step,
so the write drains in the next clock. The t2 tests' packet-stage clocks
changed by less than 0.1% in sum (``make test T=t2`` on commit ee8830e
against 4e54045).

The codeword segments of a block are written while its pass entries arrive
and read only while its contribution is sent, so their memory has one
port. A block has at most 148 passes, which fill 37 words.

A node word holds the value, the lower bound and the known flag of the
inclusion tree and the value and the known flag of the zero bit-plane
tree, 18 bits, and with ``TRIAL`` also a trial copy, 30 bits (section 3.4).
Levels 8 to 12 are kept in flops in both coders.

7. Verification
===============

``dv/unit/t2`` runs ``hd_rate`` and ``hd_t2`` on random tiles against a
packet model written from T.800 B.9, B.10 and B.12. The model builds its tag
trees from each block's first layer, as T.800 defines them, and places
blocks in precincts by their first band sample. It rebuilds its trees on
every run, so the rate model can run it many times on one tile. ``dv/unit/cs`` runs
``hd_cs`` against the marker writer of the reference model, which keeps the
main header's values. The
runs are listed below, all with random stalls on every channel and random
initial state.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
     - Result
   * - ``t2_chain_*``
     - Dry run then real run, 1 to 3 components, 0 to 3 levels, 1 to 4
       layers, all orders, SOP, EPH, tile-part split, unaligned origins
     - pass
   * - ``t2_chain_long_s3``
     - Blocks of up to 148 passes and lengths that grow Lblock
     - pass
   * - ``t2_direct_*``
     - Allocations with random thresholds and ``every_pass`` flags, so
       blocks enter in later layers and segments span layers
     - pass
   * - ``t2_four_comps_*``
     - Four components through the dry run and real run, with thresholds
       from the chain, at random and from budgets
     - pass
   * - ``t2_position_s9``
     - Twelve tiles across the five orders
     - pass
   * - ``t2_stuff_first_s6``
     - Header whose first byte is 0xFF, stuffed bit checked
     - pass
   * - ``t2_stuff_last_s7``
     - Header whose last byte is 0xFF, 0x00 appended
     - pass
   * - ``t2_full_tile_s13``
     - 4,096 blocks of up to three passes in one tile
     - pass
   * - ``t2_reset_*``
     - Reset during the dry run, during a body and in the first clock of a
       tile, then the tile again
     - pass
   * - ``t2_budget_*``
     - Budgeted tiles through the rate stage's search and fill steps,
       listed in the rate stage datasheet, section 5
     - pass
   * - ``t2_fill_*``
     - ``hd_t2`` alone with the model's thresholds and fill records, cut
       passes included, every order, SOP, EPH and tile-part split
     - pass
   * - ``t2_budget_reset_s19``
     - Reset in the middle of the rate stage's search, then the tile again
     - pass
   * - ``t2_one_pass_*``
     - Blocks of one pass that take every pass, back to back through the
       read-ahead, on 4,096 blocks without stalls and on random tiles with
       stalls
     - pass
   * - ``t2_empty_between_*``
     - Every pass in the first layer, so that in RPCL and CPRL the empty
       packets of later layers sit between full ones, with SOP and EPH
     - pass
   * - ``t2_read_stall_*``
     - Random thresholds under 50% to 60% port B stalls and read latency up
       to 100 clocks, so that many pass-table reads are in flight
     - pass
   * - ``t2_constrained_rpcl_s74``, ``t2_fill_constrained_rpcl_s75``
     - The first tile of the top-level ``constrained_s2``: 10 x 26, RPCL
       with SOP, levels 1, 1 and 5, one tight budget, a tile-part a
       resolution, through both stages and through ``hd_t2`` alone
     - pass
   * - ``t2_part_start_late_*``
     - Four components of up to five levels in RPCL and CPRL with
       tile-part split, where a packet's one header beat waits past its
       size report and the next packet starts a tile-part
     - pass
   * - ``t2_fill_queue_*``
     - ``hd_t2_fill`` alone: random records of up to sixteen layers, every
       lookup, misses at blocks without a record, ``left`` after a full walk
       and after a walk that leaves a layer's last record, the overrun flag
     - pass
   * - ``cs_rand_*``, ``cs_nostall_s3``
     - Random descriptors over several tiles, tile-part headers against the
       first tile, exact ``Psot``
     - pass
   * - ``cs_overflow_s4``
     - Capacities below the tile's size, no write past ``OUT_CAP``
     - pass
   * - ``cs_reset_*``
     - Reset in a tile header and in a body, then the tile again
     - pass

``make test T=t2`` on commit 5136c0c passed 124 tests, every test of the
folder's list but the two known failures of the rate stage (rate stage
datasheet, section 6). The ``cs`` tests were not run on that commit.

The bound checkers assert that the real run produces the tile-part sizes of
the final dry run and takes every fill record, that every block summary
loaded at tile start gives a pass count whose entries fit the slot's pass
table (16 + 8 bytes a pass within ``table_stride``), that the head of the
read-ahead queue holds while it waits, that a block step never offers an
operation while the engine sends a clear, and that port B never offers a
beat that the reader of its burst has no room for. They also assert that
the block state of every step queued in the read-ahead fits the widths of
the block-state memory, that the coder's packet number of every
``COP_OPEN`` equals the engine's count, and that the thresholds of the
allocation buffer hold while the engine runs. ``hd_t2_coder_chk`` asserts
the handshakes of the coder, that a clear never meets a tree operation in
flight, that every layout step of a tile comes before its marking and
coding, the widths of section 2, the address range of section 3.1, the
payload ring of section 3, and the stuffing rule over the header byte stream
outside SOP and EPH. ``hd_t2_level_chk``, bound to every tree level,
asserts the node range and the bank ports of section 3.1 and the trial
rule of section 3.4. ``hd_t2_fetch_chk``, bound to every ``hd_t2_fetch``,
asserts that a refused request holds, that its byte count fits the bits
kept, that the stored and waiting ranges stay within the store, and that
no range is retired before the address side has taken it.
``hd_t2_iter_chk`` asserts the search bound of section 1.3. The trial
operation is driven only through the rate stage's dry run in the chained
tests.

The testbench prints the packet stage's clocks of every tile, from the job
handshake to the last packet byte, and their sum over the test. The sums of
the largest tests on the revision before the stream of walk steps and on
this revision, with the same testbench, are listed below (``make test
T=t2``; 30% output stalls and a read latency of 20 clocks unless the test
sets others).

.. list-table::
   :header-rows: 1

   * - Test
     - Clocks before
     - Clocks now
   * - ``t2_full_tile_s13``
     - 93,268
     - 82,222
   * - ``t2_direct_s8``
     - 246,114
     - 127,288
   * - ``t2_position_s9``
     - 222,427
     - 140,515
   * - ``t2_four_comps_direct_s21``
     - 230,380
     - 124,520
   * - ``t2_chain_long_s3``
     - 244,776
     - 187,393
   * - ``t2_four_comps_s20``
     - 209,658
     - 129,749
   * - ``t2_read_stall_s56``
     - 105,549
     - 52,739
   * - ``t2_budget_s15``
     - 42,154
     - 19,320

The banked block state and the iterator of section 1.3 moved these sums by
less than 1.3% (``make test T=t2`` on commit c78dff6 against 4e54045),
because the packet stage of these tiles waits on the output and the coder,
not on the iterator. Over the t2 tests the commit sweeps of the rate stage,
which walk the same iterator, took 224,923 clocks against 239,914.

The bound checker ``hd_t2_perf_chk`` prints a ``PERF t2`` line a tile, in
the unit tests and at the top level. It gives the clocks from the job to
the end of the run, the clock of the last packet byte, the packets, the
block steps of all walks, the coder operations, the body and header beats
on the output, the pass entries taken, and every clock charged to one cause
in this order: ``setup`` (band table, summaries, node clear, layout walks),
``tail`` (tile-part sizes and the node clear request), ``output`` (a beat
leaves), ``out_stall`` (a beat waits for ``ready``), ``body_wait`` (a body
beat is not yet read), ``fetch_wait`` (the block step waits for pass
entries), ``coder_wait`` (the coder refuses an operation), ``iter_wait`` (no
step is in the pipeline and the coder is empty) and ``header_wait`` (the
output waits for the coder's next header bytes). A run bound by the output
port shows most clocks as ``output``.

On the back-to-back 64 x 64 three-component lossless tiles of
``perf_small`` (``make perf``, 16 tiles, port B read latency 100 clocks),
measured on commit 89bfd15, which has the position iterator that this
revision leaves out and not the banked block-state memories, the packet
stage takes 2,408 clocks a tile (0.196 a sample) from its first
port B read to its last, against 11,266 (0.917 a sample) on the revision
before. The ``PERF t2`` lines give 2,398 clocks a tile from the job to the
end of the run against 11,459, of which 757 are set-up (summaries and
layout walks), 1,129 output beats (about 1,065 body and 64 header beats),
436 waits for body beats and 41 for header bytes. The tile period is 19,242
clocks (1.566 cycles a sample) against 17,846 (1.452). The packet stage is
idle for most of the period, which the front and coding stages now set (MQ
busy 41.9% against 45.3%). Each tile's slot is freed about 9,000 clocks
earlier, so the front stage of a later tile starts earlier and overlaps
more of the coding of the two tiles before it; whether that contention
slows the coding stage was not measured.

The set-up of a tile without the node clear is bound by the summary reads,
16 in flight against the read latency, and the first body beat of a tile
waits one read latency. A precinct of more blocks than the body reader's
16 requests holds the marking walk of the next packet until its own body
has nearly left, because the body steps issue their reads in walk order.

8. Synthesis
============

``hd_t2`` was synthesized and timed before placement at the slow corner of
IHP SG13G2 and 64 MHz with ``make synth U=t2`` on commit 4061b18. The
results are listed below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Standard cells
     - 159,282, against a budget of 90,000
   * - Flops
     - 28,199, against a budget of 15,000
   * - SRAM macros
     - 68, 4.60 mm² (section 6)
   * - Worst setup slack
     - +0.531 ns, inside the bit packer
   * - Worst hold slack before placement
     - -1.010 ns, band table address into its macro

The hold figure is the macro's hold time against an ideal clock with no
wire delay, which the layout flow repairs with delay cells. The same run on
commit d3fe06f, whose band table held 148-bit entries in three macros, gave
160,299 cells, 28,268 flops and the same slacks, on commit c21cda9, before
the tree codes changed, 165,330 cells and the same flops and slacks, and on
commit c78dff6, with the band table in flops,
186,427 cells, 35,797 flops and +1.111 ns. The path through the iterator
was not timed on its own in these runs. On commit ee8830e, with the
stepping iterator, the unit took 184,165 cells and 35,273 flops, its
iterator 8,153 cells and 161 flops. In ``make synth U=rate`` on commit
c78dff6 the worst path through the iterator (``report_checks`` through its
cells), from the rate stage's block state through ``advance`` to the
iterator's state register, had +0.550 ns. It missed by 0.612 ns on commit
843cb9c, where ``advance`` also took the candidate. The largest sub-units
on commit d3fe06f are listed below.

.. list-table::
   :header-rows: 1

   * - Sub-unit
     - Cells
     - Flops
   * - Header coder (``u_hdr``), of which the tree levels
     - 76,318, 42,610
     - 11,086, 8,276
   * - Read-ahead (``hd_t2_ahead``), of which its queue of 16 steps
     - 15,005, 8,570
     - 3,206, 2,669
   * - Body reader and pass-entry reader (``hd_t2_reads``)
     - 14,881
     - 4,197
   * - Iterator (``hd_t2_iter``)
     - 10,371
     - 692
   * - Bit packer (``hd_t2_pack``)
     - 7,883
     - 565
   * - Sequencer, descriptor and thresholds (``hd_t2_engine`` itself)
     - 7,619
     - 3,407
   * - Band and precinct geometry (``hd_t2_geom``)
     - 7,404
     - 448
   * - Tile-part and layer counts (``hd_t2_parts``)
     - 7,045
     - 1,568
   * - Precinct walk (``hd_t2_walk``)
     - 5,391
     - 947
   * - Block step (``hd_t2_block``)
     - 4,770
     - 370
   * - Block state with its write queues
     - 3,122
     - 452
   * - Header queue and output (``hd_t2_output``)
     - 1,683
     - 311
