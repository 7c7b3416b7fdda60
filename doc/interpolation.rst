Interpolation and SATD
======================

alr_fme is the S2 engine that makes inter predictions from search ring B and
costs them against the source. It serves one ``fme_cmd_t`` after another for
alr_md: the luma prediction of a block, the chroma prediction of the co-sited
Cb and Cr blocks, only the SATD of the luma prediction against the source, or
the nine SATDs of a refinement step. Each command's reference area is read
from ring B once into an area RAM, and from there one 8×8 block per cycle
goes through the filters into the SATD core or into prediction beats. The
SATD core inside it, alr_fme_satd, is also instantiated by alr_md for the
intra candidate costs.

Reference block and window
--------------------------

A command gives the block position (x, y) and size (w, h) in luma samples
inside the CTU and the vector mv in quarter luma samples. With the CTU at
(32·ctu_x, 32·ctu_y) and the window origin (``win_x``, ``win_y``) of
``info_s2_i``, the luma reference block starts at window sample::

    rx = 32 * ctu_x + x + (mv.x >> 2) - win_x      fx = mv.x & 3
    ry = 32 * ctu_y + y + (mv.y >> 2) - win_y      fy = mv.y & 3

The chroma block is (x/2, y/2) with size (w/2, h/2) in the chroma window,
whose sample (0, 0) is chroma picture sample (``win_x`` >> 1, ``win_y`` >> 1)
with arithmetic shifts, so an odd window origin is allowed. The chroma vector
is the luma vector read in eighth chroma samples::

    cx = 16 * ctu_x + x/2 + (mv.x >> 3) - (win_x >> 1)   fcx = mv.x & 7
    cy = 16 * ctu_y + y/2 + (mv.y >> 3) - (win_y >> 1)   fcy = mv.y & 7

A command is in the window when its block with the filter taps on every side
lies inside the window, whatever the fractions are. For luma that is
rx ≥ 3, rx + w + 4 ≤ 104, ry ≥ 3 and ry + h + 4 ≤ 72, and for chroma
cx ≥ 1, cx + w/2 + 2 ≤ 52, cy ≥ 1 and cy + h/2 + 2 ≤ 36. A luma SATD or
prediction command checks the luma rule and a chroma command the chroma rule.
When ``refresh_limited`` is set, the rightmost picture column read must also
lie left of ``refresh_limit_x``: for luma 32·ctu_x + x + (mv.x >> 2) + w + 3
< ``refresh_limit_x``, and for chroma 2·(cx + (win_x >> 1) + w/2 + 1) + 1 <
``refresh_limit_x``. A command outside the window returns only its
``fme_stat_t`` with ``in_window`` clear and no prediction beats.

The engine registers the CTU's offsets against its window, so ``info_s2_i``
and ``token_i`` must hold their values for at least one cycle before a
command is offered, for as long as it is offered, and for the two cycles
after it is accepted, in which the command and every point of a refinement
step are checked against the window. alr_md meets this, because its first command comes several cycles after the
slot starts and it ends the slot only after its last result has returned,
and an assertion (``fme_place_settled``) checks it. A soft reset
(``clear_i``) is the exception. The tokens return to their reset values as
it starts, while a command may still be running, and the clear ends that
command at the next clock edge, so no command uses the offsets afterwards.
The rule therefore does not apply while ``clear_i`` is asserted.

For example, the integer search point (dx, dy) = (32, −16) of a 32×32 CU
uses window sample (68, 4) for its top-left and is in the window, also at
any fraction to its right or below, while a merge candidate one sample
further right (rx = 69) is not, because its rightmost tap would be column 104.

Filters
-------

Predictions follow HEVC's fractional sample interpolation for one reference
list with the default weighted prediction, so the prediction of a
sample is::

    pred = Clip(0, 2^BD - 1, (v + (1 << (13 - BD))) >> (14 - BD))

where v is HEVC's predSampleLX at 14-bit precision: the 8-tap luma filters
for fx, fy in quarters and the 4-tap chroma filters for fcx, fcy in eighths,
horizontal first with shift1 = BD − 8, then vertical with shift2 = 6, and a
plain left shift by 14 − BD for an integer position. BD is the command's
``bit_depth`` (8 or 10).

