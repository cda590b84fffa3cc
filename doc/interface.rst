=================================
Hoddesdon-J2K Interface Datasheet
=================================

1. Ports
========

The encoder has one clock, one synchronous active-low reset, an APB4 register
slave, one level interrupt and two AXI4 masters with 128-bit data. Every port
is sampled on the rising edge of ``clk``. The flat ports of ``hd_top`` are
listed below.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 64 MHz in the shipped build
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - Byte address, word aligned
   * - ``pwdata``
     - in
     - 32
     - Write data
   * - ``pstrb``
     - in
     - 4
     - Write strobes; a register write with a partial strobe updates only
       the enabled bytes. Command bits (``CTRL``, ``PERF_CTRL``) and W1C
       clears act only through enabled bytes, and ``SUBMIT`` and
       ``STAT_POP`` act on any write whatever its strobes
   * - ``pprot``
     - in
     - 3
     - Ignored
   * - ``pready``, ``prdata``, ``pslverr``
     - out
     - 1, 32, 1
     - APB4 response
   * - ``irq``
     - out
     - 1
     - Level interrupt driven from a flop, high from the clock after an
       enabled cause is pending
   * - ``a_*``
     - out/in
     - AXI4
     - Port A master: pixel reads, coefficient writes and reads
   * - ``b_*``
     - out/in
     - AXI4
     - Port B master: code bytes, pass tables and codestream

Each AXI port carries the five channels with ``ID`` (5 bits), ``ADDR``
(32 bits), ``LEN``, ``SIZE``, ``BURST``, ``LOCK``, ``CACHE``, ``PROT`` and
``QOS`` on AW and AR, ``DATA``, ``STRB`` and ``LAST`` on W, ``ID`` and
``RESP`` on B, and ``ID``, ``DATA``, ``RESP`` and ``LAST`` on R. Signal names
follow the AXI4 specification with the port letter in front, for example
``a_arvalid`` and ``b_wdata``.

2. Reset
========

``rst_n`` is sampled on the clock, and the state is reset at every rising
edge at which it is low. While ``rst_n`` is low, ``pready``, ``pslverr``,
``irq`` and every AXI ``VALID`` and ``READY`` output (``ARVALID``,
``RREADY``, ``AWVALID``, ``WVALID`` and ``BREADY``) are low, so no port
accepts a transfer. ``prdata`` is zero from the first such edge.

A reset stops every tile at once. It writes no status entry and completes
no AXI transaction, so a reset in the middle of traffic abandons every
outstanding burst, including write bursts whose data was only partly sent.
The memory system behind the ports must be reset with the encoder, because
the encoder never accepts the responses of transactions issued before the
reset.

The state after reset is listed below.

.. list-table::
   :header-rows: 1

   * - State
     - Value after reset
   * - Descriptor queue and status queue
     - Empty, ``STATE`` reads zero
   * - ``DESC`` staging words
     - Zero
   * - ``WORK_BASE``, ``SLOT_SIZE``, ``IRQ_ENABLE``, ``IRQ_STATUS``
     - Zero
   * - Performance counters
     - Zero, counting from the first clock after reset
   * - Main header of the current image
     - None, so the first descriptor must be a first tile
   * - Abort state
     - Running, not halted

The first clock edge with ``rst_n`` high leaves reset. An APB access may
start in that clock and completes as it would at any later time, including
a ``SUBMIT``. A descriptor submitted then is handled like any other, and its
first AXI address appears no earlier than the second clock after reset.

The encoder has one clock domain and one reset, so no reset of part of the
block exists.

3. Register Map
===============

