======================================
Hoddesdon-J2K Control and AXI Arbiters
======================================

1. Design
=========

``hd_ctrl`` holds the APB register file, the descriptor and status queues,
descriptor validation and the sequencing of tiles through the four stages.
It is split into the submodules listed below.

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``hd_ctrl_regs``
     - APB slave, staging words, interrupt, work-area registers, counters
   * - ``hd_ctrl_queue``
     - Descriptor RAM (``hd_ram_2p``, 1,024 x 32), submission order,
       descriptor loader, status queue
   * - ``hd_ctrl_check``
     - Refusal rules, tile bounds, slot layout
   * - ``hd_ctrl_bands``
     - Band walk: block count, magnitude bits, P_max, node total
   * - ``hd_ctrl_nodes``
     - Tag-tree node count of one band
   * - ``hd_ctrl_mul``
     - 32 x 16 shift-add multiplier, one bit a clock
   * - ``hd_ctrl_seq``
     - Tile slots, stage hand-off, completions, abort

The staging words are flops. A write of ``SUBMIT`` takes the lowest free
descriptor slot and copies the 128 words into it, one a clock, while
``pready`` is low. The access phase lasts 130 clocks. The slot index then
enters an eight-entry order FIFO. A slot stays allocated until the status
entry of its descriptor is written, so refused descriptors can free their
slot ahead of earlier tiles still in flight.

Read data is registered in the setup phase, so every read completes in its
first access clock. A ``STAT_POP`` that meets a status entry arriving in the
empty queue removes that entry in the same clock. ``BUSY`` is set while a tile slot is taken or an abort is
in progress. ``WORK_BASE`` and ``SLOT_SIZE`` keep 16-byte granularity and
their low four bits read as zero.

``irq`` is a flop that holds the OR of the pending and enabled causes,
gated by ``rst_n``. It follows a cause or enable bit one clock later and is
low from the start of a reset. Because the flop is low whenever ``rst_n``
rises, the gate cannot pulse.

2. Validation
=============

The loader reads the descriptor at the head of the order FIFO from the RAM
and decodes it into a job register. ``hd_ctrl_check`` then evaluates the rules
of the encoder specification. Rules are evaluated in the order of the steps
below, but the reason that is kept is always the lowest failing code, which
is the first broken rule of the specification's table.

1. Field rules in one clock: component count, precision, levels, code-block
   size, guard bits, the range part of GEOMETRY, MCT, precinct sizes,
   progression and TP_SPLIT, layer count.
2. Five sequential products: ``tile_row * tiles_x`` first, because the
   status entry of a refusal carries the tile index, then the tile start in
   x and y and the tile grid span in x and y.
3. Tile bounds, grid consistency, ``Isot`` and TILE_SIZE.
4. Band walk, one band a clock through a three-stage pipeline: band bounds,
   block grid, block count, Mb, P_max and the STEP rule.
5. Tag-tree nodes, one band at a time, when the block count is within
   BLOCKS_MAX.
6. Layer budgets, one layer a clock.
7. BLOCKS, NODES, PLANES, ROI_SHIFT, SIZ_CHANGE and NO_MAIN, and the entry
   sizes of the slot layout.
8. Two products for the pass-table offset and the slot size, then SLOT_SIZE.

A step is skipped once the kept reason is at or below the last rule that the
step can break, so no step reads a field that an earlier rule has refused
and no refused field can stall validation. The points at which validation
ends early are listed below.

.. list-table::
   :header-rows: 1

   * - Kept reason
     - Validation ends after
   * - COMPONENTS to GEOMETRY, from the field rules
     - The index product
   * - GEOMETRY, from the grid rule
     - The grid rule
   * - TILE_SIZE, MCT or PRECINCT
     - TILE_SIZE, before any band is walked
   * - BLOCKS to SLOT_SIZE, found in step 7
     - Step 7, without the area products

A descriptor that breaks a rule up to PRECINCT is therefore refused at most
100 clocks after its validation starts. The layer budgets are skipped when
the kept reason is LAYERS or lower. The band walk is also bounded on its
own. It walks no resolution above LEVELS_LIMIT and no component after
component 3, whatever the level and component counts hold.

Reference-grid values are held in 32 bits. Tile starts, tile ends and grid
spans are formed in 48 bits, and band edges and cell counts use 33-bit sums,
so no value wraps anywhere on the 32-bit grid. Block grids saturate at 8,191
cells a side, the block sum at 16,383 and the node sum at 65,535, which are
all above the limits they are checked against.

