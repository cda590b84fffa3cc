===================================
Hoddesdon-J2K Encoder Specification
===================================

This document fixes every choice that T.800 leaves to the encoder, so that a
transaction-level model written from it produces the same codestream as the
RTL, byte for byte. Where a step is plain T.800, it is named and not repeated.
Section numbers of "The JPEG-2000 Still Image Compression Standard" (the Part 1
tutorial) are given as [Tutorial III-x].

1. Geometry
===========

Component subsampling is one, so every tile-component has the bounds of its
tile. Tile (p, q) has the bounds below [Tutorial III-C].

* tx0 = max(XTOsiz + p * XTsiz, XOsiz), tx1 = min(XTOsiz + (p + 1) * XTsiz, Xsiz)
* ty0 and ty1 likewise with q, YTOsiz, YTsiz, YOsiz and Ysiz
* ``Isot`` = q * (tiles across) + p

A component with N levels has resolutions 0 to N. Resolution r has bounds
trx0 = ceil(tx0 / 2^(N - r)) and likewise for the other edges. Band LL lies in
resolution 0, and bands HL, LH and HH of resolution r > 0 come from level
nb = N - r + 1, with tbx0 = ceil((tx0 - 2^(nb-1) * xob) / 2^nb), where xob is
1 for HL and HH and 0 otherwise, and yob is 1 for LH and HH [Tutorial III-E].
A band whose bounds are empty holds no code blocks.

Precincts of resolution r have size 2^PPx by 2^PPy on the resolution grid,
anchored at zero. In the bands of resolution r > 0 they are 2^(PPx-1) by
2^(PPy-1). Code blocks of a band have exponents xcb' = min(xcb, PPx - 1) and
ycb' = min(ycb, PPy - 1) for r > 0, and min(xcb, PPx) and min(ycb, PPy) for
r = 0. Code blocks are anchored at zero in band coordinates and clipped to the
band. A precinct of a non-empty resolution exists when it overlaps the
resolution; it may hold no code block in some or all of its bands.

1.1 Block numbering
-------------------

Every code block of a tile has a block index k, used to place its data in
the tile slot. Blocks are numbered by component, then by resolution from 0,
then by band in the order LL, HL, LH, HH, then in raster order of the band's
block grid (rows from the top, each row from the left). The block grid of a
band has ``cells(tbx0, tbx1, xcb')`` columns and ``cells(tby0, tby1, ycb')``
rows, where ``cells(lo, hi, e) = ceil(hi / 2^e) - floor(lo / 2^e)`` for
hi > lo and zero otherwise. A tile with more than 4,096 blocks is refused.

2. Input and Component Transforms
=================================

A sample is read from its 16-bit container and reduced to its precision B.
An unsigned sample has 2^(B-1) subtracted (DC level shift). A signed sample
is used as it is.

With MCT set, components 0 to 2 are transformed and component 3, if present,
passes unchanged. Components 0 to 2 must then have equal precision,
signedness and transform. Reversible components use the RCT of T.800
[Tutorial III-D]:

* Y = floor((R + 2G + B) / 4), U = B - G, V = R - G

Irreversible components use the ICT with the constants below, in Q24 (24
fraction bits). The inputs R, G and B are the level-shifted integers, at most
16 bits signed. The three products and their sum are exact (42 bits signed
suffice), and every output has the 9/7 word format of section 3.2 (13
fraction bits), computed as (c_R * R + c_G * G + c_B * B + 2^10) >>> 11,
where >>> is an arithmetic shift. The constants are T.800's ICT coefficients
rounded to the nearest multiple of 2^-24, so the Cb row sums to -168 and not
to zero.

.. list-table::
   :header-rows: 1

   * - Output
     - c_R
     - c_G
     - c_B
   * - Y
     - 5016388
     - 9848226
     - 1912603
   * - Cb
     - -2831155
     - -5557621
     - 8388608
   * - Cr
     - 8388608
     - -7024453
     - -1364155

A reversible component without MCT enters the transform as an integer; an
irreversible one as x << 13.

3. Wavelet Transform
====================

Each level transforms the current LL region of the tile-component. Vertical
lifting is applied first, over whole columns, and horizontal lifting second,
over the rows of the vertical result. Low rows give LL and HL, high rows LH
and HH. A signal of length one passes unchanged if its first coordinate is
even. At an odd coordinate it becomes 2x for 5/3, as T.800 F.3.7 gives, and
stays x for 9/7, which is the same value under the normalization of
section 3.2. A 9/7 signal of length one is not scaled at either parity.
Signals use whole-sample symmetric extension at both ends, with sample parity
taken from the absolute coordinate, so an odd first coordinate starts with a
high-pass sample [Tutorial III-E].

3.1 Reversible 5/3
------------------

The 5/3 filter is the T.800 lifting pair, in integers:

* d(n) = x(2n+1) - floor((x(2n) + x(2n+2)) / 2)
* s(n) = x(2n) + floor((d(n-1) + d(n) + 2) / 4)

A lone sample at an odd coordinate becomes 2x. Words are 32 bits; the worst
case of 16-bit RCT input over five levels needs 26.

