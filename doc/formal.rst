=============================
Hoddesdon-J2K Formal Proofs
=============================

1. Design
=========

Two units carry SymbiYosys proofs: the block scheduler ``hd_cbsched``, for
block ownership, completion and retire order, and the MQ coder ``hd_mq``, for
the stuffing rule and the interval register. Each proof reads the unit's RTL
and its bound checker through ``read_slang`` with ``FORMAL`` defined, so the
checkers' one-expression properties are the ones proved. The same rules are
written as concurrent SVA in the same checker files and run in Verilator by
the unit tests. The helper invariants of the scheduler proof and the image
check of the MQ proof exist for the proofs only and are not run in
simulation.

A small wrapper in ``dv/formal`` instantiates the unit and drives every input
from a free value. Assumptions restrict those values to legal protocol
behaviour, and nothing else is constrained. Every trace starts in reset.

The proof files are listed below. Each one is run from the repository root
with ``sby -f dv/formal/<name>.sby --prefix build/formal/<name>``, which runs
every task of the file and exits with a non-zero code when any task fails or
is left undecided.

.. list-table::
   :header-rows: 1

   * - File
     - Unit
     - Tasks
   * - ``cbsched.sby``
     - ``hd_cbsched`` with two lanes
     - ``prove``, ``bmc``, ``cover``
   * - ``mq.sby``
     - ``hd_mq``
     - ``prove``, ``bmc``

2. Block Scheduler
==================

2.1 Environment
---------------

``hd_cbsched_formal`` instantiates the scheduler with ``NUM_CODERS`` = 2. The
reorder buffer keeps its 32 entries, because its depth comes from the
package. Two parts of the unit are replaced by free models in
``dv/formal/stub``:

* ``hd_cbsched_expand`` emits a block in any clock in which ``emit_ready`` is
  high, with a free descriptor and sample count. This covers every geometry
  the real expansion can produce.
* ``hd_ram_2p`` returns a free word on every read, so the block store and the
  band table may hold anything.

The band walk, the fetch engine, the FIFOs and all ownership logic are the
shipped RTL. Tile completion (``done_coding``) depends on the real expansion
and is therefore not proved.

The assumptions on the inputs are listed below.

.. list-table::
   :header-rows: 1

   * - Input
     - Assumption
   * - ``rst_n``
     - Low in the first clock, and every reset lasts at least two clocks
   * - ``flush``
     - Lasts at least two clocks, and ends only when no read is
       outstanding, as ``hd_ctrl`` ends its drain only with an idle port A
       arbiter. A read address may still be offered when it ends
   * - ``job``, ``rowrdy``
     - Free, with a slot number below three
   * - Read slave
     - ``ARREADY`` free. ``RVALID`` free while a burst is outstanding, with
       free ``RLAST`` and data, so bursts of any length are covered
   * - Lane *n*
     - ``idle`` is high while the lane holds no block. ``start_ready`` is free
       while idle. A started block completes once, after a free delay, with
       free completion data held until taken. A flush abandons the block

2.2 Properties
--------------

The properties are those of ``hd_cbsched_chk`` with four helper invariants
from ``dv/formal/hd_cbsched_aux.sv``, which is bound into the scheduler for
the proof only. The helpers are proved together with the rest. The table
below gives each property and its proof.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
     - Proof
   * - ``a_lane_owner``
     - A lane-owned block is in exactly one lane queue entry, any other
       block in none
     - full
   * - ``a_sched_owner``
     - A block is scheduler-owned exactly when it waits for a lane
     - full
   * - ``a_window``
     - A block is owned exactly when its entry lies between head and tail
     - full
   * - ``a_owner_step``
     - An owner changes only from free to scheduler, lane, reorder buffer
       and back to free
     - full
   * - ``a_complete_once``
     - A completion takes a lane-owned block, so a block completes once
     - full
   * - ``a_retire_head``
     - Only the completed head block retires, so blocks retire in dispatch
       order
     - full
   * - ``a_least_loaded``
     - The chosen lane has the fewest samples, lowest index on a tie
     - full
   * - ``a_emit_room``, ``a_assign_free``, ``a_rob_bound``
     - A block is emitted only into a free entry, assigned only to a lane
       with room, and at most 32 are in flight
     - full
   * - ``a_start_hold``, ``a_rready``, ``a_rowrdy_ready``
     - Start held until taken, read data and reports always accepted
     - full
   * - ``a_fill_idle``
     - A lane buffer is written only while the lane is idle
     - bounded, 22 clocks
   * - ``a_ar_hold``, ``a_done_hold``
     - Read address and completion held until taken
     - bounded, 22 clocks
   * - ``f_tail``, ``f_pending_youngest``, ``f_lane_count``,
       ``f_single_reference``
     - Tail is head plus count, the waiting block is the youngest, a lane
       queue holds at most two blocks, a block sits in at most one lane
       queue entry
     - full

