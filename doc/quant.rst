==========================
Hoddesdon-J2K Quantizer
==========================

1. Design
=========

``hd_quant`` takes the subband coefficients of a tile from ``hd_dwt``,
quantizes them, and writes them as 32-bit sign-magnitude words to the
coefficient area of the tile slot. It accepts up to two coefficients a clock.
Every code block occupies one entry of the coefficient area, and every row
segment of a block (the part of one band row that falls in one block) is
written as one AXI burst. When the write responses of every row of a block
row have returned, the block row is reported to ``hd_cbsched``.

The band table of a component is built by ``hd_quant_bands`` into one of
two banks, which are used in turn. The table of the next component is built
while the current one streams, and the table of the next tile's first
component while the last component of the current tile streams, so the band
setup is hidden whenever a component streams for longer than its setup takes.
Up to two tiles are in the unit, one streaming or draining its writes and one
being set up or starting to stream. ``done_front`` of a tile is reported
after its last block-row report.

2. Ports
========

The ports of ``hd_quant`` are listed below.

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
     - Drops every tile in the unit (section 7)
   * - ``job``
     - ``hd_job_if.unit``
     - Tile job, taken while the unit is idle
   * - ``coef``
     - ``hd_coef_if.dst``
     - Coefficient beats from ``hd_dwt``
   * - ``axi``
     - ``hd_axi_wr_if.client``
     - Port A write client, ID 0
   * - ``rowrdy``
     - ``hd_rowrdy_if.src``
     - Block-row readiness to ``hd_cbsched``
   * - ``done``
     - ``hd_done_if.unit``
     - ``done_front`` to ``hd_ctrl``

The parameter is listed below.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``SEG_BUFFERS``
     - 16
     - Row segments held in the staging buffer, at most 32

3. Quantization
===============

Each band has a reciprocal r and a shift s in the band table. A coefficient y
becomes the magnitude m = (\|y\| * r) >> s. For a reversible band r is 1 and
s is 0, so m = \|y\|. For an irreversible band r = floor(2^36 / (2048 +
mu_b)), 26 bits, and s = 38 + B - eps_b, as the encoder specification gives
for words with 13 fraction bits (``RECIP_NUMERATOR`` and
``QUANT_SHIFT_BASE`` in ``hd_quant_pkg``). The reciprocal is found by a
restoring divider in the band setup, one quotient bit a clock.

The stored word holds the sign in bit 31, the ROI flag in bit 30 and m in
bits 29 to 0. A zero magnitude is stored with sign 0. A magnitude of 2^Mb or
more sets the tile result to ``COEF_OVERFLOW``. The word is still written,
with the magnitude 2^Mb - 1, and the tile runs to its end. Lanes can code the
tile's blocks before the abort, and a wider magnitude would make a lane code
more planes than the block's pass table and code-byte area hold.

The ROI flag is set when the coefficient lies in any enabled rectangle mapped
to the band, for a component with a nonzero ROI shift. The rectangles are
mapped in the band setup, so the flag costs four comparisons a coefficient.
The mapped edges are formed in 34-bit signed arithmetic before they are
clamped to the band, because the tile origin plus a rectangle offset can
pass 2^32 and a lower edge less the margin can fall below zero. Band edges
are formed with a 33-bit rounding sum for the same reason.

4. Pipeline
===========

A beat enters through a two-entry skid register, so ``coef.ready`` does not
depend on a stall inside the unit. It then passes through four stages, which
are listed below.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - A
     - Band table read, split of a two-coefficient beat that crosses a
       row-segment boundary
   * - B
     - Block column and row, block index, word address, absolute value, ROI
       test
   * - M
     - Product with the reciprocal, as two 32 x 13 products
   * - C
     - Sum and shift, overflow test and saturation, staging write, segment
       close

A beat whose two coefficients fall in different row segments is split into
two one-word operations, so it takes two clocks. ``hd_dwt`` never sends such
a beat when the code blocks are at least four wide, but precinct clipping can
make blocks one or two samples wide, and the split keeps those correct.

The block index of a band row is kept per band and advanced by the band's
block count across at the end of every block row, so no multiplier is needed
per coefficient. A segment of a block row k starts at word
``(row in block) * 2^xcb'`` of entry k, at ``layout.base + k *
layout.coef_stride``. The coefficient stride must be a power of two, as the
slot layout of the specification makes it.

5. Band Setup and Tiles
=======================

A job is taken when every component of the previous job has been set up and
the unit holds fewer than two tiles. The setup of a component starts when a
bank is free and takes 18 clocks a band, plus 37 for an irreversible band
(288 clocks for a reversible component of 16 bands, 880 for an irreversible
one). A bank is held from the start of its setup until the last beat of its
component has left stage B, the last stage that reads it. Stage A takes beats
only from the bank of the component in turn, so the first beat of a
component waits only while its own setup runs.

Every operation carries its bank and its tile, so the two tiles may be in the
pipeline together. The tile gives the coefficient area's base and stride for
the address, and the slot and sequence number that go with each report. The
index of a tile's first block restarts at zero with each tile and runs on
over its components.

6. Write Bursts and Readiness
=============================