3.2 Irreversible 9/7
--------------------

Words are 32 bits, signed, with 13 fraction bits. The lifting and scaling
constants are in Q29 (29 fraction bits, 31 bits signed). A lifting step adds
to each sample of one parity the rounded product of its constant c with the
sum of the two neighbouring samples a and b of the other parity:

* x += (c * (a + b) + 2^28) >>> 29

The sum a + b is exact (33 bits signed) and so is the product (63 bits
signed). After the four steps the even samples are scaled by 1/K and the odd
samples by K/2, each as (c * x + 2^28) >>> 29. The steps and constants are
listed below.

.. list-table::
   :header-rows: 1

   * - Step
     - Constant
     - Q29 value
   * - 1 (odd samples)
     - alpha = -1.586134342
     - -851549391
   * - 2 (even samples)
     - beta = -0.052980118
     - -28443485
   * - 3 (odd samples)
     - gamma = 0.882911075
     - 474009274
   * - 4 (even samples)
     - delta = 0.443506852
     - 238105928
   * - scale low
     - 1/K = 0.812893066
     - 436418642
   * - scale high
     - K/2 = 0.615087052
     - 330222347

Nothing is saturated. For components of up to 16 bits every word stays below
2^31 in magnitude over five levels (the largest gain from a sample to any
value of the transform is 6.69, so the bound is 2^15 * 6.69 * 2^13 =
2^30.74), so no word and no sum wraps. With this normalization the nominal
range of every band is the component precision, so R_b = B in the step size
formula of section 4.

4. Quantization
===============

4.1 Reversible components
-------------------------

The step size is one. The exponent of band b is eps_b = B + X + g_b, where
g_b is 0 for LL, 1 for HL and LH and 2 for HH, and X is 1 for components 1
and 2 under RCT and 0 otherwise. QCD and QCC carry eps_b. The band's
magnitude bit count is Mb = G + eps_b - 1, where G is the guard bit count.

4.2 Irreversible components
---------------------------

Band b has the descriptor's exponent eps_b and mantissa mu_b, and step
2^(B - eps_b) * (1 + mu_b / 2^11). At job start the quantizer computes
r_b = floor(2^36 / (2048 + mu_b)) (26 bits) with a sequential divider. A
coefficient y with 13 fraction bits becomes the magnitude

* m = (\|y\| * r_b) >> (38 + B - eps_b)

The shift amount is at least 8, because eps_b is at most 31 and B at least
1. Mb = G + eps_b - 1.

4.3 Coefficient word
--------------------

Each quantized coefficient is stored as one 32-bit word: bit 31 is the sign,
bit 30 the ROI flag, bits 29:0 the magnitude. Zero magnitudes have sign 0. A
magnitude of 2^Mb or more is stored as 2^Mb - 1 and ends the tile with
``COEF_OVERFLOW``. The blocks of such a tile can be coded before the abort,
and the saturation keeps every stored magnitude within Mb bits, so a block
never codes more than Mb + s planes (section 5).

5. Region of Interest
=====================

A component with ROI shift s > 0 uses the max-shift method, and its RGN
marker carries s. Every enabled rectangle (x0, y0, x1, y1), relative to the
tile origin, is mapped to each band of the component as

* bx0 = max(floor((tx0 + x0 - xo) / 2^nb) - M, tbx0)
* bx1 = min(ceil((tx0 + x1 - xo) / 2^nb) + M, tbx1)

with xo = 2^(nb-1) * xob, the band's level nb (nb = N for LL), M = 1 for 5/3
and 2 for 9/7, and likewise in y. A coefficient is in the ROI when it lies in
any mapped rectangle, and its word has the ROI flag set. s must be at least
the largest Mb of the component, so every background magnitude is below 2^s,
and Mb + s must not exceed 50. The stored magnitude is never shifted. The
block coder codes Mb + s planes, numbered P - 1 down to 0 with P = Mb + s. At
plane p an ROI coefficient has bit (p - s) of its magnitude, or zero for
p < s, and a background coefficient has bit p.

6. Block Coding
===============

Block coding is T.800 Annex D with the symbol order of the standard: the
first plane holding a one gets a cleanup pass only, and every later plane a
significance, a refinement and a cleanup pass, each scanning stripes of four
rows from the top and columns from the left [Tutorial III-J]. Zero bit-planes
are the planes above the first plane holding a one. A block with no one bit
has no passes and P zero bit-planes.

Context assignment, sign coding, magnitude refinement contexts and run mode
follow T.800 D.3 with its tables. The orientation used for zero coding is
the band's, with LL coded as LH. The style flags act as T.800 D.4 to D.7
describe: bypass codes the significance and refinement passes raw from the
fifth coded bit-plane on (from the eleventh pass), reset resets the contexts after every pass, terminate-all
ends a codeword segment after every pass, vertically causal ignores the
stripe below, predictable termination uses the predictable flush, and
segmentation symbols code 1010 in the uniform context after every cleanup
pass.