Registers are 32 bits wide and word aligned. A read of an unmapped address
returns zero with ``pslverr`` low. A read of a write-only register returns
zero and has no effect. A write to an unmapped or read-only address
is ignored with ``pslverr`` low. The map is listed below; the C header
``sw/hd_regs.h`` carries the same offsets and fields.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x484A324B
   * - 0x004
     - ``BUILD``
     - RO
     - Build parameters and version
   * - 0x008
     - ``CTRL``
     - WO
     - Abort, resume and flush commands
   * - 0x00C
     - ``STATE``
     - RO
     - Busy, halted and queue levels
   * - 0x010
     - ``IRQ_STATUS``
     - RW1C
     - Pending interrupt causes
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - Interrupt cause enables
   * - 0x018
     - ``SUBMIT``
     - WO
     - Any write queues the staging descriptor
   * - 0x020
     - ``STAT_INFO``
     - RO
     - Head of the status queue: valid, result and tile index
   * - 0x024
     - ``STAT_BYTES``
     - RO
     - Head of the status queue: output byte count
   * - 0x028
     - ``STAT_FLAGS``
     - RO
     - Head of the status queue: flags or refusal reason
   * - 0x02C
     - ``STAT_POP``
     - WO
     - Any write removes the head of the status queue
   * - 0x030
     - ``WORK_BASE``
     - RW
     - Work-area base address, 16-byte aligned
   * - 0x034
     - ``SLOT_SIZE``
     - RW
     - Size of one tile slot in bytes, a multiple of 16
   * - 0x040
     - ``PERF_CTRL``
     - WO
     - Bit 0 clears every performance counter
   * - 0x044
     - ``PERF_CYCLES``
     - RO
     - Clocks since the last clear
   * - 0x048
     - ``PERF_CODING``
     - RO
     - Clocks in which at least one lane had a block assigned
   * - 0x04C
     - ``PERF_LANE_BUSY``
     - RO
     - Sum over lanes of clocks with a block assigned
   * - 0x050
     - ``PERF_MQ_ACTIVE``
     - RO
     - Sum over lanes of clocks in which the MQ coder took a pair
   * - 0x054
     - ``PERF_TILES``
     - RO
     - Status entries written since the last clear
   * - 0x100 to 0x2FC
     - ``DESC[0..127]``
     - RW
     - Staging descriptor words (section 4)

Counters wrap at 2^32.

3.1 Register fields
-------------------

The fields of the control and status registers are listed below. Unlisted
bits read as zero.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``BUILD``
     - 4:0
     - ``CODERS``
     - NUM_CODERS of the build
   * - ``BUILD``
     - 11:8
     - ``CB_MAX_LOG2``
     - Largest code-block exponent
   * - ``BUILD``
     - 14:12
     - ``LEVELS_MAX``
     - Largest decomposition level count
   * - ``BUILD``
     - 31:16
     - ``VERSION``
     - 0x0001
   * - ``CTRL``
     - 0
     - ``ABORT``
     - Stop every tile in flight (section 8)
   * - ``CTRL``
     - 1
     - ``RESUME``
     - Leave the halted state and continue with the queue
   * - ``CTRL``
     - 2
     - ``FLUSH``
     - Leave the halted state and discard every queued descriptor
   * - ``STATE``
     - 0
     - ``BUSY``
     - A tile is in flight or an abort is in progress
   * - ``STATE``
     - 1
     - ``HALTED``
     - The queue is halted after an abort
   * - ``STATE``
     - 11:8
     - ``QUEUE_COUNT``
     - Descriptors held, 0 to 8
   * - ``STATE``
     - 15:12
     - ``STATUS_COUNT``
     - Status entries held, 0 to 8
   * - ``IRQ_*``
     - 0
     - ``DONE``
     - A status entry was written
   * - ``IRQ_*``
     - 1
     - ``ERROR``
     - A status entry with a result other than OK was written
   * - ``IRQ_*``
     - 2
     - ``HALTED``
     - The queue halted
   * - ``IRQ_*``
     - 3
     - ``SPACE``
     - The descriptor queue went from full to not full
   * - ``STAT_INFO``
     - 31
     - ``VALID``
     - The status queue is not empty; every other field of the three
       ``STAT_*`` registers reads zero when it is clear
   * - ``STAT_INFO``
     - 23:16
     - ``RESULT``
     - Result code (section 6)
   * - ``STAT_INFO``
     - 15:0
     - ``TILE``
     - Tile index (``Isot``)
   * - ``STAT_FLAGS``
     - 7:0
     - ``FLAGS``
     - Flags of a completed tile, or the refusal reason of a refused one

A cause bit of ``IRQ_STATUS`` is set by its event whether or not it is
enabled. ``irq`` is registered: it holds the OR of the causes that were
both pending and enabled in the clock before. Several causes can be set in the same clock. A write of one clears a
cause, and a cause whose event happens in the same clock as the clearing write
stays set.