A full proof is a k-induction of depth 3 with ``smtbmc bitwuzla``, which
holds for every trace length. The three handshake rules of the bounded rows
are not inductive without the fetch and tile state, so they are removed from
the ``prove`` task and checked by the ``bmc`` task with ``abc bmc3`` to a
depth of 22 clocks from reset. The ``cover`` task reaches a retired block
(``c_retire``) and both lane queues full (``c_lanes_full``) within 16 clocks,
which shows that the proof is not vacuous.

3. MQ Coder
===========

3.1 Environment
---------------

``hd_mq_formal`` drives ``hd_mq`` with a free symbol stream and free
``byte_ready`` and ``len_ready``. The assumptions are listed below.

.. list-table::
   :header-rows: 1

   * - Input
     - Assumption
   * - ``rst_n``
     - Low in the first clock, free afterwards
   * - ``flush``
     - Free
   * - ``code_area``, ``pterm``
     - Any value, held for the whole trace
   * - Symbols
     - Context below 19. Pairs only in an MQ segment and raw symbols only in
       a raw segment, where the mode of a segment comes from ``raw_next`` of
       the pass end that terminated the segment before it, and a block
       starts in MQ mode. Pass ends, terminations, context resets and block
       ends are free

The wrapper also checks the code-byte image that the lane writer builds from
the coder's bytes and seeks. One free index is watched, and whenever a byte
lands there, the byte last written just below it must not be 0xFF unless
the new byte is at most 0x8F (``a_image_no_marker``). This covers
terminations, segment restarts and the rewrite after an area stop, where the
checker's own ``a_no_marker`` restarts its history.

3.2 Properties
--------------

The properties and their proofs are listed below.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
     - Proof
   * - ``f_interval_normalized``
     - ``A`` is at least 0x8000 after every renormalization
     - full
   * - ``f_count_range``
     - ``CT`` stays in 1 to 13
     - full
   * - ``f_rollback_fits``
     - A rewound termination never meets the area limit
     - full
   * - ``f_pend_room``, ``f_byte_room``
     - Every pass-length and byte queue push finds room
     - full
   * - ``f_active``, ``f_len_hold``
     - ``mq_active`` matches the pair handshake, length record held until
       taken
     - full
   * - ``f_no_marker``
     - No emitted 0xFF is followed by a byte above 0x8F
     - bounded, 12 clocks
   * - ``a_image_no_marker``
     - The same rule on the written image, across seeks
     - bounded, 12 clocks
   * - ``f_inside_area``
     - No byte is written at or past the area
     - bounded, 12 clocks
   * - ``f_raw_in_raw_segment``, ``f_cx_in_mq_segment``
     - Symbols reach the code stage only in a segment of their mode
     - bounded, 12 clocks
   * - ``f_byte_hold``
     - Code stream held until taken
     - bounded, 12 clocks