Under an ROI shift the coded bit-planes are still counted from the block's
first plane holding a one, after the shift, because bit-plane coding of the
shifted indices proceeds as without ROI [Tutorial III-M]. The raw passes of
bypass can then start inside the shifted planes. T.800 D.6 and its Table
D.9 key the raw passes, and the ends of the codeword segments, to this count
of coding passes.

The contexts start as T.800 Table D.7 gives (uniform context state 46, run
length context state 3, zero-coding context 0 state 4, all others state 0).

7. MQ Coder and Pass Lengths
============================

The MQ coder is the encoder of T.800 Annex C with its probability table. A
segment ends with the FLUSH procedure of C.2.9, and a final byte 0xFF after
the flush is not kept. Predictable termination uses the procedure of D.4.2.
A raw segment ends by padding its last byte with alternating bits 0, 1, 0
and so on from its highest free bit, with or without predictable
termination, and a final byte 0xFF is not kept. A segment restarts with
INITENC.

The length of a pass is the number of code bytes of the block, from its
first byte, that a decoder needs to decode that pass and every earlier one.
A pass that ends a segment has the exact length of its bytes after the
termination. For any other pass p the length is found in four steps.

1. For an MQ-coded pass, N_p is the number of code bytes that precede the
   byte B (the byte that can still take a carry) at the end of pass p, or
   the block's bytes before the segment if B is not yet a code byte. For a
   raw pass, N_p is the number of completed bytes, a completed 0xFF
   included.
2. L_p = min(N_p + 3, L_end), where L_end is the length of the segment's
   last pass.
3. If L_p > 1 and byte L_p - 1 (counting from zero) is 0xFF, L_p is reduced
   by one, so no contribution ends with 0xFF.
4. L_p = max(L_p, L_(p-1)), with L_(-1) = 0.

A pass fits in the block's code-byte area (section 9) when N_p + 3 is within
the area, or, for a pass that ends a segment, when its terminated length is.
A block stops after the last pass that fits, terminated there as its segment
would be, and raises ``AREA_OVERFLOW``. The terminated length is then at most
N_p + 3, so no byte is written past the area.

8. Distortion and Slopes
========================

Distortion enters only the rate allocation, so it is kept in integers that
the model can reproduce exactly.

8.1 Pass distortion
-------------------

Let q be the effective plane of pass p: q = p - s for p >= s and q = p
otherwise. Let m be the magnitude as the plane sees it (the stored magnitude
of a background coefficient, or of an ROI coefficient for p >= s). A
coefficient that becomes significant in pass p adds TS[i] with
i = ((m * 32) >> q) & 31. A coefficient refined in pass p adds TR[i] with
i = ((m * 16) >> q) & 31. An ROI coefficient adds nothing at p < s. TR has
negative entries, so S_p is a signed sum, and its magnitude is below 2^27. The tables hold

* TS[i] = round(8192 * (3v - 2.25)) with v = 1 + (i + 0.5) / 32
* TR[i] = round(8192 * ((v - 1)^2 - (v - floor(v) - 0.5)^2)) with
  v = (i + 0.5) / 16

and are generated by ``scripts/gen_tables.py``. Round means round half away
from zero.

The cumulative distortion of the block after pass p is
D_p = sum over passes j <= p of S_j * 2^(2 q_j), an exact unsigned integer
of at most 88 bits, with D_(-1) = 0.

8.2 Logarithm
-------------

For an integer x >= 1, LOG2Q8(x) = 256 * e + LT[f], where e is the position
of the leading one of x, f is the 8 bits below the leading one (left-aligned
with zeros when e < 8), and LT[f] = round(256 * log2(1 + f / 256)).

8.3 Band weights
----------------

Each band has a signed log weight W_b in Q8. For a reversible band,
W_b = WL[nb][band], the table of ``round(256 * log2(w))`` of the squared
L2 norm w of the band's 5/3 synthesis basis. For an irreversible band,
W_b = WL97[nb][band] + 2 * (256 * (B - eps_b) + LT[mu_b >> 3]), where WL97
is the table of ``round(256 * log2(w))`` of the squared L2 norm w of the
band's 9/7 synthesis basis under the normalization of section 3.2. Both
tables are generated by ``scripts/gen_tables.py``. They are listed below by
the band's level nb, where level 0 is the LL band of a component without
decomposition levels and the LL column of level nb serves the LL band of a
component with nb levels.

.. list-table::
   :header-rows: 1

   * - nb
     - WL LL
     - WL HL
     - WL LH
     - WL HH
     - WL97 LL
     - WL97 HL
     - WL97 LH
     - WL97 HH
   * - 0
     - 0
     -
     -
     -
     - 0
     -
     -
     -
   * - 1
     - 300
     - 28
     - 28
     - -244
     - 499
     - 520
     - 520
     - 541
   * - 2
     - 747
     - 344
     - 344
     - -60
     - 1046
     - 1023
     - 1023
     - 999
   * - 3
     - 1242
     - 791
     - 791
     - 341
     - 1574
     - 1569
     - 1569
     - 1565
   * - 4
     - 1750
     - 1286
     - 1286
     - 822
     - 2090
     - 2096
     - 2096
     - 2102
   * - 5
     - 2261
     - 1794
     - 1794
     - 1326
     - 2603
     - 2612
     - 2612
     - 2621