4. Job Descriptor
=================

Software writes a descriptor into the staging words ``DESC`` and then writes
``SUBMIT``. The staging words are only read when ``SUBMIT`` is written, so
software may prepare the next descriptor while tiles are in flight. A
descriptor is copied into the queue as a whole. Staging words keep their
values after a submit.

The descriptor words are listed below. Word *n* is at offset 0x100 + 4 *n*.
Reference-grid values are 32-bit unsigned.

.. list-table::
   :header-rows: 1

   * - Word
     - Name
     - Content
   * - 0 to 7
     - ``XSIZ`` .. ``YTOSIZ``
     - Xsiz, Ysiz, XOsiz, YOsiz, XTsiz, YTsiz, XTOsiz, YTOsiz in this order
   * - 8
     - ``TILE_POS``
     - Tile column in 15:0, tile row in 31:16
   * - 9
     - ``TILE_GRID``
     - Tiles across in 15:0, tiles down in 31:16
   * - 10
     - ``JOB``
     - 2:0 component count, 3 MCT, 6:4 progression, 12:8 layer count,
       13 SOP, 14 EPH, 15 first tile, 16 last tile, 17 tile-part split
   * - 11
     - ``OUT_ADDR``
     - Output address of this tile's bytes, 16-byte aligned
   * - 12
     - ``OUT_CAP``
     - Output capacity in bytes; ``OUT_ADDR + OUT_CAP`` must not exceed 2^32
   * - 13
     - ``ROI_ENABLE``
     - 3:0 enables of the four ROI rectangles
   * - 14 + 2 *k*
     - ``ROI_RECT_k_LO``
     - 15:0 x0, 31:16 y0 of rectangle *k*
   * - 15 + 2 *k*
     - ``ROI_RECT_k_HI``
     - 15:0 x1, 31:16 y1 of rectangle *k* (exclusive)
   * - 22 + *l*
     - ``BUDGET_l``
     - Cumulative byte budget of layer *l* (0 to 15), zero for none
   * - 40 + 16 *c*
     - ``COMP_c_CFG``
     - 4:0 precision, 5 signed, 6 irreversible (9/7), 10:8 levels,
       15:12 xcb, 19:16 ycb, 25:20 code-block style, 30:28 guard bits
   * - 41 + 16 *c*
     - ``COMP_c_BASE``
     - Source base address of component *c*, 2-byte aligned; every source
       sample of the tile must lie below 2^32
   * - 42 + 16 *c*
     - ``COMP_c_STRIDE``
     - Source line stride in bytes, even
   * - 43 + 16 *c*
     - ``COMP_c_PREC_LO``
     - Precinct bytes of resolutions 0 to 3, resolution 0 in 7:0
   * - 44 + 16 *c*
     - ``COMP_c_PREC_HI``
     - Precinct bytes of resolutions 4 and 5 in 15:0, ROI shift in 23:16
   * - 45 + 16 *c* + *k*
     - ``COMP_c_STEP_k``
     - Step sizes of bands 2 *k* (15:0) and 2 *k* + 1 (31:16)

Other words up to 127 are reserved. They read back what was written and have
no effect.

4.1 Field rules
---------------

The progression codes are 0 LRCP, 1 RLCP, 2 RPCL, 3 PCRL and 4 CPRL, as in
the COD marker. A precinct byte holds PPx in bits 3:0 and PPy in bits 7:4, as
in the COD marker. The code-block style holds the six style bits of the COD
marker (bit 0 bypass, 1 reset, 2 terminate-all, 3 vertically causal,
4 predictable termination, 5 segmentation symbols). A step size holds the
exponent in bits 15:11 and the mantissa in bits 10:0, as in an expounded QCD
marker, and the bands of a component are numbered in QCD order (LL of the
lowest resolution, then HL, LH and HH of each higher resolution). Step sizes
of a reversible component are ignored, because its exponents are fixed by
the encoder specification.

Sources are 16-bit little-endian containers. Sample (x, y) of component *c*
of the image is read at ``COMP_c_BASE + (y - YOsiz) * COMP_c_STRIDE +
2 * (x - XOsiz)``. The low *precision* bits of the container are used; an
unsigned sample is zero-extended and a signed sample sign-extended from its
precision.