A band whose offset exceeds the tile origin is clamped to a first coordinate
of zero. The shared ``band_box`` function wraps in that case, so the check
uses its own band bounds.

The node count of a band uses the fact that its precincts have at most three
widths along each axis (first, interior and last). For each of the nine width
pairs one tree is summed level by level and multiplied by the number of
precincts of that shape.

A refused descriptor writes its status entry as soon as the status queue has
room and takes no tile slot. Its ``TILE`` field holds
``tile_row * tiles_x + tile_col`` truncated to 16 bits.

The choices below are made where the specification is silent.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``Isot`` above 65,534
     - Refused with GEOMETRY
   * - Progression code 5 to 7
     - Refused with TILE_PARTS
   * - ``WORK_BASE + 3 * SLOT_SIZE`` above 2^32, or ``SLOT_SIZE`` zero
     - Refused with SLOT_SIZE
   * - Main header for SIZ_CHANGE and NO_MAIN
     - Taken from a first tile when it is handed to the front stage, and
       dropped when a last tile is handed over
   * - xcb_max and ycb_max of the slot layout
     - Largest descriptor exponents of the tile's components

3. Sequencing
=============

Tiles take the three slots in turn. A validated job is given the next slot
when that slot is free and the front offer register is empty. The job is
then copied into the offer register, and ``job_ingest``, ``job_dwt``,
``job_quant`` and ``job_sched`` are offered the same job, token and layout
from it. Each unit completes its own handshake. The token carries the
descriptor slot, the tile slot and a four-bit tile count.

The loader's job register is released in the clock in which the slot is
given, not when the last front unit takes the job. The next descriptor is
therefore loaded (130 clocks) and validated while the front units are
still taking or running the current tile, and its verdict waits in the
checker. Validation takes about 300 clocks plus 15 a band, and up to about
15,000 clocks for the largest node counts. It adds nothing to the tile
period as long as the front stage spends longer on a tile than the load and
validation of the next descriptor. A short tile followed by a descriptor
with many bands can still wait for that verdict. The cost is a second copy
of the decoded job in flops. A refusal is written as soon as its verdict is
ready, also while an offer is open.

The slot layout is computed once per tile. ``base`` is
``WORK_BASE + slot * SLOT_SIZE``, and ``code_base`` and ``table_base`` are
absolute addresses, ``base + K * C`` and ``base + K * (C + A)``.

The rate and packet stages share a second job register, which the loader
refills from the RAM before each offer (about 130 clocks). A back load
goes ahead of a front load that has not started. ``job_rate`` is offered
after ``done_coding`` of the tile and ``done_rate`` of the previous one.
``job_t2`` and ``job_cs`` are offered together after ``done_rate`` when the
previous packet tile has completed. ``done_packet`` writes the status
entry, frees the slot and the descriptor. It is held off while the status
queue is full. Flags of ``done_coding`` and ``done_rate`` are kept per slot
and ORed into the entry.

4. Abort
========

The abort behaviour at the ports and the status entries are specified in
the interface datasheet, section 8. The sequencer implements them with the
states listed below.

.. list-table::
   :header-rows: 1

   * - State
     - ``flush``
     - Action
   * - RUN
     - low
     - Normal operation
   * - DRAIN
     - high
     - Offers are withdrawn, completions are discarded, validation and
       loads are cancelled. Held for at least eight clocks and until all
       four ``axi_idle`` bits are high.
   * - REPORT
     - high
     - One status entry for every taken slot, oldest first, waiting for
       room in the status queue. Every descriptor of those tiles is freed.
       After the last slot the ports are checked again, and the state
       returns to DRAIN if any ``axi_idle`` bit is low.
   * - HALT
     - low
     - ``STATE.HALTED`` is set and the HALTED cause is raised on entry.
       ``RESUME`` returns to RUN, ``FLUSH`` also empties the queue.

The cause is latched in the clock in which the abort starts, with its slot
and, for a ``done_packet`` result, its byte count and flags. The slot of an
AXI error is taken from the pointers below.

.. list-table::
   :header-rows: 1

   * - Source
     - Slot
   * - Port A read ID 0
     - ``ingest_slot``, set by the ``job_ingest`` handshake
   * - Port A read ID 1, port B write ID 0 to 15
     - ``rate_slot``, the next slot to be offered to ``hd_rate``
   * - Port A write
     - ``front_oldest``, the oldest taken slot without ``done_front``
   * - Port B read ID 0
     - ``rate_current``, set by the ``job_rate`` handshake
   * - Port B read ID 1, port B write ID 16
     - ``packet_current``, set by the ``job_cs`` handshake

