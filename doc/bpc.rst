=======================================
Hoddesdon-J2K Bit-Plane Coder (hd_bpc)
=======================================

1. Design
=========

``hd_bpc`` codes one code block at a time for its lane and sends the
context-decision pairs to ``hd_mq`` in the serial order of T.800 Annex D. The
significance, refinement and cleanup passes of a plane run together in three
pass engines (``hd_bpc_pass``). Each engine scans one stripe column of four
samples a clock and writes the symbols of that column into its own queue. The
queues are drained in the serial order, so the stream is the one a serial
coder produces. The coder is built from the modules below. The first two
sit beside the engines in ``hd_bpc``, and the others make up one engine.

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``hd_bpc_summary``
     - Level merge of the block scan and the stripe summary words
   * - ``hd_bpc_arbiter``
     - Bank read and summary read arbiters, drained pass first
   * - ``hd_bpc_pass``
     - Pass sequencing, window slot bookkeeping, gating and the distortion
       report
   * - ``hd_bpc_reads``
     - Lag rule of the window reads, slot choice and row read requests
   * - ``hd_bpc_window``
     - Sample window, rows as they land, and the columns with something to
       code
   * - ``hd_bpc_visit``
     - Visited-flag writes of the significance pass
   * - ``hd_bpc_skip``
     - Summary fetch, group skip vectors and the search for the next group
   * - ``hd_bpc_column``
     - Contexts and symbols of one stripe column
   * - ``hd_bpc_emit``
     - Symbol emission, pass end symbols and the distortion sum

A coefficient word holds a sign, the ROI flag and an unshifted magnitude. The
coded magnitude of a sample is the stored magnitude, shifted left by the ROI
shift s for an ROI sample. Whether a sample was significant before plane p,
whether it was refined before, and its bit in plane p are all functions of
this coded magnitude. The engines therefore derive them from the coefficient
as they read it, and the only coding state kept in memory is the visited flag
of the current plane, written by the significance pass. The visited flags sit
in the coefficient banks next to the coefficients they belong to.

The block is coded in the following steps.

1. The lane fills the coefficient banks while ``idle`` is high.
2. After ``start_valid`` the summary scan reads every stripe group once, one
   group a clock, and records for each group of four columns of a stripe the
   largest and the smallest significant-bit count of its samples. The counts
   are registered once before they are stored, so the scan ends three clocks
   after its last read. The largest count of the block gives the zero
   bit-planes, which are reported with one ``zero_planes_valid`` pulse at
   least a clock before the first symbol.
3. The cleanup engine codes the top plane alone. Every later plane starts all
   three engines.
4. After the last pass end the coder sends ``SYM_BLOCK_END`` and returns to
   idle, and the next block may be filled at once.

2. Ports
========

The ports of ``hd_bpc`` are listed below. Widths come from ``hd_pkg``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``flush``
     - in
     - Abandons the block, with the same effect on control state as reset
   * - ``idle``
     - out
     - No block is coded and the coefficient banks may be filled
   * - ``fill_valid``, ``fill_addr``, ``fill_data``
     - in
     - One beat of four coefficient words of the block area, lowest word
       in bits 31:0. Padding words beyond the block width are stored and
       never read.
   * - ``start_valid``, ``start_ready``, ``blk``
     - in, out, in
     - Block start after the fill. ``start_ready`` is high while the coder
       is idle.
   * - ``sym``
     - out
     - ``hd_sym_if`` source to ``hd_mq``
   * - ``dist_valid``, ``dist_ready``, ``dist_data``
     - out, in, out
     - One distortion report a pass, in pass order
   * - ``zero_planes_valid``, ``zero_planes``
     - out
     - One pulse a block, before its first symbol

The distortion port is named ``dist_data`` because ``dist`` is a
SystemVerilog keyword.

The parameters are listed below.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``CB_MAX_LOG2``
     - 6
     - Largest code-block side is 2^CB_MAX_LOG2, tested at 4 and 6
   * - ``QUEUE_DEPTH``
     - 8
     - Entries of each pass queue, tested at 1 and 8

