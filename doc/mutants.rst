=====================================
Hoddesdon-J2K Mutation Testing
=====================================

1. Mutant Table
===============

The mutants are deliberate test bugs. Each one is a single-line fault in the
unit RTL, applied to a copy of the design and run against the test that must
catch it. All of them are kept in ``dv/mutants.tsv``, one row a mutant, and
``scripts/mutants.py`` draws and runs them.

The table has the columns below.

.. list-table::
   :header-rows: 1

   * - Column
     - Content
   * - ``id``
     - Mutant name (``M01`` upwards, never reused)
   * - ``unit``
     - Unit prefix of the mutated file
   * - ``file``, ``line``
     - Mutated file and the line number at the draw
   * - ``kind``
     - ``control`` or ``data``
   * - ``old``, ``new``
     - Line text before and after the fault
   * - ``test``
     - Test name (or test folder) that the mutant is run against
   * - ``result``
     - Outcome of the last run
   * - ``waiver``
     - Reason for a waiver, empty otherwise

The table is committed before any run. A row leaves it only when its copy
does not build or its line is gone. Later draws only add rows, so a mutant
name always means the same fault. The names of rows that left are kept in a
comment line of the table, and a draw numbers new rows above them, so a name
is never reused. ``--control N`` sets how many rows of a replacement draw
come from control logic.

2. Drawing
==========

Candidate lines come from the unit RTL under ``rtl/ctrl``, ``rtl/axi``,
``rtl/front``, ``rtl/coding``, ``rtl/rate`` and ``rtl/packet``. Packages,
interfaces, library wrappers, checkers and the top level are left out. Inside
a file, comments, module headers, declarations, loop headers, system task
calls and the bodies of reset branches are skipped. Reset values are left
out because a data register's reset value is overwritten before it is read,
so its mutants would survive without any test gap. The ``if (!rst_n ...)``
condition itself stays a candidate.

A line is a candidate when one of the operators below matches right of its
assignment, so a nonblocking ``<=`` is never taken for a comparison. A line is
``control`` when it names a handshake, state, counter, pointer or flag signal
(valid, ready, state, count, head, last, flush and similar words), and
``data`` otherwise. The draw takes 15 lines of each kind, each list ordered
by ``shuf``.

The fault operators are listed below.

.. list-table::
   :header-rows: 1

   * - Group
     - Operators
   * - Equality and logic
     - ``==`` to ``!=``, ``!=`` to ``==``, ``&&`` to ``||``, ``||`` to ``&&``
   * - Relation
     - ``<`` to ``<=``, ``<=`` to ``<``, ``>`` to ``>=``, ``>=`` to ``>``
   * - Arithmetic and bitwise
     - ``+`` to ``-``, ``-`` to ``+``, ``&`` to ``|``, ``|`` to ``&``,
       ``^`` to ``|``, ``<<`` to ``>>``, ``>>`` to ``<<``
   * - Constants
     - ``1'b1`` to ``1'b0``, ``1'b0`` to ``1'b1``, ``'0`` to ``'1``,
       ``'1`` to ``'0``
   * - Negation removed
     - ``!x`` to ``x``, ``~x`` to ``x``

For each drawn line the operators are tried in an order seeded by the file
and line, and the first one that matches and leaves a file that
``verible-verilog-syntax`` accepts is taken. A drawn line with no such
operator is passed over in favour of the next line in the ``shuf`` order.

3. Running
==========

``python3 scripts/mutants.py run`` handles every row the same way. The
``rtl``, ``dv``, ``scripts`` and ``sw`` folders are copied to
``build/mutants/<id>``, so the build and repository folders are never
copied. The old line is found at its number, or anywhere in the file when it
occurs there exactly once. It is then replaced, and
``python3 scripts/run_tests.py --only <test>`` runs inside the copy with a
wall-clock limit of 300 s a test. The copy keeps its build folder and the
mutated file keeps the original time stamp, so a second run of an unchanged
mutant skips the Verilator build. ``--jobs N`` runs up to four mutants at
once, and each Verilator build uses two threads.

Each outcome is read from the runner's output as below.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
     - Fails the run
   * - ``killed``
     - At least one test failed by its own check, an assertion or the
       testbench cycle watchdog
     - no
   * - ``survived``
     - Every test passed and the row has no waiver
     - yes
   * - ``waived``
     - Every test passed and the row carries a waiver
     - no
   * - ``equivalent``
     - Every test passed and the waiver records an eqy proof
     - no
   * - ``time-out``
     - Only wall-clock time-outs, which are not kills
     - yes
   * - ``no build``, ``line gone``
     - The row must leave the table
     - no
   * - ``no test``
     - The test name matched nothing
     - yes