A validated descriptor that has no slot yet stays in the queue and is
validated again after ``RESUME``.

5. AXI Arbiters
===============

``hd_axi_rd_arb`` and ``hd_axi_wr_arb`` take an array of client interfaces
(``hd_axi_rd_if.arb`` and ``hd_axi_wr_if.arb``), which Verilator 5.052
accepts. Grants are round robin per burst from the client after the last
winner, and a client at its outstanding limit is skipped. The read arbiter
grants in the clock of the request and registers AR, so one burst can be
granted every clock. Read data is routed by ``RID`` and ``RREADY`` follows
the addressed client.

The write arbiter drives every client's ``AWREADY`` from a register. In
each clock one client holds the offer, which is the next client after the
last winner that requested in the clock before and was below its limit, or
the last winner again when no other client was waiting. The offered client
is granted in any clock in which its ``AWVALID`` is high and no flush runs.
A client that holds ``AWVALID`` high is therefore granted every clock while
no other client waits, and a client that is not offered when it raises
``AWVALID`` is granted one clock later at the earliest. An offer is made
only with room in both queues and below the client's outstanding limit for
the burst it may take, so a granted address is never refused.

Granted addresses wait in a queue of three entries, whose head drives the
AW channel of the port. Three entries let an offer be made every clock
while the port takes an address a clock, because an offer counts the entry
that its grant may fill. The client and length of up to four granted bursts
wait in a second queue, and their W beats are sent in grant order through a
skid register. ``WLAST`` is generated from the beat count. ``BREADY`` is
high outside reset. A write response is registered, mapped back to its
client by ``BID`` through the ``ID_MAP`` parameter and given to the client
one clock after ``BVALID`` on the port, and the client's outstanding count
falls in that clock. ``hd_axi_pkg::port_b_write_id_map`` gives lane *n* ID
*n* and the last client ID 16. No input of the port reaches an output to a
client without a register between them.

While ``flush`` is high no burst is granted to the port. The units keep an
address they already offer until it is taken, and keep the beats of every
write burst whose address was taken. The arbiter therefore accepts every
address offered during a flush without passing it on, and answers it
itself: a read gets its beats with zero data and ``OKAY``, and a write has
its beats taken and gets an ``OKAY`` response. These answers follow the
client's real responses, because the units count responses in order.
Granted write bursts are sent with the beats of their client. Read data and
write responses reach their clients as usual, and ``RREADY`` is held high.
``idle`` is high when no address is pending or offered, no W beat is
queued, no burst is outstanding and no answer is owed. ``err_valid``
pulses one clock after every ``SLVERR`` or ``DECERR`` beat or response,
with its ID.

Because ``hd_ctrl`` ends a flush only after a clock with every ``idle``
high, no unit can still offer an address when the flush ends. In
particular the block fetch of ``hd_cbsched`` cannot finish a stale block
after a flush. The bound checkers assert this (``a_no_offer_after_flush``
in both arbiter checkers and ``a_flush_until_idle`` in ``hd_ctrl_chk``).

6. Verification
===============

The bound checkers are ``hd_ctrl_chk`` and ``hd_axi_rd_chk`` with
``hd_axi_wr_chk``. They cover the APB phases, PSLVERR with PREADY, ``irq``
one clock after the enabled causes, the 130-clock submit, queue and status
counts, held job offers, flush until idle, AXI VALID stability, burst
legality, outstanding limits, responses that match an outstanding burst, the
RREADY rule, no grant during a flush and no address offered when a flush
ends. ``hd_axi_wr_chk`` also asserts that at most one client holds the
offer, that an offer is made only below the client's limit, that a grant
goes only to the offered client with ``AWVALID`` high, that both queues have
room for every granted address, and that a response reaches at most one
client, which has a burst outstanding. The flush rules are written twice, as
concurrent properties and as single clocked expressions for the proof flow.
No proof has been run on them.