3. Memories
===========

The memories of one coder are listed below for the default build.

.. list-table::
   :header-rows: 1

   * - Memory
     - Organization
     - Wrapper
   * - Coefficient banks
     - 4 banks of 256 words of 138 bits (four coefficients of a row, their
       four visited flags and a plane tag)
     - ``hd_ram_1p``
   * - Row memories
     - 2 memories of 256 words of 38 bits, one for the last and one for the
       first row of every stripe (four samples as sign, ROI flag and
       magnitude bit count, four visited flags and a plane tag)
     - ``hd_ram_1p``
   * - Stripe summary
     - 256 words of 48 bits, of which 64 are used (largest and smallest
       count of four groups of a stripe), one 256 x 48 macro
     - ``hd_ram_1p``

A fill beat ``a`` is stored in bank ``(a[5:4] + a[3:2] - a[1:0]) mod 4`` at
word ``a >> 2``. The row stride (1 to 16 beats) is not known during the fill,
so the bank cannot follow the row. For every stride this sum places the four
rows of a stripe in four different banks. Beat bits 6 to 9 do not enter the
sum.

A pass reads six rows for a group: the stripe, the row above and the row
below. The row above is the last row of the stripe before and the row below
the first row of the stripe after, and both come from the row memories, at
the word of that stripe and group. A neighbour in those rows is seen only
through its significance, its plane bit while it is not significant, its sign
and its visited flag. The bit count of the magnitude (zero to 30) gives the
first two for every plane and ROI shift as the magnitude does, so a row
memory word holds a sample in seven bits. The plane bit of a sample already
significant reads as zero there, and no view uses it. The summary scan writes
every row memory word, with the tag unused, as it reads the stripe. A window
therefore reads one word from each bank and one from each row memory, all in
one clock.

The visited flags of a word carry the number of the plane that wrote them. A
reader takes a flag only when the tag matches its own plane, so groups that
the significance pass skipped read as unvisited without being written. The
pass writes the flags of a group once, with the last column it codes in the
group, as whole words of four flags and the tag under the bit mask that keeps
the coefficients. The flags of the first and the last row go to the row
memories as well. A row of the group without a visited sample is not written,
because its old tag reads as unvisited. A fill beat, and the scan in the row
memories, writes the whole word with an unused tag, so the flags of a new
block need no clearing, after a block, a reset or a ``flush`` alike.

A visited-flag write takes its banks and row memories for one clock, and no
read of those is granted in that clock. The four rows of a group always go to
four different banks. A read that waits sees the written flags, which are never
older than the gating rules below require.

The banks return coefficient words, and each of the 16 words is decoded once
into the sample fields that the engines use (significance before the plane,
the bit of the plane, refinement, sign and the distortion index) for the
plane last started. One right shift of the magnitude, by the plane for a
background sample and by the plane less the ROI shift for an ROI sample,
places the plane bit at bit 5 with the five bits below it. The low six bits
are the distortion index, and significance before the plane and refinement
are ORs of the bits above. An ROI sample in a plane below the ROI shift has
no plane bit and counts as significant and refined when its magnitude is not
zero, except that in the plane just below the shift it is refined only when
its magnitude is above one. Every engine that reads is in that
plane, because a plane starts only after the passes of the plane before have
made their last reads (section 5). The checker asserts both rules. The
stripe summary is written only during the scan and read only while the block
is coded, so one port serves both. Each word holds four groups of a stripe,
and the scan writes a word after every fourth group and after the last group
of a stripe. An engine fetches the words of the next stripe one a clock,
as many as the block has groups (one to four), while it codes the current
stripe. The 64 words of the default build are declared at the depth of the
256-word macro, because one 256 x 48 macro (70,850 square microns) is
smaller than the three 64 x 64 macros (151,467) of a 192-bit word or the
same bits in flops.

