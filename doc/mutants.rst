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
     - Every test passed and the waiver records a proof by
       ``make equiv-<id>``, which ``make mutants`` runs first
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

The table holds 31 rows, 15 in control logic and 16 in data logic. The first
draw took 30 lines. Every later draw replaced rows whose lines had been
rewritten by a design change, and one row came back. The changes are listed
below.

.. list-table::
   :header-rows: 1

   * - Change
     - Rows that left
     - Cause
     - Rows added
   * - Second draw
     - M02, M07, M16, M19, M28, M30
     - Lines rewritten by the lane and packet-stage changes
     - M31 to M36, two in control and four in data logic
   * - Third draw
     - M23, M26
     - Bit-plane coder and packet iterator rewritten
     - M37 and M38, both in data logic
   * - Fourth draw
     - M12
     - Packet engine's block step moved into the read-ahead pipeline
     - M39 in control logic
   * - Fifth draw
     - M17
     - Line rewritten by the packet geometry pipeline
     - M40 in data logic
   * - Return
     - none
     - M30's job is still in the design (section 5)
     - M30 with its first fault

Every row that left had been killed on its last run, except M30, which was
waived as equivalent when it left. Apart from M30, whose fault was carried
over to the line that now does its job, no fault has been rewritten and no
line has been drawn twice. Where edits above a line moved
it, the row keeps its text and its line number was updated. Each new row
first ran against its unit's whole test folder, and a killed row's test was
then set to the first test of that folder that failed.

The results below come from ``make mutants JOBS=2`` on this revision, which
runs the two proofs and then every row.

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
     - equivalent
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
   * - M30
     - hd_t2
     - data
     - t2_chain_s1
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
     - equivalent
   * - M39
     - hd_ctrl
     - control
     - ctrl_regs
     - killed
   * - M40
     - hd_mq
     - data
     - mq
     - killed

In total 27 mutants are killed, two are proved equivalent and two are waived.
No row survives.

5. Survivors, Proofs and Waivers
================================

M30 came back in this revision. It was drawn on the packet engine's
``ST_BAND_END`` state, where ``it_band <= '0;`` cleared the band index after
the last band of a walk, and its fault set the index to all ones. It was
waived as equivalent, because the walk start cleared the index again, and it
left the table when the band walk moved into ``hd_t2_walk``. The text of the
old line is gone. Its job, returning the band index to the first band when a
walk ends so that the next walk of the same packet starts there, is done by
``cur <= first_band[1:0];`` in the ``PH_TERM`` branch of ``hd_t2_walk``. The
set-up counter's ``su_band <= '0;`` was not taken, because it clears the
counter at the start of a precinct's set-up and not at the end of a walk.
The fault was carried over as the same change of the cleared value to all
ones, ``cur <= '1;``, and the row keeps its name and its kind (data). The
new walk has no second clear before the code and body walks, so the fault is
no longer masked. It ran against the whole t2 folder, where 70 of the 71
tests failed, and its test is now ``t2_chain_s1`` (packet 0, byte 6 reads
0x80 where the model expects 0xa0), which passes on the design. Note that
the text of the mutated line occurs twice in ``hd_t2_walk``, so the run
finds M30 by its line number alone, and a move of that line reports ``line
gone`` until the number is updated.

M21 and M38 are proved equivalent with SymbiYosys. ``scripts/mutants.py
copy`` places the unchanged rtl folder under ``gold`` and the mutated one
under ``gate``, and the gate's mutated module gets the suffix ``_gate``. A
miter in ``dv/formal`` (``hd_cbsched_bands_equiv.sv`` and
``hd_ctrl_check_equiv.sv``) drives both copies from the same inputs and
asserts that every output is equal. It also asserts that every register of
the two copies is equal, except the one that the mutant writes, and a
relation for that register. Together these assertions are inductive, and
smtbmc with bitwuzla proves all of them by k-induction of depth 2. The start
states and relations are listed below.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Start state of both copies
     - Relation for the mutated register
   * - M21
     - One and the same state, any state
     - The two ``across`` counts are equal, or ``down`` is zero
   * - M38
     - One and the same state with the check idle and ``main_valid`` low, as
       a reset leaves it, and any value in every other register
     - While ``main_valid`` is high, the grid, count and used depths of
       ``main_siz`` are equal and the unused depths are zero in gold and all
       ones in gate