8.4 Convex hull
---------------

The truncation points of a block are the origin (L = 0, D = 0) and the end of
every pass. The slope from point j to point k (k > j) is

* lambda(j, k) = LOG2Q8(D_k - D_j) - LOG2Q8(L_k - L_j) - 3328 + W_b + 16384,
  clamped to 1 .. 65535, or 65535 when L_k = L_j

and a point with D_k <= D_j gives no slope. Passes are taken in order. A
pass k whose D_k is not above the last hull point's D is not a hull point.
Otherwise, while the last hull point is not the origin and lambda(last, k)
is at least the last point's slope, the last point is removed. Pass k is
then added with slope lambda(last, k). The hull slopes are strictly
decreasing. A pass that is not a hull point has slope 0 in the pass table.

9. Tile-Slot Layout
===================

A tile slot holds three regions, each an array with one entry per code block
indexed by k (section 1.1).

.. list-table::
   :header-rows: 1

   * - Region
     - Offset in the slot
     - Entry size
   * - Coefficients
     - 0
     - C = 4 * 2^(xcb_max + ycb_max)
   * - Code bytes
     - K * C
     - A = 16 * ceil((n * (P_max + 2) * 9 / 64 + 8 * (3 P_max - 2) + 32) / 16)
   * - Pass tables
     - K * (C + A)
     - T = 16 + 16 * ceil((3 P_max - 2) / 2)

K is the block count of the tile, xcb_max and ycb_max the largest code-block
exponents of the tile's components, n = 2^(xcb_max + ycb_max), P_max the
largest Mb + s of any band of the tile, and the division in A is an integer
division of a constant expression. The slot needs K * (C + A + T) bytes.
Because no stored magnitude has more than Mb bits (section 4.3), a block has
at most 3 P_max - 2 passes, which is the pass count that A and T hold.

Coefficients of block k lie at offset k * C, row by row, with a row stride
of 2^xcb' words and the block's first sample at word 0. The code bytes of
block k start at the beginning of its code-byte entry. Its pass table is one
16-byte summary followed by one 8-byte entry per pass, two entries a 16-byte
line, lower entry in the lower half.

.. list-table::
   :header-rows: 1

   * - Summary bits
     - Field
   * - 7:0
     - Pass count
   * - 15:8
     - Zero bit-planes
   * - 23:16
     - Flags (bit 0 area overflow)
   * - 63:32
     - Final length in bytes
   * - 95:64
     - Hull point count
   * - 127:96
     - Block index k

.. list-table::
   :header-rows: 1

   * - Pass entry bits
     - Field
   * - 23:0
     - Cumulative length L_p
   * - 24
     - Pass ends a segment
   * - 25
     - Pass is a hull point
   * - 47:32
     - Hull slope, or 0
   * - 63:48
     - Zero

10. Rate Allocation
===================

Layers are allocated in order. A budget counts the tile's packets through
its layer and 14 bytes for the SOT and SOD of each tile-part that holds one
of those packets. The main header, the other marker segments of a tile-part
header and EOC lie outside every budget. Layer l has the effective budget
B'_l, the smallest of its own budget and, for every later layer k with a
budget, the budget of k minus the bytes that layers l + 1 to k add with no
contribution: one byte for each empty packet, plus six with SOP and two with
EPH, and 14 bytes for each tile-part that only those layers open (one a
layer with TP_SPLIT under LRCP, none otherwise). A layer without a budget,
and without a later budgeted layer, takes every pass.

Notation. For block k, before layer l: c_k passes and b_k code bytes sent
by the earlier layers (b_k lies inside pass c_k - 1 when an earlier layer
cut that pass), Lblock lambda_k, zero bit-planes z_k, and inc_k true when
c_k > 0. L_k(p) is the cumulative length of the block's first p passes
(section 9). A point of block k in layer l is a pass count p >= c_k and an
end byte e: e = b_k when p = c_k, e = L_k(p) for a whole pass, and
L_k(p - 1) < e < L_k(p) for a cut pass. The block's own header bits at a
point are Q_k(p, e) = 0 when p = c_k, and otherwise::

  Q_k(p, e) = pc(p - c_k) + (r + 1) + sum over segments i of
  (lambda_k + r + floor(log2 n_i))

where the contribution from byte b_k to byte e is split into codeword
segments after every pass before pass p - 1 that ends a segment, segment i
holds n_i passes and s_i bytes (the last one ends at e), r = max(0, max over
i of (floor(log2 s_i) + 1 - floor(log2 n_i)) - lambda_k) is the Lblock
increase, and pc(n) is the length of the pass-count code: 1, 2, 4, 9 or 16
bits for n = 1, 2, 3 to 5, 6 to 36, 37 to 164. Q_k is exact: it is the part
of the packet header that only block k's own state decides (pass count,
Lblock increase, length fields).

10.1 Fill Reached
-----------------