ROI rectangles are given on the reference grid relative to the tile origin
(tx0, ty0). A sample of a component with a nonzero ROI shift is in the ROI
when it lies in any enabled rectangle after the rectangle is mapped to the
subband as the encoder specification describes.

The legal range of every field and the refusal rules are given in the encoder
specification, section 13. A refused descriptor produces a status entry with
result ``REFUSED`` and no output bytes.

5. Queue, Status and Interrupt
==============================

The descriptor queue holds eight descriptors in submission order. A write to
``SUBMIT`` when the queue holds eight descriptors ends with ``pslverr`` high
and changes nothing. Otherwise the descriptor is appended, ``pready`` is held
low while it is copied (at most 130 clocks), and ``pslverr`` is low. Tiles
start in queue order. A descriptor stays in the queue until its status entry
is written.

The status queue holds eight entries in completion order. Refused descriptors
complete at once, so their entries can overtake the entries of earlier tiles
still in flight. A tile whose completion finds the status queue full waits
until software pops an entry, and the stages behind it wait with it. A write
to ``STAT_POP`` when the queue is empty ends with ``pslverr`` high and changes
nothing. Reading the ``STAT_*`` registers never changes the queue.

6. Results
==========

The result codes of a status entry are listed below.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0x00
     - ``OK``
     - Tile written; ``STAT_BYTES`` holds its byte count
   * - 0x01
     - ``REFUSED``
     - Descriptor refused; ``FLAGS`` holds the reason; nothing written
   * - 0x02
     - ``AXI_A_READ``
     - Error response on a port A read of this tile
   * - 0x03
     - ``AXI_A_WRITE``
     - Error response on a port A write of this tile
   * - 0x04
     - ``AXI_B_READ``
     - Error response on a port B read of this tile
   * - 0x05
     - ``AXI_B_WRITE``
     - Error response on a port B write of this tile
   * - 0x06
     - ``OUT_FULL``
     - The tile's bytes exceed ``OUT_CAP``; nothing is written past it
   * - 0x07
     - ``COEF_OVERFLOW``
     - A quantized magnitude needs more than Mb bits (too few guard bits)
   * - 0x08
     - ``ABORTED``
     - The tile was in flight when an abort happened (section 8)

The flags of a completed tile are listed below.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Meaning
   * - 0
     - ``BUDGET_IMPOSSIBLE``
     - A layer's budget was below its mandatory bytes
   * - 1
     - ``AREA_OVERFLOW``
     - A code block stopped at the end of its code-byte area
   * - 2
     - ``MAIN_HEADER``
     - The output starts with SOC and the main header
   * - 3
     - ``EOC``
     - The output ends with EOC

``STAT_BYTES`` counts the bytes written at ``OUT_ADDR`` for ``OK`` and holds
``OUT_CAP`` for ``OUT_FULL``. It is zero for every other result. An entry of a
completed tile is written only after every write of the tile's output has its
response, so the bytes are in memory when software sees the entry.

7. Work Area and Tile Slots
===========================

The work area starts at ``WORK_BASE`` and holds three tile slots of
``SLOT_SIZE`` bytes each, slot *n* at ``WORK_BASE + n * SLOT_SIZE``. Slots are
used in turn. After a reset the first tile takes slot 0, and the rotation goes
on unchanged across aborts and ``WORK_BASE`` writes. A slot holds the tile's coefficients, one code-byte area per
code block and one pass table per code block, laid out as the encoder
specification, section 9, gives it. A descriptor whose layout does not fit in
``SLOT_SIZE`` is refused.

A tile takes the next slot when it is given to the front stage and holds
it until its status entry is written, which is after the last codestream
write response of the tile has returned.

``WORK_BASE`` and ``SLOT_SIZE`` can be written only while ``STATE.BUSY`` is
clear and the descriptor queue is empty. A write at any other time ends with
``pslverr`` high and changes nothing. The encoder reads and writes the work
area only inside the slots, and the source and output areas only as the
descriptors give them. Software must keep the work area, the sources and the
outputs apart.

8. Errors and Abort
===================

8.1 Abort sequence
------------------