Each pass engine reads whole groups (four columns, six rows) and keeps three
decoded groups in its window: the group before the current one, the current
one and the next one. A bank serves one row request a clock. The bank arbiter
serves first the engine whose queue the MQ coder drains, because only that
pass can leave the MQ coder without a symbol, and then the others in pass
order. The summary port follows the same order. A bank conflict costs an
engine a clock and never changes what it reads.

An engine that loads a new window requests each of the six rows for the first
of its three slots that waits for that row, in the order centre, left and
right, and a row of a later slot waits while an earlier slot reads its bank.
The centre group is read first and the slots' reads overlap in the banks.
Reads not yet issued are dropped when the engine leaves the window.

4. Pass Engines
===============

An engine sees each neighbour as significant or not by where the neighbour
lies relative to its own scan. A neighbour already scanned by the pass is
early, and one it has yet to scan is late. The rows above the stripe, the
column to the left and the rows above in the current column are early. The
rows below, the column to the right and the stripe below are late, except
that the row above the stripe is early in every column. The views are listed
below, where S is significance before the plane, B is the bit of the plane
and V is the visited flag.

.. list-table::
   :header-rows: 1

   * - Pass
     - Early neighbour
     - Late neighbour
     - Coded sample
   * - Significance
     - S or (V and B)
     - S
     - not S, with a significant neighbour
   * - Refinement
     - S or (V and B)
     - S or (V and B)
     - S
   * - Cleanup
     - S or B
     - S or (V and B)
     - not S and not V

Within a column the significance pass chains its rows, so the visited flag and
new significance of a row reach the row below in the same clock. The cleanup
pass needs no chain, because every row above it in the column is already in
its final state for the plane. The stripe below is seen as insignificant in
vertically causal mode.

Run mode applies to a cleanup column of four rows whose samples are all coded
by the cleanup pass and have no significant neighbour. The column then gives
the run symbol, and on a one the two uniform symbols of its position, the sign
of that sample and the remaining rows in normal cleanup coding.

5. Lag and Dependency Distances
===============================

A pass at stripe s and column c reads rows 4s - 1 to 4s + 4 and columns c - 1
to c + 1. The distances below follow from which state each pass reads.

* The significance pass of plane p reads only the coefficients and its own
  visited flags of plane p. The state that the cleanup pass of plane p + 1
  leaves behind is the significance before plane p, which is derived from the
  coefficient. A plane starts when the refinement and cleanup passes of the
  plane before have both scanned their last column, so the visited flags of
  the old plane are no longer read when the new plane writes its own. The
  refinement pass is included because it can still read groups of the last
  stripe that the cleanup pass skips, and the banks decode for one plane.
* The refinement pass at (s, c) needs the final visited flags of the stripe
  below up to column c + 1, that is the significance pass past (s + 1, c + 1).
  This is the lag of one stripe plus two columns.
* The cleanup pass needs the same visited flags. It never reads the results
  of the refinement pass, and no pass stores significance, so the cleanup pass
  cannot change what the refinement pass sees. It is still held behind the
  refinement pass, so no pass overtakes the pass before it.
* The significance pass reads its own flags of the row above. For blocks a
  group wide these are the flags it has just written.

Because engines read whole groups, the lag is enforced on group reads. The
gating rules are listed below, where ``end(g)`` is min(4g + 4, width) and a
position is reached when every column before it has been written.

.. list-table::
   :header-rows: 1

   * - Reader
     - May read group g of stripe s when
   * - Significance
     - its own writes have reached (s - 1, end(g))
   * - Refinement
     - the significance pass has reached (s + 1, end(g)) or finished the plane
   * - Cleanup
     - as the refinement pass, and the refinement pass has reached (s, end(g))
       or finished the plane

A preload of group 0 of stripe s + 1 is a read of that group and waits for
the rule of stripe s + 1, not of the stripe being coded. At minimum lag the
refinement pass at stripe 1, column 63 would otherwise read rows 7 to 12
while the significance pass is still at stripe 3, column 1, and see a
diagonal neighbour in row 12 that becomes significant in this plane as
insignificant. The waiting preload is dropped at the stripe change, so the
lag grows only where the preload would break it. The significance pass
gates its own preload on its writes of the last row of the stripe, so it
gains nothing on blocks one group wide.