The hardware uses one separable form for all cases. The horizontal filter is
applied with shift1 to every reference row, the integer position using the
tap 64 at the center, and the vertical filter with shift 6 to its results.
Because 64·p >> shift1 and 64·h >> 6 are exact, this gives HEVC's value for
every combination of fractions. The filters make one 8×8 block per cycle
from its 15×15 reference samples: fifteen rows of eight horizontal results,
then the eight rows of the block. A chroma block uses the first four taps
of each filter and the first 11×11 samples.

Every tap is used by one product of each of the 120 horizontal and 64
vertical results, so the taps come from registers that are loaded one stage
ahead: the horizontal taps while
the samples are selected, and the vertical taps while shift1 is applied.
They are held as the four radix-4 digits of the tap, each one of −2, −1, 0,
+1 and +2 in one-hot form, and a product is the sum of the sample shifted by
0, 2, 4 and 6 bits, times its digit. For example, the luma tap 58 is held as
−2, −1, 0 and +1, which is −2 − 4 + 64. A negative digit takes the ones'
complement of the sample, and its one is added with the sum of the taps.

SATD
----

The SATD of a block is taken over the difference D = source − prediction,
with the source from the S2 source CTU. A block whose width and height are
both multiples of 8 is cut into 8×8 tiles, any other block into 4×4 tiles,
and the block SATD is the sum of its tile SATDs::

    SATD8 = (sum of |H8 · D · H8| + 2) >> 2
    SATD4 = (sum of |H4 · D · H4| + 1) >> 1

H8 and H4 are the Hadamard matrices of order 8 and 4 with entries ±1. The
order of their rows does not change the sum. A 16×12 AMP partition is
therefore 12 tiles of 4×4, and a 32×24 partition 12 tiles of 8×8.

Results
-------

Every command returns one ``fme_stat_t`` after its last prediction beat.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``in_window``
     - The window rule above, for ``FmeOpRefine`` that of the centre
   * - ``satd``
     - Block SATD for ``FmeOpSatdLuma``, the centre's SATD for
       ``FmeOpRefine``, 0 otherwise
   * - ``mv``
     - The command's vector
   * - ``cost``
     - 0, reserved for the fractional refinement

Prediction beats hold 32 samples of the block in raster order, so a w-wide
block starts row y at sample y·w of its sample sequence, and beat b carries
samples 32·b to 32·b + 31. The last beat of a block is filled up with zeros.
``FmeOpPredChroma`` sends the Cb block and then the Cr block, each starting
on a new beat, and ``pred_last_o`` marks the last beat of the Cr block. For
example, an 8×4 luma block is one beat, and its chroma is one Cb beat with 8
samples followed by one Cr beat.

``FmeOpRefine`` costs the nine points around a centre vector for the
fractional refinement of one PU. The command's ``mv`` is the centre and
``quarter_step`` selects the step s, 2 (half sample) when clear and 1 (quarter
sample) when set. Point k = 3·(dy + 1) + (dx + 1), for dx and dy in −1, 0
and 1, has the vector mv + s·(dx, dy), so point 4 is the centre itself. Each
point is checked against the window rule above and costed as the SATD of an
``FmeOpSatdLuma`` command with its vector, tiled the same way. The engine
sends no prediction beats and answers with one ``fme_refine_t`` on
``refine_o`` (``center``, and ``in_window`` and ``satd`` per point, ``satd``
0 for a point outside the window), with ``refine_valid_o`` high for one
cycle. The command's ``fme_stat_t`` (``satd`` and ``in_window`` of the
centre) follows in the next cycle, in the same order as every command.

For example, a 16×8 PU at (16, 8) with mv = (5, −2) and ``quarter_step``
clear has point 0 at (3, −4), point 4 at (5, −2) and point 8 at (7, 0). Its
SATDs are taken over two 8×8 tiles each, and a 16×12 PU would instead be
twelve 4×4 tiles per point.

Commands are served in order, and a new command may start while earlier
ones are still in the filters. Results leave in command order, and the
beats of a prediction command wait until every earlier command has sent its
result, so a prediction right after a SATD command waits for that SATD to
leave the SATD core.