A tile is in flight from the clock in which its descriptor is given a tile
slot until its status entry is written. An abort stops every tile in flight.
It starts in the clock in which one of the following happens while the queue
runs (``STATE.HALTED`` clear and no abort in progress):

* a write of ``CTRL.ABORT`` while ``STATE.BUSY`` is set,
* an ``SLVERR`` or ``DECERR`` response on any channel of either port,
* a tile completion with a result other than ``OK`` (``OUT_FULL`` or
  ``COEF_OVERFLOW``).

From the clock after the abort starts, ``STATE.BUSY`` stays set until the
queue halts, and the encoder behaves as follows.

1. No stage is given a tile, no descriptor is loaded, validated or refused,
   and no status entry of a completed tile is written. A completion that
   arrives now is dropped and its tile is reported by the abort.
2. No address is granted to a port later than the clock after the one in
   which the abort starts, because an error response is registered once
   before it reaches the arbiters. ``ARVALID`` and ``AWVALID`` can rise in
   the two clocks after the start and never later. An address on a port
   stays until its handshake.
3. A unit that still offers an address inside the encoder has it accepted
   and answered inside the encoder, so it never appears on a port.
4. Every write burst whose address was issued receives all its beats with
   their own data and strobes. ``RREADY`` and ``BREADY`` stay high, and
   every outstanding read burst and write response is accepted.
5. When both ports have no outstanding transaction, and no sooner than
   eight clocks after the start, one status entry is written for every
   tile in flight, oldest first, each as soon as the status queue has room.
6. The queue halts. ``STATE.HALTED`` is set, ``STATE.BUSY`` clears and the
   ``HALTED`` cause is raised in the same clock.

No transaction is lost, because every address issued before the abort
completes with all its beats and its response, and none is issued after
it. The abort completes only when the memory system has answered every
outstanding transaction, so a port held off (``WREADY`` or ``RVALID`` low
for a long time) delays the halt by as long. Error responses that arrive
after the abort has started are accepted and ignored.

8.2 Status entries of an abort
------------------------------

The tile that caused the abort (the faulting tile) gets the result of its
cause, and every other tile in flight gets ``ABORTED``. An abort by command
has no faulting tile. ``STAT_BYTES`` is zero in every entry written by an
abort except ``OUT_FULL``, where it is ``OUT_CAP``. ``FLAGS`` holds the
``AREA_OVERFLOW`` and ``BUDGET_IMPOSSIBLE`` flags that the coding and rate
stages had reported for the tile before the abort, and for ``OUT_FULL``
also ``MAIN_HEADER`` when the tile is a first tile and its whole main header
lies within ``OUT_CAP``. The ``DONE`` cause is raised
for every entry and the ``ERROR`` cause for every entry of a result other
than ``OK``.

The bytes at ``OUT_ADDR`` of an aborted or faulting tile are undefined,
except that nothing is written outside ``OUT_ADDR`` to ``OUT_ADDR +
OUT_CAP - 1``, and for ``OUT_FULL`` the first ``OUT_CAP`` bytes of the
tile's output are written.

The faulting tile of each cause is listed below. The tile stages named
are those of the encoder specification (front, coding, rate and packet).
When two causes meet in one clock, the first row of the table wins. When
the named tile is no longer in flight, the oldest tile in flight is the
faulting tile.

.. list-table::
   :header-rows: 1

   * - Cause
     - Port, channel, ID
     - Result
     - Faulting tile
   * - Error on a pixel read
     - A, read, 0
     - ``AXI_A_READ``
     - The tile last given to the front stage
   * - Error on a coefficient read (block fetch)
     - A, read, 1
     - ``AXI_A_READ``
     - The oldest tile not yet given to the rate stage
   * - Error on a coefficient write
     - A, write, 0
     - ``AXI_A_WRITE``
     - The oldest tile whose front stage has not completed
   * - Error on a pass-table read of the rate stage
     - B, read, 0
     - ``AXI_B_READ``
     - The tile last given to the rate stage
   * - Error on a pass-table or code-byte read of the packet stage
     - B, read, 1
     - ``AXI_B_READ``
     - The tile last given to the packet stage
   * - Error on a code-byte or pass-table write of a lane
     - B, write, 0 to 15
     - ``AXI_B_WRITE``
     - The oldest tile not yet given to the rate stage
   * - Error on a codestream write
     - B, write, 16
     - ``AXI_B_WRITE``
     - The tile last given to the packet stage
   * - Coefficient overflow
     - none
     - ``COEF_OVERFLOW``
     - The tile whose front stage reports it
   * - Output capacity overflow
     - none
     - ``OUT_FULL``
     - The tile whose packet stage reports it, after it has written
       ``OUT_CAP`` bytes
   * - ``CTRL.ABORT``
     - none
     - none
     - None, every tile in flight gets ``ABORTED``