The position of the significance pass is published one clock after the column
is coded. The flags of a group reach the banks in the clock after the last
column that the pass codes in the group, and the position passes the end of
the group no earlier than that column, so the position that allows a read of
the group is published with the write. A read issued after that clock returns
the written flags. A column is
coded only after the groups holding its neighbours were read, so the
refinement and cleanup passes code column c of stripe s only when the
significance pass has passed column c + 1 of stripe s + 1. The checker
``hd_bpc_pass_chk`` asserts this for every coded column. Because whole groups
are read, the passes usually run up to six columns further behind, and the
lag is a minimum. The top plane has no significance pass, so
its cleanup pass is not gated.

6. Queues and Pause Rule
========================

Each engine writes at most one symbol a clock into its queue of
``QUEUE_DEPTH`` entries. The drain takes the cleanup queue of the top plane
first, then for each later plane the significance, refinement and cleanup
queues in turn, moving on at each ``SYM_PASS_END``. After the last pass end it
sends ``SYM_BLOCK_END``. A block without a one bit sends ``SYM_BLOCK_END``
alone.

A full queue stops only its own engine, which keeps its position and window
and resumes when the queue has room. The engines behind it stop as well once
they reach their gating distance. The significance pass depends on no other
pass within its plane and its queue is drained first, so it always runs to the
end of the plane. The refinement pass can then finish, because its queue is
drained next, and the cleanup pass after it. The lane cannot deadlock.

A symbol that an engine pushes into the drained queue while that queue is
empty goes to the MQ coder in the same clock, and enters the queue only if the
MQ coder does not take it.

The distortion reports follow the same order. An engine holds its report
until the port takes it, and takes its next plane only afterwards.

7. Skipping
===========

Each engine skips groups with nothing to code for it, found in one clock from
per-stripe group vectors. The vectors are built from the stripe summary when
an engine enters a stripe, and the summary of the next stripe is fetched
while the current one is scanned. The rules are listed below, where ANY is a
group holding a sample significant before the plane, ALL is a group whose
samples are all significant, and NEW marks groups in which the significance
pass made a sample significant in this plane.

.. list-table::
   :header-rows: 1

   * - Pass
     - Group g of stripe s is visited when
   * - Significance
     - not ALL(s, g), and ANY or NEW holds for one of groups g - 1 to g + 1
       of stripes s - 1 to s + 1
   * - Refinement
     - ANY(s, g)
   * - Cleanup
     - not ALL(s, g)

Inside a visited group an engine codes only the columns that hold a sample
for it: one not yet significant for the significance pass, one significant
for the refinement pass, and one neither significant nor visited for the
cleanup pass. The next such column is found while the current one is coded, so
a column without one costs nothing. The first such column of a group is
found from its stripe rows in the clock in which they land, whether they land
in the centre after a load or in the right slot as the window steps onto it.

The next group is taken in the clock in which the engine codes the last
column it needs in its group, or finds that the group needs none. When that
group is the next one in order, the window steps on by one group. When it is
further on, the window is loaded anew, except that the centre comes from the
right slot when that slot holds the group. A group whose fourth column is not
coded, and after which the next group is not visited, reads the next visited
group into its right slot for this purpose. The right slot moves to the
centre whatever its reads have reached. Its rows in flight land in the new
centre in the same clock, and its reads granted in that clock or not yet
issued go on as reads of the centre. Left-slot reads not yet landed are
dropped at a step, because they belong to the group left behind. When no
later group of the stripe is visited, the engine enters the next stripe. A
significance-pass column that makes a sample significant changes the groups
to visit, so after it the choice takes a search clock.