The lossless size of layer l is its exact total when layer l takes every
pass that the earlier layers left. Every budgeted layer ends within its
budget unless ``BUDGET_IMPOSSIBLE`` is set. Where the lossless size is
larger than the budget, the rules of sections 10.2 to 10.5 reach at least
97% of it except in the cases below.

.. list-table::
   :header-rows: 1

   * - Case
     - Why 97% is not reached
   * - B'_l below 97% of the layer's budget
     - A later budget leaves too little room. No codestream can reach 97%,
       because every packet of the later layers holds at least its empty
       bytes.
   * - Budget within a few bytes of the tile's empty total
     - The header bits of one new contribution, with its inclusion and zero
       bit-plane codes, cost more than the budget's remaining 3%.
   * - Terminate-all, or the terminated passes of bypass, in a layer
       before the last
     - Only whole passes can be taken, so the room left is smaller than
       the cost of every block's next pass. A cut would lose the rest of
       the segment for every later layer.
   * - No next pass that can be cut covers the gap, and sixteen whole-pass
       trials do not close it
     - Step 2 makes at most sixteen whole-pass trials a layer. With the
       whole passes short against a gap of more than 3% of the budget, left
       by the bounds of step 1, the trials run out first.
   * - The cut count ends inside the rest of a pass that an earlier layer
       cut
     - A contribution needs a new pass, so the block takes nothing in this
       layer, and the walk goes on with the other blocks.
   * - The cut block's own header growth takes the gap
     - Only the cut block is tried for a cut. When its new length field and
       pass count alone exceed the gap, step 2 goes on with whole passes
       only, and another block's pass that could have been cut is not.
   * - The cut count of step 2 leaves room, or does not fit
     - The count removes only the whole pass's overshoot from the body, so
       header bits saved by a shorter length field stay unused, and a
       stuffing change at each count can push all four trials over, after
       which the step goes on with whole passes only.

10.2 Canonical order and tile-part bins
---------------------------------------

Every sweep over a layer (base, bisection, fill step 1 marking, exact check,
fill step 2 marking and trials, commit) and every order named in this section
is the canonical order of the layer's packets: component c from 0, then
resolution r from 0, then the precincts of (c, r) in raster order of the
precinct grid (rows from the top, each row from the left), and inside a
packet the blocks band by band (LL, or HL, LH, HH) in raster order of the
precinct's part of the band's block grid. The size of a packet depends only
on its own precinct's tag trees and its blocks' state, so a total does not
depend on the order; the order matters only where a rule below picks the
first block or accepts moves one after another.

A packet's tile-part bin is the progression's outermost index at the packet
when TP_SPLIT is set (the layer for LRCP, the resolution for RLCP and RPCL,
the component for CPRL; PCRL is refused with TP_SPLIT) and 0 otherwise. The
tile-parts of a tile are its used bins in increasing order, so they are the
tile-parts of section 12, and their packet bytes are summed per bin in the
same canonical walk.

10.3 Layer steps
----------------

Each layer l up to the last budgeted layer runs the steps below in order. The
exact total at a set of points is the tile's byte count through layer l, by
the rule of the first paragraph, with every packet coded exactly (section 11).
The last exact total T is the exact total of the points in force, updated by
each step below that keeps a change.

1. Base. Every block's point in layer l is its point of layer l - 1 (c_k,
   b_k). If the exact total exceeds B'_l, the layer is impossible: see 10.5.
   Otherwise T is that total.
2. Bisection, 16 iterations with lo = 0 and hi = T_(l-1) (65536 for the first
   layer, and for a layer whose earlier layers were all impossible): mid =
   (lo + hi) >> 1, and hi = mid when the exact total at mid is within B'_l,
   else lo = mid. T_l = hi. At a threshold t a block's point is its last hull
   point with slope at least t, or c_k if that is later. T becomes the exact
   total at T_l (the base total when no iteration fitted). The points at T_l
   are the bisection choices p_k, with end bytes e_k.
3. Fill step 1 (10.4.1), then its exact check.
4. Fill step 2 (10.4.2).
5. Commit. Every block's point becomes its layer-l point, its Lblock is
   raised as its header coded it, and the tag trees keep the layer's coding.
   The packet bytes of the layer go into the bins of 10.2.

Fill records. A fill step that moves a block in layer l gives it one fill
record in that layer, however many changes it made. A tile holds at most
4,096 fill records. With R the records of the tile's earlier layers, fill
step 1 accepts a move only while R plus the moves it has accepted in this
layer, in every round, that one included, is at most 4,080, and fill step 2
runs only when R is at most 4,080, so that its at most sixteen moves always
find a record.

10.4 Fill steps
---------------

10.4.1 Fill step 1, bounded
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Fill step 1 runs in rounds. A round is one marking sweep in canonical
order, with no coder trial, from the points in force at its start (p_k, e_k:
the bisection choices in the first round), against the last exact total T
at its start. Block k is a candidate when it has a hull point after p_k;
q_k is the first such point (the smallest pass count q > p_k whose pass
q - 1 is a hull point), with end byte L_k(q_k). A candidate takes q_k
when::

  T + (sum of the byte bounds of the moves accepted so far in this round)
    + beta_k <= B'_l