An error on a coefficient read or a lane write is given to the oldest tile
of the coding stage, because the port does not tell which tile the block
belongs to. When blocks of two tiles are in the coding stage, an error on
a block of the later tile is reported on the earlier one, and the later
one gets ``ABORTED``.

A command abort gives the same entries whatever stage the tiles are in:
every tile in flight, in the front, coding, rate or packet stage, or
waiting between them, gets ``ABORTED`` with no bytes.

8.3 Events that do not abort
----------------------------

The events below end or mark one tile only, and every other tile goes on.

.. list-table::
   :header-rows: 1

   * - Event
     - Status entry
   * - A code block's bytes reach the end of its code-byte area
     - The tile completes with ``OK`` and its real byte count, with
       ``AREA_OVERFLOW`` set. The block stops at its last pass that fits.
   * - A layer's budget is below its mandatory bytes
     - The tile completes with ``OK`` and a valid codestream, with
       ``BUDGET_IMPOSSIBLE`` set.
   * - A descriptor breaks a rule of the encoder specification
     - ``REFUSED`` with the reason in ``FLAGS``, no bytes and no AXI
       transaction, written as soon as validation ends and the status
       queue has room. Refusal reasons are those of the encoder
       specification, section 13, and every reason behaves alike.

8.4 Resume and flush
--------------------

After an abort the queue stays halted. The descriptors that had no tile
slot when the abort started stay queued, in submission order, and are
validated again when the queue runs. The commands are listed below.

.. list-table::
   :header-rows: 1

   * - Command
     - State
     - Effect
   * - ``RESUME``
     - Halted
     - ``STATE.HALTED`` clears, and the oldest queued descriptor is loaded
       and validated
   * - ``FLUSH``
     - Halted
     - ``STATE.HALTED`` clears and every queued descriptor is discarded
       without a status entry. ``SPACE`` is raised if the queue was full.
   * - ``RESUME`` and ``FLUSH`` together
     - Halted
     - As ``FLUSH``
   * - ``RESUME`` or ``FLUSH``
     - Not halted
     - Ignored
   * - ``ABORT``
     - Halted, abort in progress, or ``STATE.BUSY`` clear
     - Ignored
   * - ``ABORT`` with ``RESUME`` or ``FLUSH``
     - Running with ``STATE.BUSY`` set
     - Abort; the other commands are ignored

Status entries already in the status queue are kept by both commands.

9. AXI Behaviour
================

Both ports are AXI4 masters with 128-bit data. Every burst is INCR, with
``SIZE`` 16 bytes, ``LEN`` from 0 to 15, ``LOCK``, ``CACHE``, ``PROT`` and
``QOS`` zero, a 16-byte aligned address, and no crossing of a 4 KB boundary.
Write strobes may be partial on any beat of a burst that writes code bytes,
pass tables or codestream, and on the first and last beats of a coefficient
row. Reads always fetch whole beats.

The clients and their IDs are listed below.

.. list-table::
   :header-rows: 1

   * - Port
     - Channel
     - ID
     - Client
     - Outstanding bursts
   * - A
     - read
     - 0
     - hd_ingest pixel fetch
     - 8
   * - A
     - read
     - 1
     - hd_cbsched block fetch
     - 8
   * - A
     - write
     - 0
     - hd_quant coefficient writer
     - 8
   * - B
     - read
     - 0
     - hd_rate pass tables
     - 8
   * - B
     - read
     - 1
     - hd_t2 pass tables and code bytes
     - 8
   * - B
     - write
     - 0 to 15
     - lane *n* code bytes and pass table
     - 4
   * - B
     - write
     - 16
     - hd_cs codestream
     - 4