While an engine codes the last group of a stripe, the right slot of its
window holds no neighbour, and the engine loads the first group of the next
stripe into it (the preload), from the clock in which it steps into that
group. When the last column has been coded and the
next stripe's group vector shows that its first group is visited, the
preloaded group becomes the current one in the same clock and the engine
codes its first column in the next clock. A preload that has not finished,
or a first group that is not visited, leaves the stripe change to the
ordinary search and load, which costs about three clocks. The preload obeys
the gating rules of the stripe it reads (section 5).

For a 64 x 64 block whose only non-zero sample is one bright pixel, the
cleanup pass visits every column, and the other passes cost a few clocks a
stripe. A plane then takes at most (stripes) x (width + 8) + 64 clocks, which
the testbench checks.

8. Style Flags
==============

The code-block style flags act as listed below. Predictable termination
changes only the MQ coder.

.. list-table::
   :header-rows: 1

   * - Flag
     - Effect in hd_bpc
   * - Bypass
     - Significance and refinement passes of planes p with p + 4 < (coded
       planes) send ``SYM_RAW``, with the sign sent as it is. The cleanup
       pass of plane (coded planes) - 4 and every later refinement and
       cleanup pass end a segment.
   * - Reset
     - ``reset`` is set on every pass end
   * - Terminate-all
     - ``term`` is set on every pass end
   * - Vertically causal
     - The stripe below counts as insignificant
   * - Predictable termination
     - None
   * - Segmentation symbols
     - The cleanup pass sends 1, 0, 1, 0 in the uniform context before its
       pass end

The last pass of a block always ends a segment. ``raw_next`` is set on a pass
end when the next pass is raw.

9. Distortion Report
====================

Each pass reports its index, kind, scale q and sum S_p as the encoder
specification defines them. The table index bits come with the decoded
sample. An engine adds the table values of a column one clock after coding
it, which keeps the look-up off the context path. The refinement table holds
negative entries, so S_p is a signed two's-complement value.

10. Verification
================

The testbench in ``dv/unit/bpc`` takes its expected values from the lane
entry of the reference model (Hoddesdon-J2K Verification Plan, section 1.2).
It compares the whole symbol stream, every distortion report and the zero
bit-planes of random blocks. Blocks are 1
to 64 samples on each side, with 4 x 4 to 64 x 64 areas, every band, Mb from
1 to 30, ROI shifts, all style flag combinations, random fill gaps and random
``sym`` and ``dist_ready`` backpressure. Three builds run in the same bench:
the default one, one with ``QUEUE_DEPTH`` of 1, and one with ``CB_MAX_LOG2``
of 4. Blocks are also abandoned by ``flush`` or reset in mid-block, and the
next fill starts in the first clock after. The test ``bpc_lag_u2`` codes one 64 x 64 block of two planes built for
the minimum lag at a stripe change. In the last plane the refinement pass
ends stripe 1 at column 63 and wants the first group of stripe 2 while the
significance pass is held in the first group of stripe 3, because the
testbench holds ``sym`` low from the clock in which the significance pass
enters stripe 3. Row 12, column 2 becomes significant there and is the only
significant neighbour of row 11, column 1, whose refinement context must be
15. The test fails unless the refinement preload was seen waiting for the
lag, and with the wait removed from the RTL it stops on the lag assertion of
the refinement pass. The checkers bound into the design
assert the stream handshakes, the zero bit-plane order, the lag of every
coded column and of every window read, the preload included, that no bank is read in a clock in which it is written, that
every engine that reads is in the plane last started, and that the stripe
summary is never read and written in one clock.

The measured figures are listed below. They come from the tests
``bpc_dense_s10``, ``bpc_bright_s9`` and ``bpc_width_s12`` of ``make test
T=bpc``, with ``sym`` always ready. The width test codes two dense 12-bit
blocks 64 rows high for each width and prints symbols a clock by width. It
checks the symbol stream only, because no throughput figure for narrow
blocks is specified.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Result
   * - Dense 12-bit noise, 64 x 64, three blocks
     - 0.969 symbols a clock
   * - One bright pixel, 64 x 64, 12 planes
     - 1,169 to 1,193 clocks a plane, bound 1,216

The width test gives the figures below, for blocks 64 rows high.

