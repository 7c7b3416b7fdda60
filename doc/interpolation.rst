Interpolation and SATD
======================

alr_fme is the S2 engine that makes inter predictions from search ring B and
costs them against the source. It serves one ``fme_cmd_t`` after another for
alr_md: the luma prediction of a block, the chroma prediction of the co-sited
Cb and Cr blocks, or only the SATD of the luma prediction against the source.
The SATD core inside it, alr_fme_satd, is also instantiated by alr_md for the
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
command is offered, and for as long as a command is offered or running. A
refinement command needs them after it has been accepted, because each of
its nine points is checked against the window when that point is issued.
alr_md meets this, because its first command comes several cycles after the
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
every combination of fractions.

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
ones are still in the interpolator. Results leave in command order, and the
beats of a prediction command wait until every earlier command has sent its
result, so a prediction right after a SATD command waits for that SATD to
leave the SATD cores.

The engine reads ring B in segments of four rows by 24 samples, one segment
per cycle, and filters sixteen columns of four rows per segment. A w×h luma
block takes ⌈w/16⌉·(h/4 + 2) reads, and each chroma block ⌈h/8⌉ + 1 reads,
for Cb and again for Cr. A 16×16 block therefore takes 6 cycles and an 8×8
block 4, so one 8×8 block per cycle is reached only on blocks 16 or more
samples wide. A command outside the window takes one cycle. The prediction
output carries at most one beat per cycle. The source CTU's luma is copied
into the engine (32 reads) when the S2 token changes or after a soft reset,
and SATD and refinement commands wait for that copy.

A refinement command is served as its nine points one after another, from
point 0 to point 8, through the same interpolator and SATD cores as every
other command. Each point in the window takes the reads of a w×h luma block,
and each point outside it one cycle, so a command whose nine points are all
in the window takes 9·⌈w/16⌉·(h/4 + 2) cycles, and the next command is
accepted in its last cycle. The first ``refine_valid_o`` comes 16 cycles
after the last cycle of the command's last point, so an idle engine answers
a refinement 9·⌈w/16⌉·(h/4 + 2) + 16 cycles after accepting it, and its
``fme_stat_t`` one cycle later. The table gives these figures for every PU
shape with all nine points in the window, as measured by
``make test-unit-fme``. They are the most a refinement can take, because a
point outside the window only shortens it.

.. list-table:: Refinement cycles with all nine points in the window
   :header-rows: 1

   * - PU (w×h)
     - SATD tiles per point
     - Cycles per command
     - Command to ``refine_valid_o``
   * - 8×8
     - one 8×8
     - 36
     - 52
   * - 8×4
     - two 4×4
     - 27
     - 43
   * - 4×8
     - two 4×4
     - 36
     - 52
   * - 16×16
     - four 8×8
     - 54
     - 70
   * - 16×8
     - two 8×8
     - 36
     - 52
   * - 8×16
     - two 8×8
     - 54
     - 70
   * - 16×4
     - four 4×4
     - 27
     - 43
   * - 16×12
     - twelve 4×4
     - 45
     - 61
   * - 4×16
     - four 4×4
     - 54
     - 70
   * - 12×16
     - twelve 4×4
     - 54
     - 70
   * - 32×32
     - sixteen 8×8
     - 180
     - 196
   * - 32×16
     - eight 8×8
     - 108
     - 124
   * - 16×32
     - eight 8×8
     - 90
     - 106
   * - 32×8
     - four 8×8
     - 72
     - 88
   * - 32×24
     - twelve 8×8
     - 144
     - 160
   * - 8×32
     - four 8×8
     - 90
     - 106
   * - 24×32
     - twelve 8×8
     - 180
     - 196

A block whose width or height is not a multiple of 8 (8×4, 4×8 and the AMP
shapes 16×4, 16×12, 4×16 and 12×16) is cut into 4×4 tiles, four rows of
which come from each segment, while 32×8, 32×24, 8×32 and 24×32 are cut into
8×8 tiles from pairs of segments. A point outside the window goes through
the SATD cores as one empty tile, so every point leaves the cores in order.

The nine points are read and filtered separately, so the reference rows
that neighbouring points share are read from ring B up to nine times, and a
PU narrower than 16 samples leaves half of the interpolator idle. Reading the
reference once and filtering it into the half- or quarter-sample grid would
cut both, and is not built yet.

The engine only reads ring B at segment starts inside the window, but the
last rows or columns of a segment can lie past the window edge (row 72 or
column 104 and beyond). Their data is never used.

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
The testbench then sends one refinement of every PU shape alone and four back
to back, checks that results leave at the rate commands are accepted, and
prints the cycles of the table above. A soft reset is then applied in
mid-traffic and 100 commands follow from the first cycle after it. The test
passes under Verilator and under the simulator.

The same testbench drives a second alr_fme_satd alone with 3,000 random,
checkerboard, flat and near-flat pairs at 8 and 10 bits, switching between the
8×8 and 4×4 modes from one pair to the next, and checks ``satd_o``,
``satd4_o`` and the tag against the C model.