Reference areas
---------------

A command reads its reference area from ring B once. For a luma command with
one vector the area is the block with its taps, w + 7 columns from rx − 3 and
h + 7 rows from ry − 3. A refinement step reaches one more whole sample,
because its points lie on at most two whole-sample positions in each
direction. Its area starts at rx − 3 and ry − 3 of point 0 (the point at
mv − s·(1, 1)) and is w + 8 by h + 8. A chroma area is cw + 3 by ch + 3 from
cx − 1 and cy − 1, once for Cb and once for Cr, where cw and ch are w/2 and
h/2.

When rx − 3 of point 0 is negative, every point in that column of points is
outside the window, and the area starts one column further right. A point
of the next column is then the leftmost one that can be in the window, and
its taps start exactly at the area's first column. The same rule applies to
rows. For example, a 16×16 PU whose point 0 has rx = 2 reads its area from
window column 0, and its points with rx = 3 take their first tap there.

The area is read in segments of four rows by 24 samples, one segment per
cycle. An area up to 24 columns wide (luma w ≤ 16, and all chroma) takes one
segment column. A wider one takes two, at area columns 0 and 16, which share
eight columns. A luma area is G = (h + 8)/4 row groups high and a chroma
area ⌈(ch + 3)/4⌉. Luma segments are read row group by row group, both
columns of a group one after the other, and chroma segments all of Cb, then
all of Cr. Where the area's height is not a multiple of four, the last group
reaches past it, and those rows are read but not used.
A 32×32 refinement step therefore reads 20 segments, once, where the nine
points read 180 before.

The area RAM has two banks, one for the even and one for the odd row groups
of every area. A word holds one segment (960 bits), so one read of both banks
at one address gives eight rows of 24 samples. The address is the area slot
(four, one per command), the segment column or chroma plane, and the pair j
of groups 2j and 2j + 1. Both banks are register files behind the RAM wrapper, with one
read and one write port, so the loader writes while the walker reads. The
loader counts the segments written per slot, and a pair can be read once its
last group (2j + 1, or G − 1 if that is lower) has been written in every
segment column, or for chroma in its own plane. The filters take every
sample past the area as zero. Such samples meet only zero taps or outputs
outside the block, and some of them lie in groups that were never written
for the command.

Blocks
------

The walker takes the commands in order and cuts each plane into bands of
eight rows. Within a band it takes the 8×8 blocks from left to right, and
for each block every point of the command that is in the window, in index
order. A refinement step of a 16×8 PU therefore sends block 0 of points 0
to 8 and then block 1 of points 0 to 8. A command with one vector has only
point 4. A point outside the window sends no block, and a command with no
point in the window sends one empty token that only carries its result.

A luma block at (8·bx, 8·by) of point k reads area rows 8·by + oy to
8·by + oy + 14 and columns 8·bx + ox to 8·bx + ox + 14, where ox and oy (0
or 1) are the point's whole-sample offsets from the area. These lie in the
sixteen rows of pairs by and by + 1 of the block's segment column. The
filters hold both pairs in registers. The first block of a band moves the
newer pair into the older register and reads pair by + 1. When the band
comes after the band above it in the same segment column, that is all it
takes. Any other band first spends one cycle (a fill) reading pair by. SATD
and refinement commands go down one segment column and then the other, so
only the first band of each column has a fill. A prediction takes both
columns of a band before the next band, because its beats leave in raster
order, so each of its bands in a two-column area has a fill per column.

Every block goes through the same pipeline:

.. list-table:: Pipeline of one block issued by the walker in cycle t
   :header-rows: 1

   * - Cycle
     - Stage
   * - t
     - Walker issues the block and reads a pair of the area RAM
   * - t + 1
     - 15×15 reference samples selected from the two pairs
   * - t + 2, t + 3
     - Horizontal taps in two halves, then their sum with shift1
   * - t + 4, t + 5
     - Vertical taps in two halves, then rounding and clipping; the source
       block is read in t + 5
   * - t + 6
     - Source and prediction paired for the SATD core, or the block written
       into a band register
   * - t + 7 to t + 12
     - SATD core
   * - t + 13
     - Sum of the point updated, and the result written for the last block
   * - t + 14
     - ``refine_valid_o`` of a refinement step, ``stat_valid_o`` of any
       other command
   * - t + 15
     - ``stat_valid_o`` of a refinement step