and the record rule above allows it. Otherwise it keeps p_k. The byte bound
of the move is::

  beta_k = (L_k(q_k) - e_k) + ceil(9 * d_k / 64) + F_k

  d_k = Q_k(q_k, L_k(q_k)) - Q_k(p_k, e_k)
        + [not inc_k and p_k = c_k] * (4 * (V_k - 1) + z_k + V_k)
        + [packet not open at k] * (1 + N_P * (l + 1))

  F_k = [no move into packet P accepted yet in this round] * (ceil(H / 8) + 1)

where P is the block's packet in layer l; N_P is the number of blocks of P;
V_k is the number of levels of the tag trees of the block's precinct band (1
for a band of one block; a level of w x h nodes, w * h > 1, has a parent level
of ceil(w / 2) x ceil(h / 2) nodes); H is the largest header byte count,
without SOP and EPH, of any packet of layer l at the last exact total; and
P is open at k when a block of P before k in canonical order, or k itself,
has p_j > c_j, or a move into P has been accepted in this round. [x] is 1
when x holds and 0 otherwise. d_k may be negative, and ceil rounds towards
plus infinity, so ceil(9 * d_k / 64) = (9 * d_k + 63) >> 6 with an
arithmetic shift. The terms are these.

* L_k(q_k) - e_k: the body bytes the move adds.
* Q_k(q_k, .) - Q_k(p_k, .): the move's own header bits (pass count code,
  Lblock increase, length fields), exact. The inclusion bit of a block
  included in an earlier layer is sent in every non-empty packet, so it
  does not change.
* First inclusion (the block has no contribution yet, in earlier layers or
  at p_k): 4 * (V_k - 1) bits, at least the number of children of every
  node on the block's path in the inclusion tree, and z_k + V_k bits, at
  least the block's zero bit-plane code from every node's stored lower
  bound.
* A packet that is not open may be empty at the last exact total. Making it
  non-empty costs at most the non-empty bit and, for every block of the
  packet, its inclusion code: one bit for a block included earlier, and at
  most l + 1 bits of the inclusion tree for a block not yet included
  (every band root and every other unknown node on the frontier is coded
  from its stored lower bound, at least 0, up to l + 1, and each such node
  lies above a block of its own).
* ceil(9 * d_k / 64) and F_k: header bit stuffing at its worst. A header of
  N bits takes at most ceil(9 N / 64) + 1 bytes and at least ceil(N / 8),
  so the header of P grows by at most ceil(h / 8) + 1 + ceil(9 D / 64)
  bytes, where h <= H is its byte count at the last exact total and D, the
  growth of its header bits, is at most the sum of the d of the moves into
  P. F_k charges ceil(H / 8) + 1 once a packet.
* SOP and EPH are sent with empty packets too, so a move does not change
  them.

doc/rate.rst, section 1.6, shows that the sum of the bounds of the accepted
moves is never below their exact effect on the tile total. When a round
moved a block, one exact dry run is made at the round's choices. If it
fits, T is its total and the choices stay. If it does not fit, which a
correct bound makes unreachable, every move of the round is undone (the
points and T of the round's start hold: for the first round, the bisection
choices), a cover point counts the case, and the step ends. A round that
moved no block makes no dry run and ends the step. Otherwise another round
follows while fewer than eight rounds have run and the gap B'_l - T is
more than floor(B'_l / 32) bytes. Rounds let a block take one hull point a
round where the bisection stops short of a run of hull points of equal
slope.

10.4.2 Fill step 2, exact
~~~~~~~~~~~~~~~~~~~~~~~~~~

Let G = B'_l - T, the gap. When G is 0, or the record rule forbids it, the
step makes no trial. Otherwise one marking sweep in canonical order looks at
every block k with a next pass (p_k below its pass count), where p_k and e_k
are now the points after step 1, and n_k = L_k(p_k + 1) - e_k is the length
of that next pass from the block's end byte (with the rest of a cut pass).
The next pass can be cut when it does not end a codeword segment, or when l
is the tile's last layer.

A trial sets one block's point and codes only that block's packet; its exact
total is T less the packet's bytes at the points in force plus its bytes with
the trial point. A trial is kept when its exact total is within B'_l; then T
becomes that total and the point stays.

Cut. The cut block is the first block in canonical order whose next pass can
be cut and has n_k >= G. Its cut takes at most four trials, numbered j = 1
to 4, each with a count m_j of bytes after e_k.

1. Trial 1 sets the whole next pass, m_1 = n_k, at (p_k + 1, e_k + n_k). If
   it is kept, the step ends.
2. After a trial j that is not kept, with exact total T_j > B'_l, the next
   count is m' = m_j - max(1, T_j - B'_l): the count less the larger of one
   byte and the trial's overshoot. When m' > 0 and the code byte at offset
   e_k + m' - 1 of the block is 0xFF, m_(j+1) = m' - 1, else m_(j+1) = m'
   (coded data never holds two 0xFF bytes in a row, so one step is enough).