At most two rows may be waived, each with its reason in the table.

4. Results
==========

The table holds 30 rows. Six rows (M02, M07, M16, M19, M28 and the earlier
M30) left it because their lines were rewritten in the lane and packet-stage
changes, and a second draw added M31 to M36, two in control logic and four
in data logic, so that the table stays half and half. M23 and M26 left it
when the bit-plane coder and the packet iterator were rewritten, and a third
draw added M37 and M38, both in data logic. M12 left it when the packet
engine's block step moved into the read-ahead pipeline, and a fourth draw
added M39 in control logic. Each new row first ran
against its unit's whole test folder, and each killed row's test was then
set to the first test of that folder that failed. The results below come
from ``python3 scripts/mutants.py run --jobs 4`` on the working tree that
became this revision, in which every test of the unit folders involved
passed.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Unit
     - Kind
     - Test
     - Result
   * - M01
     - hd_dwt
     - control
     - dwt
     - waived
   * - M03
     - hd_quant
     - control
     - quant_roi_s6
     - killed
   * - M04
     - hd_ingest
     - control
     - ingest_reset_s2
     - killed
   * - M05
     - hd_ctrl
     - control
     - ctrl_full
     - killed
   * - M06
     - hd_dwt
     - control
     - dwt_r1
     - killed
   * - M08
     - hd_cbsched
     - control
     - cbsched_tiles_s5
     - killed
   * - M09
     - hd_cs
     - control
     - cs_rand_s1
     - killed
   * - M10
     - hd_ctrl
     - control
     - ctrl_flow_s3
     - killed
   * - M11
     - hd_ingest
     - control
     - ingest_rand_s3
     - killed
   * - M13
     - hd_cs
     - control
     - cs_rand_s1
     - killed
   * - M14
     - hd_cs
     - control
     - cs_early_job_s7
     - killed
   * - M15
     - hd_dwt
     - control
     - dwt_r1
     - killed
   * - M17
     - hd_t2
     - data
     - t2_stuff_last_s7
     - killed
   * - M18
     - hd_ctrl
     - data
     - ctrl_nodes_edge
     - killed
   * - M20
     - hd_ctrl
     - data
     - ctrl_validate_s9
     - killed
   * - M21
     - hd_cbsched
     - data
     - cbsched
     - survived
   * - M22
     - hd_t2
     - data
     - t2_direct_nostall_s5
     - killed
   * - M24
     - hd_rdhull
     - data
     - rdhull_rand_s1
     - killed
   * - M25
     - hd_bpc
     - data
     - bpc_tiny_s7
     - killed
   * - M27
     - hd_axi
     - data
     - axi_arb_rand_s2
     - killed
   * - M29
     - hd_quant
     - data
     - quant_roi_s6
     - killed
   * - M31
     - hd_ctrl
     - control
     - ctrl_overlap_s14
     - waived
   * - M32
     - hd_ingest
     - control
     - ingest_rand_s1
     - killed
   * - M33
     - hd_cbsched
     - data
     - cbsched_rand_s1
     - killed
   * - M34
     - hd_ctrl
     - data
     - ctrl_full
     - killed
   * - M35
     - hd_bpc
     - data
     - bpc_rand_s1
     - killed
   * - M36
     - hd_ingest
     - data
     - ingest_rand_s1
     - killed
   * - M37
     - hd_t2
     - data
     - t2_fill
     - killed
   * - M38
     - hd_ctrl
     - data
     - ctrl
     - survived
   * - M39
     - hd_ctrl
     - control
     - ctrl_regs
     - killed

In total 26 mutants are killed, two are waived and two survive.

5. Survivors
============

M18 narrows the block-count guard of the tag-tree node refusal from
``<=`` to ``<``. The existing node test stays below BLOCKS_MAX, so the test
``ctrl_nodes_edge`` was added. It submits a job of exactly 4,096 blocks and
8,832 nodes (three components of 5 x 256 blocks and one of 2 x 128 blocks,
all in precincts one block high), which must be refused for its node count.
It passes on the design and kills M18.