A prediction block fills one of two band registers (eight rows of 32
samples each). A full band leaves as beats of 32 samples, one beat per
cycle, once every earlier command has sent its result, and the walker starts
a new prediction band only while a band register is free. The two registers
hold 5,120 bits in flops rather than a RAM, because a block writes eight
rows at once while a beat takes its samples from all eight rows (a block
up to four samples wide) or from four blocks, so no word layout serves both
with one access per cycle.

Cycles
------

The figures below hold for a command whose points are all in the window,
accepted in cycle 0 by an engine whose earlier commands have left the
walker. A point outside the window only shortens a command. Before its
first read a command spends cycle 0 being accepted, cycle 1 placing its
points in the window and cycle 2 being checked and taken by the loader. The
loader then reads segment k in cycle 3 + k, it is written in cycle 5 + k and
counted from cycle 6 + k on. When the loader is busy with earlier commands,
these steps overlap its reads, and the next command's first read follows the
last read of the command before.

A refinement step of a w×h PU issues 9·⌈w/8⌉·⌈h/8⌉ blocks. Its first block
needs four row groups of each of its C segment columns (C is 1 for
w ≤ 16 and 2 otherwise, and three groups when h = 4, where G = 3), so it is issued in cycle 5 + C·min(4, G). Later bands never
wait for the loader, because a band takes at least nine cycles and needs
two more groups per column. The second segment column adds a fill. The
walker is busy for 9·⌈w/8⌉·⌈h/8⌉ + C cycles per step, which is the interval
between the results of steps sent back to back, because the loader reads
the next step's area in the meantime. On an idle engine ``refine_valid_o``
comes 9·⌈w/8⌉·⌈h/8⌉ + C + C·min(4, G) + 17 cycles after the command is
accepted, and ``stat_valid_o`` one cycle later.

.. list-table:: Refinement step cycles (``make test-unit-fme``)
   :header-rows: 1

   * - PU (w×h)
     - SATD tiles per point
     - Area segments
     - Cycles per step
     - Command to ``refine_valid_o``
   * - 8×8
     - one 8×8
     - 4
     - 10
     - 31
   * - 8×4
     - two 4×4
     - 3
     - 10
     - 30
   * - 4×8
     - two 4×4
     - 4
     - 10
     - 31
   * - 16×16
     - four 8×8
     - 6
     - 37
     - 58
   * - 16×8
     - two 8×8
     - 4
     - 19
     - 40
   * - 8×16
     - two 8×8
     - 6
     - 19
     - 40
   * - 16×4
     - four 4×4
     - 3
     - 19
     - 39
   * - 16×12
     - twelve 4×4
     - 5
     - 37
     - 58
   * - 4×16
     - four 4×4
     - 6
     - 19
     - 40
   * - 12×16
     - twelve 4×4
     - 6
     - 37
     - 58
   * - 32×32
     - sixteen 8×8
     - 20
     - 146
     - 171
   * - 32×16
     - eight 8×8
     - 12
     - 74
     - 99
   * - 16×32
     - eight 8×8
     - 10
     - 73
     - 94
   * - 32×8
     - four 8×8
     - 8
     - 38
     - 63
   * - 32×24
     - twelve 8×8
     - 16
     - 110
     - 135
   * - 8×32
     - four 8×8
     - 10
     - 37
     - 58
   * - 24×32
     - twelve 8×8
     - 20
     - 110
     - 135

A block whose width or height is not a multiple of 8 is costed in 4×4 tiles,
so each of its 8×8 blocks goes through the core in 4×4 mode, with the
samples outside the PU equal and zero. A 16×12 PU is four blocks per point
and a 12×16 PU also four.