3. Trial j + 1 sets (p_k + 1, e_k + m_(j+1)) when j + 1 <= 4 and
   e_k + m_(j+1) > L_k(p_k). If it is kept, the step ends.
4. The cut keeps nothing when trial 4 is not kept, or when a count is 0 or
   would end inside the rest of a pass that an earlier layer cut. No other
   count is tried.

The total is not monotonic in the count, because a shorter length field can
end the header on 0xFF and add a stuffed bit, so a count one byte below an
overshoot of one byte can overshoot again. Stepping by the overshoot never
skips a fitting count by more than the header bits that the shorter count
saves.

Whole passes. When there is no cut block, or its cut kept nothing, whole
passes are tried in canonical order from the first block, passing over the
cut block. A block is tried when it has a next pass no longer than the gap
left, B'_l - T at its turn; a trial sets its whole next pass (p_k + 1,
e_k + n_k). When the trial is kept, the same block is tried again with its
following pass before the walk moves on; otherwise the walk moves on to the
next block. A block whose next pass is longer than the gap left cannot take
it whole: when that pass can be cut, the block is cut as the cut block is
(trial 1 with the whole pass, then up to three trials at its counts). A
kept trial 1 goes on as a kept whole pass, so the same block is tried again
with its following pass, and the step ends when a shorter count is kept.
Otherwise, or when the pass cannot be cut, the walk moves on without a
trial. The step makes at most sixteen trials in
this walk, the cut trials included, and ends after the last block.

A cut pass counts in the layer's pass count. A later layer adds to the block
from the pass after it and sends the rest of the cut pass with it, in the
same codeword segment. A pass that ends a codeword segment is cut only in
the tile's last layer, because no later layer could signal the rest of its
segment. A whole pass never ends on 0xFF (section 7), and a cut never ends
on 0xFF, so no packet body holds 0xFF followed by a byte above 0x8F.

10.5 Impossible layers
----------------------

If the base total of layer l exceeds B'_l, the layer is impossible: the
tile's status gets ``BUDGET_IMPOSSIBLE``, every block's layer-l point is its
point of layer l - 1, T_l = T_(l-1) (65536 for the first layer), no fill
step runs and no fill record is made, and the commit step codes the layer's
packets (all empty) into their bins. The next layer starts from exactly the
state that a layer with no new contribution leaves: its base points are
these points, its bisection starts from lo = 0 and hi = T_l, and its fill
steps start from its own bisection choices and its own exact totals. The
tile goes on with the later layers by the same rules and completes.

10.6 Rate-stage clocks
----------------------

The rate stage of a tile takes at most C clocks from taking its job to
offering its result when port B answers every read L clocks after its
address with one beat a clock and no stall. The bound holds for L up to 100
clocks. At port B the interval from the tile's first read with ID 0 to its
first read with ID 1 is at most C + 131 clocks when the packet stage is idle
as the rate stage ends, because the packet stage's job is loaded from the
descriptor RAM in between (control document, section 3). It is at most
C + 261 clocks when that load waits for a front descriptor load under way. Beyond about 110 clocks the eight bursts of sixteen beats
that a client may have outstanding no longer cover the latency, so port B
cannot deliver a beat a clock to the rate stage. A tile is within the pass
cache when its blocks hold at most 8,192 passes in all, and beyond it
otherwise.
The bound is computed from the job and the blocks' pass tables with the
terms below.

.. list-table::
   :header-rows: 1

   * - Term
     - Meaning
   * - N, Q
     - Blocks and passes of the tile
   * - m_k
     - Passes of block k after the c_k passes of the layers before l
   * - g_k
     - 2 when block k has terminate-all or bypass, otherwise 1
   * - r, X
     - 4 and 0 within the pass cache, 2 and L beyond it
   * - b_P
     - Bands of the precinct of packet P
   * - R_l, F_l
     - Kept rounds of fill step 1 and trials of fill step 2 in layer l (10.4)

A packet P of layer l and a sweep of layer l are bounded by::

  M_P = 8 + 2 * b_P + sum over blocks k of P of (6 + g_k * ceil(m_k / r))
  S_l = 40 + X + sum over packets P of layer l of M_P

The stage as a whole is bounded by::

  C = 2 * L + 16 * N + [within the cache] * ceil(Q / 2) + sum over l of C_l

  C_l = 100 + (21 + R_l) * S_l + 6 * N * (R_l + 1) + F_l * (40 + 3 * max M_P)

for a layer up to the last budgeted one, and C_l = 100 + S_l for a later
layer. The 21 sweeps of S_l are the base, sixteen bisection iterations,
the round of fill step 1 that ends it, fill step 2's marking sweep, its
walk across the tile, and the commit. A
window is read at r passes a clock, so a tile beyond the cache must keep
enough reads in flight to cover L, and a block of several codeword segments
reads its window again for its segment lengths. Fill step 1 adds the clocks
of its byte bound to every block of a round, and a trial of fill step 2 codes
one packet twice after its search.

11. Packets and Progression
===========================