.. list-table::
   :header-rows: 1

   * - Block width
     - Symbols a clock
   * - 4
     - 0.877
   * - 8
     - 0.931
   * - 16
     - 0.956
   * - 32
     - 0.965
   * - 64
     - 0.969

With the eight banks of 128 words of the revision before, the same tests gave
0.960 symbols a clock, 1,162 to 1,186 clocks a plane and 0.869, 0.923, 0.941,
0.956 and 0.961 by width. Most of the lost clocks fall while the significance
queue is drained in the low planes, where the significance pass visits one
group in four or five and codes one or two samples in each, so the time to
enter a group counts more than the rate within it.

Gate-level simulation has not been run. Area and timing are given in
section 11.

11. Area and Timing
===================

The coder was synthesized inside one lane by ``make synth U=lane`` while
that target still kept the hierarchy, so that each sub-unit was counted on
its own. The target now flattens each unit (Hoddesdon-J2K Implementation,
section 3.1), and the figures below predate that change. Cell counts are standard cells including flops, with the SRAM
macros left out. The eight-bank coder of the revision before and the coder
of this revision give the figures below, each from one run.

.. list-table::
   :header-rows: 1

   * - Sub-unit
     - Cells before
     - Cells now
     - Flops now
   * - Pass engines, three, with their skip, emit and column modules
     - 34,090
     - 31,732
     - 4,108
   * - Stripe summary
     - 3 (one macro)
     - 3 (one macro)
     - 0
   * - Symbol queues, three
     - 1,101
     - 1,101
     - 294
   * - Coefficient banks
     - 24 (24 macros)
     - 12 (12 macros)
     - 0
   * - Row memories
     - none
     - 12 (4 macros)
     - 0
   * - Bank decode, arbiter, summary scan and drain
     - 17,705
     - 13,112
     - 277
   * - ``hd_bpc``
     - 52,923
     - 45,972
     - 4,679

Four banks halve the sample decoders at the banks and the bank choice of
every window row and of the summary scan. The row memories add eight short
decoders, two read ports to the arbiter and the scan's writes of the first
and last rows. The engines take the rows above and below from the row
memories without a bank choice, and gain the per-row slot choice, the
group-wise visited-flag word, the column search on landing rows and the
hand-over of the right slot at a step.

The macros of the coder are listed below with their areas from the PDK's
LEF files.

.. list-table::
   :header-rows: 1

   * - Memory
     - Before
     - Now
   * - Coefficient banks
     - 8 x (128 x 138), 24 macros of 256 x 48, 1,700,400 square microns
     - 4 x (256 x 138), 12 macros of 256 x 48, 850,200 square microns
   * - Row memories
     - none
     - 2 x (256 x 38), each one 256 x 8 and one 256 x 32 macro, 134,070
       square microns
   * - Stripe summary
     - 256 x 48 (64 words used), one macro, 70,850 square microns
     - unchanged
   * - ``hd_bpc``
     - 25 macros, 1,771,250 square microns
     - 17 macros, 1,055,120 square microns

The eight banks of 128 words filled half of each macro, because the PDK has
no bit-masked macro of 128 words. The four banks of 256 words fill theirs.
An earlier trial of four banks with the address hash of the eight-bank layout
needed three clocks for a quarter of the windows and coded the single bright
pixel at 1,334 clocks a plane. With the bank sum of section 3 alone a window
took two clocks. The row memories serve the rows above and below, so every
window is read in one clock and the bright pixel takes 1,169 to 1,193 clocks
a plane against its bound of 1,216.

The worst setup path runs from a coefficient bank through the summary scan
into its count register (``save_max``), through 21 gates, with 3.13 ns of
slack at 64 MHz and the slow corner before placement. Hold fails by 0.96 ns
before placement, as before, on paths that the clock tree and hold repair
of the layout must fix.

The budget of 60,000 cells is set for the whole lane, of which this coder
takes 45,972 cells. The parts that remain largest are listed in
Hoddesdon-J2K Block-Coding Lane Units, section 8.