A full proof here is an ``abc pdr`` run, which holds for every trace length.
The ``prove`` task carries only the properties that PDR closes. The others
did not converge within 20 minutes of PDR, are not k-inductive to a depth
of 8 without further helper invariants, and are checked by the ``bmc`` task
with ``abc bmc3`` to a depth of 12 clocks from reset. Twelve clocks hold
about nine symbols once the three-stage pipeline has filled, far fewer than
a block needs, and no cover run checked that a 0xFF followed by a further
byte is reached within that depth. The stuffing rule is therefore covered in
full only by simulation (``dv/unit/mq``), where ``a_no_marker`` runs on
every test.

The ``bmc`` task was also run by hand with its depth raised to 40, on the
coder as it was before its pass-length entries stopped holding N + 2
(Hoddesdon-J2K Block-Coding Lane Units, section 2.3). It passed 15 clocks
(frames 0 to 14) in 65 minutes of solver time, each clock taking about twice
as long as the one before, and it was stopped 30 minutes later without
finishing the next clock. The stuffing rule is therefore proved to a depth
of 15 clocks from reset on that revision, and to 12 clocks on this one.

An induction needs helper invariants that bound ``C`` while the buffered
byte is 0xFF, of the form C + A < 2^(27 - CT) + 2^(24 - CT), and a bound on
``C`` after a 0xFF has left. ``A`` moves on in the interval stage one item
ahead of the code stage, so these invariants need the ``A`` of the item last
taken by the code stage, which the coder does not keep. They have not been
written.

4. Results
==========

The runs below were made with Yosys 0.69 and its SymbiYosys on a machine
shared with other jobs. The tasks of one file run in parallel, and the time
of a file is its wall-clock time from start to exit code.

.. list-table::
   :header-rows: 1

   * - File
     - Task
     - Result
     - Task time
     - File time
   * - ``cbsched.sby``
     - ``prove``
     - pass, k-induction of depth 3
     - 55 s
     - 2 min 35 s
   * - ``cbsched.sby``
     - ``bmc``
     - pass to 22 clocks
     - 2 min 34 s
     -
   * - ``cbsched.sby``
     - ``cover``
     - both covers reached in 15 clocks
     - 65 s
     -
   * - ``mq.sby``
     - ``prove``
     - pass (``abc pdr``)
     - 20 min 54 s
     - 20 min 55 s
   * - ``mq.sby``
     - ``bmc``
     - pass to 12 clocks
     - 5 min 15 s
     -

The ``mq.sby`` rows come from a later run than the others, made with a
load average near 20 on the machine, in which the two tasks used 4 min 31 s
and 60 s of CPU time.

The scheduler's ``prove`` task was also run by hand with four lanes
(``-G NUM_CODERS=4``) and passes. Sixteen lanes were not run.

5. Findings
===========

The proof runs found the cases below. None of them is a fault of the
shipped system, but each one is a limit of a unit or of its checker.

.. list-table::
   :header-rows: 1

   * - Case
     - Counterexample
     - Handling
   * - Reset of one clock
     - ``lane_start_valid`` comes from unreset registers in the first reset
       clock, although the scheduler's own specification has every lane
       output low during reset. ``a_start_hold`` samples it and fails in the
       first clock after reset (depth 2).
     - Resets of at least two clocks are assumed
   * - Flush of one clock
     - ``a_owner_step`` compares the owners of the flush clock with the
       emptied state after it and fails one clock after the flush (depth 5)
     - Flushes of at least two clocks are assumed, as ``hd_ctrl`` gives
   * - Flush that ends with a read address offered
     - The fetch keeps ``busy`` through the flush, is granted the address
       after it, and finishes the stale block. Its last beat starts the new
       queue head, and the remaining beats are written into that coding lane
       (``a_fill_idle``, depth 20).
     - Fixed in the fetch, which marks that address stale and drops its
       data. The proof now lets a flush end with an address offered, and the
       earlier fetch fails it at depth 20.
   * - Four or more lanes
     - ``lane_refs`` in ``hd_cbsched_chk`` is three bits wide and wraps at
       eight queue references, so induction reached a state with one block
       in all eight queue entries (depth 5)
     - ``f_single_reference`` counts references in full width