Packets follow T.800 B.9 and B.10 [Tutorial III-K]: inclusion and zero
bit-plane tag trees per precinct and band, the pass-count code, Lblock
starting at 3 and raised by the smallest amount that lets every length fit,
one length per codeword segment, header bit stuffing after 0xFF, and headers
padded with zero bits to a byte. A packet with no contribution has the single
header bit 0. SOP precedes each packet when enabled, with ``Nsop`` counting
the tile's packets from 0 modulo 65536, and EPH follows each header when
enabled.

The five progression orders visit packets as T.800 B.12 gives. For RPCL, PCRL
and CPRL, positions start at the tile origin, and after it step to the next
multiple of the smallest precinct step on the reference grid, so precincts of
a tile with an unaligned origin are all visited. A packet is emitted at a
position when the position is the start of one of the component's precincts
at that resolution, as T.800 B.12.1.3 states.

12. Codestream
==============

The first tile of an image writes SOC and the main header. Markers appear in
this order: SIZ, COD, COC for each component in index order, QCD, QCC for
each component in index order, RGN for each component in index order. COD
and QCD take component 0's values. A COC or QCC is written for a component
whose values differ from COD or QCD. An RGN is written for each component
with s > 0. COD and COC always signal explicit precinct sizes (``Scod`` and
``Scoc`` bit 0 set).
SIZ has ``Rsiz`` 0 and XRsiz and YRsiz of 1. QCD and QCC use no quantization
(style 0) for reversible components and scalar expounded (style 2) for
irreversible ones.

Each tile-part starts with SOT (``Lsot`` 10, ``TPsot`` counting from 0,
``TNsot`` the tile's tile-part count, ``Psot`` exact) and ends its header with
SOD. The first tile-part of a tile also holds the following markers, in the
main header's order.

* COD when a tile-wide coding value (progression, layers, MCT, SOP, EPH) or
  component 0's coding values differ from the main header's COD.
* COC for a component whose coding values differ from the tile's COD when
  one is written, and otherwise from the component's main-header values
  (its COC, or COD).
* QCD and QCC by the same two rules.
* RGN for a component whose shift differs from the main header's.

Without TP_SPLIT a tile is one tile-part. With TP_SPLIT a new tile-part
starts each time the outermost index of the progression changes: the layer
for LRCP, the resolution for RLCP and RPCL, the component for CPRL. TP_SPLIT
with PCRL is refused. The last tile of an image ends with EOC.

A later tile of the image must have the main header's SIZ values, and its
first-tile flag clear. Its output holds only its tile-parts, and EOC if it is
the last tile.

13. Limits and Refusal
======================

A descriptor that breaks any rule below is refused with the reason shown.
Checks are made in table order, and the first broken rule is reported.

.. list-table::
   :header-rows: 1

   * - Reason
     - Code
     - Rule
   * - ``COMPONENTS``
     - 0x01
     - 1 to 4 components
   * - ``PRECISION``
     - 0x02
     - Precision 1 to 16
   * - ``LEVELS``
     - 0x03
     - Levels 0 to LEVELS_MAX
   * - ``CBLK_SIZE``
     - 0x04
     - xcb and ycb 2 to CB_MAX_LOG2, xcb + ycb at most 12
   * - ``GUARD``
     - 0x05
     - Guard bits 1 to 7
   * - ``GEOMETRY``
     - 0x06
     - Xsiz > XOsiz, Ysiz > YOsiz, XTOsiz <= XOsiz < XTOsiz + XTsiz and
       likewise in y, tiles across and down consistent with the image,
       tile column and row inside them
   * - ``TILE_SIZE``
     - 0x07
     - Tile at most 1,024 by 1,024 after clipping
   * - ``MCT``
     - 0x08
     - MCT only with three or more components of equal precision,
       signedness and transform
   * - ``PRECINCT``
     - 0x09
     - PPx and PPy 1 to 15 for r > 0, 0 to 15 for r = 0
   * - ``BLOCKS``
     - 0x0A
     - At most BLOCKS_MAX code blocks in the tile
   * - ``NODES``
     - 0x0B
     - At most 2 * BLOCKS_MAX tag-tree nodes per tree set of the tile
   * - ``PLANES``
     - 0x0C
     - Mb at most 30 and Mb + s at most 50 in every band
   * - ``ROI_SHIFT``
     - 0x0D
     - s at most 31, and zero or at least the component's largest Mb
   * - ``SLOT_SIZE``
     - 0x0E
     - Slot layout (section 9) within ``SLOT_SIZE``, work area set
   * - ``TILE_PARTS``
     - 0x0F
     - TP_SPLIT not with PCRL
   * - ``SIZ_CHANGE``
     - 0x10
     - A later tile's SIZ values equal the main header's
   * - ``NO_MAIN``
     - 0x11
     - A tile without the first-tile flag follows a first tile
   * - ``LAYERS``
     - 0x12
     - 1 to 16 layers, budgets non-decreasing where given
   * - ``STEP``
     - 0x13
     - Irreversible step exponents 0 to 31 and eps_b <= B + 16