The tests are listed below.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``ctrl_regs``
     - Access in the first clock after reset, reset values, unmapped and
       read-only writes, strobes, STAT_POP on empty, interrupt causes,
       counters
   * - ``ctrl_full``
     - Eight queued descriptors, ninth submit refused, WORK_BASE refused,
       SPACE cause
   * - ``ctrl_refuse``
     - One descriptor for each refusal reason except NODES
   * - ``ctrl_refuse_bound``
     - One descriptor for each field rule, five to seven components and
       descriptors that break several rules, each refused with the lowest
       reason within 230 clocks of the end of its ``SUBMIT`` for rules up
       to PRECINCT and 20,000 otherwise, then a legal tile
   * - ``ctrl_irq``
     - ``irq`` one clock after the status write that sets DONE, after an
       ``IRQ_STATUS`` clear and after ``IRQ_ENABLE`` writes, and low during
       reset
   * - ``ctrl_far_grid``
     - Tiles far out on the reference grid: a precinct at 0x4000, the last
       code block of the grid, a tile column ending at 2^32 - 1, and tiles
       of 2^31 whose start plus size passes 2^32
   * - ``ctrl_far_flow_s15``, ``ctrl_far_validate_s16``
     - The random flow with images anywhere on the 32-bit grid, at its top
       and just below multiples of 2^16
   * - ``ctrl_nodes``, ``ctrl_nodes_edge``
     - 4,000 blocks with 8,800 tag-tree nodes, and exactly BLOCKS_MAX blocks
       with too many nodes, both refused with NODES
   * - ``ctrl_flow_*``, ``ctrl_validate_*``
     - Random images and tiles, random refusals, stub stages with random
       delays and readiness, slot order, job payload and layout against the
       model, status entries
   * - ``ctrl_status_full_s11``
     - Slow status reader, so completions wait for room
   * - ``ctrl_pop_race_s12``
     - STAT_POP in the clock in which an entry enters the empty status queue
   * - ``ctrl_read_race_s13``
     - STAT_INFO read whose setup clock meets an entry entering the empty
       status queue
   * - ``ctrl_overlap_s14``
     - The second descriptor is validated while the first offer is held
       open, and is offered in the clock after it closes
   * - ``ctrl_abort_*``
     - Abort by command, port A read error, coefficient overflow and output
       overflow in mid-traffic, then RESUME or FLUSH
   * - ``ctrl_reset_s8``
     - Reset in mid-traffic and an access in the first clock after it
   * - ``axi_arb_rand_*``, ``axi_arb_err_s3``, ``axi_arb_flush_*``
     - Random clients, random slave latency, responses out of order across
       IDs, error responses, and flushes in mid-traffic with clients that
       keep their offered addresses, answered by the arbiter
   * - ``axi_arb_streak_s7``, ``axi_arb_streak_flush_s8``
     - Write clients that keep ``AWVALID`` high with the next address after
       a handshake (``+streak``), the second with errors and a flush
   * - ``axi_arb_rate_s9``, ``axi_arb_rate_s10``
     - An always-ready slave and write clients that keep ``AWVALID`` and
       ``WVALID`` high (``+full_rate``), with one-beat bursts in the first
       (``+max_len=1``). Each write port must carry at least 0.9 beats a
       clock from its first beat to its last

The expected outcome of every descriptor comes from a validation model in
the testbench written from the encoder specification. Register offsets and
descriptor fields are taken from ``sw/hd_regs.h`` through DPI-C.

The results of the last runs are listed below. Each was run with ``make
test T=<folder or test>``.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``axi_arb``, ten tests, on commit 5136c0c
     - All pass. The flush tests answered 2 to 3 offered bursts on port A
       and 7 to 8 on port B inside the arbiters. Both rate tests carried
       one write beat a clock on both ports (600 and 3,000 beats of
       one-beat bursts in ``axi_arb_rate_s9``, 2,624 and 12,623 beats in
       ``axi_arb_rate_s10``).
   * - ``ctrl``, 24 tests
     - All pass. Field refusals up to PRECINCT were written 134 to 150
       clocks after the end of their ``SUBMIT`` in ``ctrl_refuse_bound``.
       Three reads met an arriving entry in ``ctrl_read_race_s13``. In
       ``ctrl_overlap_s14`` the second verdict was ready 684 clocks after
       the first offer opened, while it was held.
   * - Top-level ``regs``, ``refuse``, ``queue_full``, ``status_full``,
       ``abort_s1``, ``error_response_s1``, ``reset_first_cycle``,
       ``reset_mid_s1`` and every ``err_*`` test
     - All pass but ``err_refuse_all``, which fails with "refuse 0x01: IRQ
       high after the clear". It samples ``irq`` at the access edge of the
       clearing ``IRQ_STATUS`` write, and ``irq`` falls one clock later, as
       the interface datasheet, section 10, requires. The smoke tests were
       not run.

The eight mutants of ``hd_ctrl`` in the mutant table were run with
``scripts/mutants.py run --only`` on this revision. Six are killed, M31 is
waived and M38 keeps its equivalence waiver. Synthesis has not been run on
these blocks since the flush rules changed.