The encoder obeys the following rules, which the memory system may rely on.

* ``ARVALID`` is raised only when the client has room for the whole burst,
  so ``RREADY`` is high whenever ``RVALID`` is high.
* ``AWVALID`` is raised only when the whole burst's data is buffered, and the
  W beats come in the order of the AWs and may be sent before their AW is
  accepted. ``WVALID`` never waits for a
  read. ``BREADY`` is always high.
* Responses with different IDs may return in any order. Responses with one
  ID must return in issue order, as AXI4 requires.
* The encoder never reads an address while a write to it is outstanding. A
  result written through one port is read back only after its write response
  has returned.
* ``VALID`` outputs, once raised, stay high with stable payload until the
  handshake.

An error response (``SLVERR`` or ``DECERR``) on any beat of a read burst or
on a write response starts an abort (section 8). ``EXOKAY`` is treated as
``OKAY``.

10. Concurrent Requests
=======================

The cases in which two requests meet on one register, queue or resource, and
their outcome, are listed below. A register write, ``SUBMIT`` and
``STAT_POP`` take effect in the access clock of the write (``pready``
high), and a read takes its value in the setup clock. An event that raises
an interrupt cause sets the cause bit in the clock in which it happens (for
a status entry, the clock in which the entry is written), and ``irq``
follows from the registered cause bits one clock later.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``SUBMIT`` while the descriptor queue is full
     - ``pslverr``; queue and staging unchanged
   * - ``SUBMIT`` in the clock in which a status write frees a slot
     - The slot is freed first, so the submit succeeds
   * - ``STAT_POP`` while the status queue is empty
     - ``pslverr``; nothing changes
   * - ``STAT_POP`` in the clock in which a status entry is written
     - Both happen, and the pop ends with ``pslverr`` low. The pop removes
       the old head, or the new entry if the queue was empty, in which case
       that entry is never read but still raises its causes and counts in
       ``PERF_TILES``
   * - Read of a ``STAT_*`` or ``STATE`` register in the clock in which a
       status entry is written
     - The value is taken in the setup clock of the access, so an entry
       written in that clock or later is seen only by the next read
   * - ``SUBMIT`` right after a ``SUBMIT`` (back to back)
     - The second starts after the first has ended, because a ``SUBMIT``
       holds ``pready`` low while it is copied, and each is accepted or
       refused on its own
   * - Status entry due while the status queue is full
     - The completing stage waits; no entry is lost
   * - Staging write while tiles are in flight
     - Allowed; tiles in flight use their own copies
   * - ``WORK_BASE`` or ``SLOT_SIZE`` write while busy or queued
     - ``pslverr``; register unchanged
   * - Two interrupt causes in one clock
     - Both cause bits are set
   * - ``IRQ_STATUS`` clear in the clock of a new event of that cause
     - The cause stays set
   * - ``CTRL.ABORT`` while an abort is in progress, the queue is halted
       or ``STATE.BUSY`` is clear
     - Ignored
   * - Abort in the clock of a tile completion or a refusal
     - The completion or refusal is written as usual, and the abort
       reports the other tiles in flight
   * - Tile completion during an abort
     - Dropped; the tile is reported by the abort
   * - Error responses on both ports in one clock
     - Port A's is reported; every tile in flight is ended (section 8)
   * - Responses of different IDs on one port
     - Any order is accepted
   * - Reads and writes of one port in one clock
     - Independent; read and write channels never wait on each other
   * - Two clients of one port requesting in one clock
     - Round-robin per burst, in ID order from the last winner
   * - Codestream write responses (port B, ID 16) held
     - The codestream writer stops issuing after four outstanding bursts,
       and the packet stage stops once the writer's 32-beat buffer is
       full. Lane bursts (IDs 0 to 15) are still granted and their W beats
       still pass, so the coding stage goes on, and the rate stage
       allocates the next tile. Because the tile in the packet stage keeps
       its slot (section 7), only the two tiles after it are fetched and
       coded. The front and coding stages then wait until its responses
       return.
   * - ``PERF_CTRL`` clear in the clock of a counter increment
     - The counter reads zero afterwards