The skip check sends one ``FmeOpSatdLuma`` command per merge candidate for
the S×S CU. Each reads (S + 8)/4·C segments, so the loader takes 4, 6 and 20
cycles per candidate for S = 8, 16 and 32, and the walker less (two, five
and eighteen cycles), so candidates sent back to back leave their results
that many cycles apart. One candidate alone is limited by its reads:

* S = 8: the fill waits for two segments (cycle 7) and the block for four
  (cycle 9), so the result comes in cycle 23.
* S = 16: the first band's two blocks come in cycles 9 and 10, and the second
  band's in 11 and 12, once group 5 is in, so the result comes in cycle 26.
* S = 32: the bands of the first column wait for four more segments each
  and take cycles 13 and 14, 17 and 18, 21 and 22, 25 and 26. The second
  column has its fill in cycle 27 and its blocks in cycles 28 to 35, so the
  result comes in cycle 49.

.. list-table:: Skip check cycles (``make test-unit-fme``)
   :header-rows: 1

   * - CU (S×S)
     - Segments per candidate
     - One candidate, command to ``stat_valid_o``
     - Five candidates back to back, first command to last ``stat_valid_o``
   * - 8×8
     - 4
     - 23
     - 39
   * - 16×16
     - 6
     - 26
     - 50
   * - 32×32
     - 20
     - 49
     - 129

A prediction command reads G·C segments for luma and twice its chroma
groups for chroma, like any other command, and its beats leave at one per
cycle once their band is complete and every earlier command has sent its
result. The source CTU's luma is copied into the engine (32 reads) when the
S2 token changes or after a soft reset, and SATD and refinement blocks wait
for that copy.

SATD core
---------

alr_fme_satd takes one 8×8 source block and one 8×8 prediction block per
cycle, in raster order, and returns the SATD six cycles later. It has no
backpressure and no state besides its pipeline. In 4×4 mode the 8×8 input is
four independent 4×4 blocks, its quadrants, and the core returns each
quadrant's SATD4 and their sum. A caller with a smaller block fills the
unused positions with equal source and prediction samples, which adds
nothing.

.. list-table:: alr_fme_satd ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock and asynchronous active-low reset
   * - ``in_valid_i``
     - in
     - A block pair is presented
   * - ``in_4x4_i``
     - in
     - 4×4 mode for this pair
   * - ``in_tag_i``
     - in
     - ``TagW`` bits carried to ``out_tag_o``
   * - ``src_i``, ``pred_i``
     - in
     - ``blk8_t``: 64 samples, sample (x, y) at index 8·y + x
   * - ``out_valid_o``
     - out
     - Result valid, exactly ``SatdLatency`` (6) cycles after ``in_valid_i``
   * - ``out_tag_o``
     - out
     - Tag of the pair
   * - ``satd_o``
     - out
     - SATD8, or in 4×4 mode the sum of the four SATD4
   * - ``satd4_o``
     - out
     - In 4×4 mode, SATD4 of quadrants 0 to 3 (top left, top right, bottom
       left, bottom right), otherwise 0

The types and ``SatdLatency`` are in ``alr_fme_pkg``.

Verification
------------

``make test-unit-fme`` runs alr_fme against a C model of the filters and the
SATD written from HEVC and this page, with a behavioural ring B (data two
cycles after each request, junk past the window) and source port. Four phases
of 400 commands mix luma and chroma predictions, SATD commands and
refinement commands (a quarter of them, with either step) over every PU
shape of the CTU, including AMP, with vectors at every fraction in and out of
the window, at 8 and 10 bits. One phase has a refresh limit and one sends its
commands back to back. Every refinement result is compared point by point
with the model and must come exactly one cycle before its ``fme_stat_t``.
The testbench then sends four refinement steps of every PU shape back to
back and one alone, and one SATD command of each CU size alone and five back
to back, and checks the intervals and latencies of the two tables above,
which it computes from the rules of this page. A soft reset is then applied
in mid-traffic and 100 commands follow from the first cycle after it. The
test passes under Verilator and under the simulator.

The same testbench drives a second alr_fme_satd alone with 3,000 random,
checkerboard, flat and near-flat pairs at 8 and 10 bits, switching between the
8×8 and 4×4 modes from one pair to the next, and checks ``satd_o``,
``satd4_o`` and the tag against the C model.