A row segment is written into a staging buffer of 16 beats, allocated when
its first word arrives. Each band has at most one open segment. When the last
word of the segment has been staged, the segment is queued for writing, so
the address is raised only when the whole burst's data is buffered. A segment
that crosses a 4 KB boundary is written as two bursts. The first and last
beats carry partial strobes where the segment does not fill them. At most
16 bursts are outstanding.

The last burst of a block row carries the readiness report, which is issued
one clock after its write response. Write responses return in issue order,
so every earlier burst of that block row has its response by then, and the
reports come out in the order in which the block rows complete. The report
of the tile's last block row carries ``tile_end``. ``rowrdy.ready`` is
expected to be high whenever a report is offered, which the bound checker
asserts. The unit holds room for one report for every outstanding burst, so
no report is lost if it is not.

``done_front`` is offered one clock after the tile's last report, which is
issued after the response of the tile's last burst. Writes of the next tile
may still be outstanding then. Its result is ``AXI_A_WRITE`` after an error
response to one of the tile's bursts, else ``COEF_OVERFLOW`` after an
overflow in the tile, else ``OK``. Completions leave in the order the jobs
were taken.

7. Reset and Flush
==================

While ``rst_n`` is low, ``job.ready``, ``coef.ready``, every AXI valid and
ready output, ``rowrdy.valid`` and ``done.valid`` are low. A flush drops both
tiles in the unit and every row segment not yet announced on the address
channel. An address already offered stays up until it is taken, and every
announced burst still gets its data, so the port is never left in the middle
of a burst. ``hd_ctrl`` must hold ``flush`` until the port has no outstanding
write. No job is taken during a flush.

8. Verification
===============

The unit test in ``dv/unit/quant`` offers the next job as soon as the
previous one is taken, so tiles overlap in the unit. It drives random tiles
through a specification model of the band geometry, block numbering, slot
layout, quantizer and ROI mapping. Band rows interleave at random, with at most two
open rows where a test asks for it, and the coefficient stream and the AXI
slave stall at random. The slave returns write responses after 4 to 60
clocks. The test checks every word written, that no word is written twice or
outside a block, burst alignment, length and the 4 KB rule, strobes, that the
data of a burst never pauses, the order of the reports against the order in
which the write responses complete the block rows, that each report arrives
within four clocks of its last response, the slot and sequence number of
each report, ``tile_end``, that ``done_front`` follows the tile's last report,
the outstanding limit, and the result code.
Reset and flush are applied in the middle of traffic, and the next tile is
offered in the first clock after they end.

The tests in ``tests.list`` were run with ``scripts/run_tests.py --only
quant`` and pass. The results are listed below.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
     - Result
   * - ``quant_rand_s1``, ``quant_stall_s2``, ``quant_wide_s3``
     - Reversible tiles, three levels, random precincts
     - pass
   * - ``quant_overflow_s4``, ``quant_irrev_overflow_s8``
     - Injected magnitudes of 2^Mb and more, stored as 2^Mb - 1
     - pass
   * - ``quant_irrev_s5``, ``quant_roi_s6``, ``quant_mixed_s7``
     - Irreversible bands, ROI rectangles, both
     - pass
   * - ``quant_small_s9``
     - Twelve tiles of at most 6 x 6 samples
     - pass
   * - ``quant_reset_s11``, ``quant_reset_early_s13``
     - Reset in mid-traffic
     - pass
   * - ``quant_flush_s12``, ``quant_flush_s16``
     - Flush in mid-traffic
     - pass
   * - ``quant_levels5_s21``, ``quant_levels5_s22``
     - Five levels, two open rows, tiles up to 200 x 200
     - pass
   * - ``quant_rate_s24``
     - 64 x 64 blocks without stalls, at least 97% of beats taken
     - pass
   * - ``quant_overlap_s25``, ``quant_overlap97_s26``
     - Tiles of 72 to 128 samples a side back to back, reversible and
       irreversible, no clock in which a beat waits for a band table after
       the first table
     - pass
   * - ``quant_top_x_s27``, ``quant_top_y_s28``, ``quant_top_xy_s29``
     - Tiles ending at most eight samples below 2^32 - 1 in x, in y or both,
       with components of no levels and ROI rectangles reaching up to 0xFFFF
       past the tile origin, at least one band ending in the last block cell
       of the grid and one rectangle past 2^32
     - pass
   * - ``quant_far_s30``
     - Eight tiles at random places on the whole 32-bit grid, a quarter of
       the edges within 200 samples of its top, irreversible bands and ROI
     - pass

This version of the unit has not been run at the top level. Its synthesis
result is given in Hoddesdon-J2K Implementation, sections 4.2 and 4.3.

9. Limitations
==============

A row segment is one burst and at most 16 bursts are outstanding, so narrow
blocks limit the rate. A segment narrower than 16 words is a burst of fewer
than four beats, and the rate falls to 16 segments every write-response
latency. The rows of one block are contiguous in the coefficient area, but
a block's next row arrives only after the whole band row, so merging rows
into one burst would need a staging buffer of several band rows. That was
not built.

The band setup still holds the stream when a component streams for fewer
clocks than the next component's setup, which happens for components of
fewer than about 600 samples (1,800 for 9/7), and at the first component
after reset or a flush.