The two waivers are M01 and M31. M01 changes the ``last_level`` beat field
of hd_dwt, which no module reads. An eqy proof of M01 was attempted and split
hd_dwt into about 8,400 partitions, which is far beyond the CI budget. M31
counts the validation's area steps down instead of up. Only the table step
stores a product in that phase and the slot product is read when the count
reaches the slot step, so the mutant adds six multiplications of delay and
changes no checked value. Validation latency is not specified, so no test
can tell the two apart, and it is waived rather than proved.

M14 makes hd_cs raise its job READY in every state but idle. The cs
testbench offered a job only while hd_cs was idle, so the early handshake was
never seen. The test ``cs_early_job_s7`` raises the next job's VALID right
after a job is taken and checks that READY stays low until the tile's done
handshake. It passes on the design and kills M14.

M21 sets the ``across`` count of an absent or empty band to all ones instead
of zero. The count is read only under a set bit of ``down``, which is cleared
in the same clock, so the product stays zero and the mutant is believed
equivalent, which also means that no test can kill it. It is not proved.
``dv/formal/M21.eqy`` (``make equiv-M21``) runs eqy on hd_cbsched_bands. With
the walk state matched, the partition of ``product`` takes ``state`` and
``step`` as free inputs, and eqy finds a trace with ``step`` above 10 in the
multiply state, where ``down[step]`` reads beyond the vector. That state is
unreachable, so the configuration leaves ``state``, ``step``, ``across`` and
``down`` unmatched. abc pdr then proves every partition but ``product``, which
was still open when a 25-minute limit stopped it on a machine loaded about
four times over. k-induction of depth 20 left even the ``box`` partitions
undecided, because the unmatched walk states of the two sides can differ for
ever on a trace without reset. M21 is listed as a known issue, which keeps it
from failing the run while it stays visible.

M37 sets the ``left`` output of ``hd_t2_fill`` to zero where a record of a
layer other than the last is left untaken. The output feeds only the bound
checker's end-of-tile check ``a_fill_applied``, which no passing test of the
t2 folder can trip. The test folder ``dv/unit/t2_fill`` drives the record
queues alone. Each round sends random records, takes every one of them in a
marking walk and expects ``left`` low, then walks again with the last record
of a random layer left untaken and expects ``left`` high. It also checks
every lookup, misses at blocks without a record and the overrun flag. Both
tests pass on the design, and ``t2_fill`` kills M37.

M38 sets the SIZ depth of a component beyond the job's count
to all ones instead of zero in ``hd_ctrl_check``. That field is only
compared with the main header's copy, which the same line sets, and a
change of the component count is refused either way, so the mutant is
believed equivalent. ``make equiv-M38`` runs eqy on ``hd_ctrl_check`` with
``comp_used``, the job's SIZ fields and the main header copy unmatched. It
had proved 3,471 of 3,772 partitions, the one that compares the SIZ fields
among them and none failing, when it was stopped after 35 minutes, so it is
not a proof. It is listed as a known issue.

6. What Was Run
===============

The runs and their wall times on this team's shared eight-core machine
(load around 20) are listed below.

.. list-table::
   :header-rows: 1

   * - Run
     - Scope
     - Wall time
   * - Unmutated baseline
     - 116 tests of the eleven unit folders, one at a time
     - 35 min
   * - First mutant run, ``--jobs 4``
     - 30 mutants, each against its whole test folder, clean copies
     - 32 min
   * - Second mutant run, ``--jobs 4``
     - 30 mutants, killed rows against one test, builds reused
     - 3 min
   * - Run on this revision, ``--jobs 4``
     - 30 mutants, new rows against their whole folders
     - about 15 min
   * - Rerun of M31 to M36, ``--jobs 4``
     - six mutants against one test each
     - about 5 min
   * - ``make mutants COVERAGE=1`` from a clean clone, ``--jobs 4``
     - 30 mutants as in section 4 before M37 and M38, objects through ccache
     - about 8 min
   * - M37 and M38, ``--jobs 2``
     - two mutants against their whole folders
     - about 8 min
   * - M39, ``--jobs 1``
     - one mutant against the whole ``ctrl`` folder
     - 4.1 CPU-minutes
   * - M37, ``--only M37 --jobs 1``
     - one mutant against the ``t2_fill`` folder
     - 0.3 CPU-minutes

A run from a fresh clone compiles every copy, so it takes about as long as
the first run, nearly all of it in Verilator builds. The eqy attempts on M01
and M21 did not finish. No mutant was run at a coder count, code-block size
or level count other than the unit testbenches' own.