In both proofs a bit select past a vector or a table read past its end reads
as zero on both sides. Without this the solver chose each X value on each
side alone, which gave unequal outputs that no netlist can show. Each miter
was also run on a scratch copy with a fault that does change the unit, so
that the assumptions are known not to exclude every trace. hd_cbsched_bands
with the absent band's ``down`` set to all ones fails ``a_walk`` at step 1,
and hd_ctrl_check with the fault of M34 fails ``a_code_offset``.

``make equiv`` runs both proofs in about 10 s, and ``make mutants`` runs
them first, so CI confirms both rows on every run. The earlier eqy
configurations were removed. eqy proves each partition alone and gives the
unmatched registers of the two sides independent start values, and both
units hold registers without reset (``across``, ``down`` and ``product`` in
hd_cbsched_bands, ``main_siz`` in hd_ctrl_check), so a partition can differ
from its first clock. The M21 run had left ``product`` open after 25
minutes, and the M38 run was stopped at 3,471 of 3,772 partitions. Flattened
yosys miters with every flop starting at zero, proved with abc scorr and
pdr, were also tried. They were stopped after four to eight minutes, with
``reason`` of M38 and the single assertion of M21 still open.

The two waivers are M01 and M31. M01 changes the ``last_level`` beat field
of hd_dwt, which no module reads. An eqy proof of M01 split hd_dwt into
about 8,400 partitions, far beyond the CI budget. In this revision the
flattened unit was also given to yosys ``equiv_make``, ``equiv_struct``,
``equiv_simple`` and ``equiv_induct``, with each RAM wrapper cut out so that
its read data is an input shared by both sides and its address, data and
enables are compared outputs. The run gave no result within its 25-minute
limit, so M01 stays waived. M31
counts the validation's area steps down instead of up. Only the table step
stores a product in that phase and the slot product is read when the count
reaches the slot step, so the mutant adds six multiplications of delay and
changes no checked value. Validation latency is not specified, so no test
can tell the two apart, and it is waived rather than proved.

M14, M18 and M37 survived earlier runs and are killed by tests added for
them. M14 makes hd_cs raise its job READY in every state but idle. The cs
testbench offered a job only while hd_cs was idle, so the early handshake was
never seen. The test ``cs_early_job_s7`` raises the next job's VALID right
after a job is taken and checks that READY stays low until the tile's done
handshake. M18 narrows the block-count guard of the tag-tree node refusal
from ``<=`` to ``<``. The existing node test stays below BLOCKS_MAX, so the
test ``ctrl_nodes_edge`` submits a job of exactly 4,096 blocks and 8,832
nodes (three components of 5 x 256 blocks and one of 2 x 128 blocks, all in
precincts one block high), which must be refused for its node count. M37
sets the ``left`` output of ``hd_t2_fill`` to zero where a record of a layer
other than the last is left untaken. The output feeds only the bound
checker's end-of-tile check ``a_fill_applied``, which no passing test of the
t2 folder can trip. The test folder ``dv/unit/t2_fill`` drives the record
queues alone. Each round sends random records, takes every one of them in a
marking walk and expects ``left`` low, then walks again with the last record
of a random layer left untaken and expects ``left`` high. It also checks
every lookup, misses at blocks without a record and the overrun flag. Each
of these tests passes on the design.

6. What Was Run
===============

The runs and their wall times on this team's shared eight-core machine are
listed below. The first nine rows ran on earlier revisions with a load
around 20, and the last five on this revision with a load around 15.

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
   * - Run after the second draw, ``--jobs 4``
     - 30 mutants, new rows against their whole folders
     - about 15 min
   * - Rerun of M31 to M36, ``--jobs 4``
     - six mutants against one test each
     - about 5 min
   * - ``make mutants COVERAGE=1`` from a clean clone, ``--jobs 4``
     - 30 mutants before M37 and M38, objects through ccache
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
   * - M30, ``--only M30 --jobs 1``
     - one mutant against the whole ``t2`` folder, killed
     - 2.6 CPU-minutes
   * - M30, ``--only M30 --jobs 1``
     - one mutant against ``t2_chain_s1``, killed
     - 2.1 CPU-minutes
   * - ``t2_chain_s1`` on the unchanged design
     - one test, passed
     - 21 s
   * - ``make equiv``
     - proofs of M21 and M38, both PASS
     - 10 s
   * - ``make mutants JOBS=2``
     - both proofs and all 31 rows as in section 4
     - about 23 min, 24.5 CPU-minutes in the copies

A run from a fresh clone compiles every copy, so it takes about as long as
the first run, nearly all of it in Verilator builds. No mutant was run at a
coder count, code-block size or level count other than the unit testbenches'
own.
