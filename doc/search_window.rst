Search window
=============

Every CTU gets its own search window in the reference picture, a block of
104×72 luma samples with the matching 52×36 samples of Cb and Cr. alr_fetch
places it around a predictor built from the integer vectors of the CTU row
above, fetches it into both search rings in S0, and the readers (alr_ime on
ring A, the S2 engines on ring B) address it with window-relative coordinates.
This page gives every rule a C model needs to reproduce the window origin, the
predictor and the samples seen through the ring ports.

All positions below are in luma samples unless they say otherwise. ``W`` and
``H`` are the picture width and height of the active configuration (multiples
of 8), ``cx`` and ``cy`` the CTU column and row, and ``n`` its coding index.
Divisions written ``>>`` are arithmetic shifts, so they round toward minus
infinity for negative values.

Predictor
---------

alr_ime returns, for every CTU in S1, the vector of its 32×32 2N×2N partition
(``res.ctu_mv``, quarter samples). That vector is always a whole-sample vector,
and alr_fetch keeps its integer part (``mv >> 2`` per component) per CTU column,
for the current and the previous CTU row.

The predictor of CTU ``n`` uses up to three neighbours in the row above:

=============  ============  ==================================
Neighbour      Position      Usable only when
=============  ============  ==================================
above-left     (cx−1, cy−1)  ``cx > 0``
above          (cx, cy−1)    the picture has 2 or more CTU columns
above-right    (cx+1, cy−1)  ``cx+1 < cols`` and 3 or more columns
=============  ============  ==================================

In every case the neighbour must also lie in row ``cy−1 ≥ 0`` of the same
picture, and the picture must not be an IDR picture. The column conditions
follow from "coding index at most n−2" in raster order, because those CTUs have
finished S1 before S0 of CTU ``n`` starts. A neighbour whose vector has not
arrived in the current frame is not usable either, which does not happen in
normal operation.

With the usable neighbours, taken per component (x and y separately):

* three usable: the median of the three values;
* two usable: their mean rounded toward zero, that is ``(a+b)/2`` with C
  integer division (``(−3 + 0)/2 = −1``);
* one usable: its value;
* none, and in every IDR picture: zero.

The predictor is then clamped so that the window stays inside the picture
extended by 64 samples on every side:

.. code-block:: c

   pmv_x = clamp(pred_x, -28 - 32*cx, W - 4  - 32*cx);
   pmv_y = clamp(pred_y, -44 - 32*cy, H + 12 - 32*cy);

``clamp(v, lo, hi)`` applies the lower bound first, then the upper one. In a
CTU of the refreshed area (see Intra refresh below) the horizontal predictor
is clamped once more, so that the whole window stays left of the refresh
limit, and the left picture bound is applied last because it must win:

.. code-block:: c

   if (refresh_limited)
     pmv_x = max(min(pmv_x, refresh_limit_x - 68 - 32*cx), -28 - 32*cx);

The window's rightmost column is ``32*cx + pmv_x + 67``, so the first bound
keeps it below ``refresh_limit_x``. Only for ``refresh_col`` = 1 (CTU column
0 refreshed) does the left bound win. The window then reaches past the limit,
and alr_ime leaves out the points that cross it (Integer motion search,
Search points).

``ctu_info_t.pmv`` carries the clamped predictor in quarter samples
(``4*pmv_x``, ``4*pmv_y``).

Intra refresh
-------------

Column intra refresh sweeps a band of ``refresh_width`` CTU columns across the
picture, one band position per P picture, so that a decoder that starts in the
middle of the stream, or has lost part of it, holds a correct picture once the
band has crossed. The band position ``refresh_col`` and the width come from
the active configuration (Interface specification, Picture sequence). Refresh
is active in a P picture when ``refresh_width`` is not zero, and it never
applies to IDR pictures.

With refresh active, every CTU of a P picture falls in one of three areas:

.. list-table::
   :header-rows: 1

   * - Area
     - CTU columns
     - Coding
   * - refreshed area
     - ``cx < refresh_col``
     - inter or intra, with every reference read kept left of the refresh
       limit
   * - band
     - ``refresh_col ≤ cx < refresh_col + refresh_width``
     - intra only
   * - unrefreshed area
     - ``cx ≥ refresh_col + refresh_width``
     - no constraint

The band of a P picture starts where the previous band ended, until it wraps
to column 0 (Interface specification). The refreshed area of the current
picture is therefore made of the bands of earlier pictures since the last IDR
or wrap, and in the reference picture the same columns ``cx < refresh_col``
were either band or refreshed area. When the band is at column 0 there is no
refreshed area. The property holds only when ``GOP.REFRESH_WIDTH`` changes
together with an IDR, because a band that starts after pictures coded without
refresh has no refreshed columns to its left.

For example, with 8 CTU columns and a width of 2, the P pictures after an IDR
place the band at columns 0, 2, 4 and 6. In the third of them the band is
columns 4 and 5, columns 0 to 3 are refreshed and refer only to columns 0 to
3 of the previous picture, less the margin below, and columns 6 and 7 are
free.

The refresh limit
~~~~~~~~~~~~~~~~~

In the reference picture, the last columns of the refreshed area are not
clean even though they were coded from clean data. Deblocking of the vertical
edge at ``x = 32*refresh_col`` reads four luma samples on each side and
changes up to three on the refreshed side, from samples of the unrefreshed
CTU beside it, and SAO's edge classes then reach one sample further. Four
luma columns (two chroma columns) next to that edge can therefore differ in a
decoder that holds other samples on the unrefreshed side. We keep a margin of
8 luma columns, a whole column group, so every reference read of a refreshed
CTU stays at least 8 columns inside the area:

.. code-block:: c

   refresh_limit_x = 32*refresh_col - 8;   /* first column that may not be read */

A luma reference block with its taps may read columns up to
``refresh_limit_x − 1`` = ``32*refresh_col − 9``, and a chroma block with its
taps up to chroma column ``16*refresh_col − 5``. The limit applies to every
read of the reference picture by a refreshed CTU: the integer search points
of alr_ime, the fractional points, merge candidates and motion compensation
of alr_fme (Interpolation and SATD, Reference block and window, whose checks
count the interpolation taps whether or not the fraction needs them), and
through them every vector the CTU codes. The motion field is never filtered,
so the co-located motion rule of the Merge and AMVP page uses the edge
``32*refresh_col`` itself.

``ctu_info_t`` carries the result for each CTU. alr_fetch sets the fields in
S0 from the active configuration:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``refresh_limited``
     - refresh active and ``cx < refresh_col``
   * - ``refresh_limit_x``
     - ``32*refresh_col − 8`` when ``refresh_limited`` is set, otherwise 0
   * - ``in_refresh_band``
     - refresh active and ``refresh_col ≤ cx < refresh_col + refresh_width``
   * - ``refresh_edge``
     - ``in_refresh_band`` set, ``cx = refresh_col + refresh_width − 1``,
       ``cx + 1 < cols`` and ``cy > 0``: the last band column, whose
       above-right CTU lies in the unrefreshed area

alr_md codes every CU of a band CTU as intra with the rough search's split
(Mode decision, CU walk), and the rough search keeps the CUs of an edge CTU
away from the above-right samples of the unrefreshed area (Rough intra
search, Intra refresh).

Window placement
----------------

.. code-block:: c

   win_x = 32*cx + pmv_x - 36;     /* -64 <= win_x <= W - 40 */
   win_y = 32*cy + pmv_y - 20;     /* -64 <= win_y <= H - 8  */
   cwin_x = win_x >> 1;            /* chroma origin */
   cwin_y = win_y >> 1;

The 65×33 integer search points (±32 across, ±16 down around the predictor)
with their 32×32 blocks cover window columns 4 to 99 and rows 4 to 67. The
other 4 samples on each side are the margin the 8-tap interpolation needs.

For example, CTU (5, 2) with predictor (−3, 7) has ``win_x = 160 − 3 − 36 =
121`` and ``win_y = 64 + 7 − 20 = 51``. Its chroma window starts at (60, 25).

Samples and padding
-------------------

The reference picture is the reconstruction of the previous frame, read at
``ref_y_base`` and ``ref_c_base`` with ``rec_stride``. Samples outside the
picture repeat the nearest edge sample, so the ring ports return

.. code-block:: c

   luma(x, y)        = Y [clamp(win_y + y, 0, H-1)][clamp(win_x + x, 0, W-1)];
   chroma(c, x, y)   = C[c][clamp(cwin_y + y, 0, H/2-1)][clamp(cwin_x + x, 0, W/2-1)];

for window coordinates ``0 ≤ x < 104``, ``0 ≤ y < 72`` (luma) and ``0 ≤ x <
52``, ``0 ≤ y < 36`` (chroma). Samples are 10 bits wide. An NV12 sample is
stored as its 8-bit value, a P010 sample as bits 15:6 of its 16-bit word.

A ring A request (x, y) returns luma samples x to x+32 of row y. A ring B
request returns rows y to y+3, each with the 24 samples x to x+23, of luma or
of the chosen chroma component. Samples past the window edges (x+32 > 103 on
ring A, and so on) are undefined.

Bounds of coded vectors
-----------------------

A vector is coded only when alr_fme found its reference block, with the
interpolation taps, inside the window (Interpolation and SATD, Reference
block and window). Candidates out of the window are dropped in every path of
the Mode decision page, the cycle guard's and the frame-bit guard's
included. Because the window lies inside the picture extended by 64 luma
samples on every side (32 chroma samples), every inter PU keeps its reads
inside that padding. For a PU at picture position (x, y) with w×h luma
samples and the vector mv in quarter samples, the taps being counted
whatever the fraction is:

.. code-block:: c

   x + (mv.x >> 2) - 3 >= -64;      x + (mv.x >> 2) + w + 3 <= W + 63;
   y + (mv.y >> 2) - 3 >= -64;      y + (mv.y >> 2) + h + 3 <= H + 63;
   x/2 + (mv.x >> 3) - 1 >= -32;    x/2 + (mv.x >> 3) + w/2 + 1 <= W/2 + 31;
   y/2 + (mv.y >> 3) - 1 >= -32;    y/2 + (mv.y >> 3) + h/2 + 1 <= H/2 + 31;

In a CTU with ``refresh_limited`` set, the last luma and chroma columns read
also lie left of the refresh limit:

.. code-block:: c

   x + (mv.x >> 2) + w + 3 < refresh_limit_x;
   2*(x/2 + (mv.x >> 3) + w/2 + 1) + 1 < refresh_limit_x;

For example, a 16×16 PU at (32, 48) of a refreshed CTU with ``refresh_col``
= 2 (limit 56) may have mv.x up to 19, whose last luma read with the taps is
column 32 + 4 + 16 + 3 = 55. The chroma rule alone would allow 23. Every
top-level test checks these bounds on the decision traces of the model and
the RTL.

Ring organisation
-----------------

Both rings store the window in column groups of 8 luma columns aligned to the
picture (group ``g`` holds columns ``8g`` to ``8g+7``, and ``g`` is negative
left of the picture). Group ``g`` also holds chroma columns ``4g`` to ``4g+3``
in ring B. A window uses groups ``win_x >> 3`` to ``(win_x + 103) >> 3``, 13 or
14 of them. Each ring is a circle of slots, one group per slot: ring A has 30
slots of 72 luma rows, ring B 48 slots of 72 luma rows and 36 rows of
interleaved Cb and Cr.

A window occupies a contiguous run of slots. When the window of the next CTU
has the same ``win_y`` and its first group lies inside the groups of the
previous window, the overlapping groups are reused and only the groups after
the previous window's last one are fetched and appended. Otherwise the whole
window is fetched into a fresh run starting at the write pointer. Reuse also
requires the previous window to be still unreleased in both rings, and never
crosses frames. For example, with ``win_x = 121`` (groups 15 to 28) followed by
``win_x = 150`` (groups 18 to 31) at the same ``win_y``, only groups 29 to 31
are fetched.

Reuse changes which reads are made, never what the readers see.

In IDR pictures the window is placed and allocated as usual, but none of its
rows are fetched, because alr_ime skips the search and alr_md codes every CU as
intra. Nothing of the reference picture is read in an IDR picture (alr_fetch
page, Work in S0), and ring reads of an IDR window return undefined data.

Each ring keeps a write pointer (the slot after the newest run) and a release
pointer (the first slot of the oldest unreleased window). ``ringa_release``
and ``ringb_release`` retire the oldest window, and its slots up to the start of
the next window become free. alr_fetch allocates a new run only when it is
shorter than the number of free slots, and writes only into the slots of that
run, so a slot between the release pointer and the write pointer is never
overwritten. One slot therefore always stays free: the ring is never full, and
a write pointer equal to the release pointer always means an empty ring. The
ring asserts this on every allocation, and the ring proofs (Formal proofs,
Search ring) assume exactly this allocation rule. In normal operation ring A
holds the windows of S1 and S0 and ring B those of S2, S1 and S0. Two windows
of 14 groups take 28 of ring A's 30 slots and three take 42 of ring B's 48, so
allocation never waits in a full-size picture.

The slots are spread over slot banks (``slot mod 5`` in ring A, ``slot mod
8`` in ring B) and 4 row banks (``row mod 4``) of single-port RAM, with 80-bit
words of 8 samples. A ring A read uses all 5 slot banks of one row bank and a
ring B read 4 (luma) or 7 (chroma) slot banks of all four row banks. The
reader always wins. Each slot bank has its own write queue (4 entries in
ring A, 16 in ring B), which writes its oldest entry in any cycle when the
reader leaves that bank alone. Consecutive groups of a row go to different
slot banks, so even a reader that reads every cycle only delays the fill a
little (see the budget in the alr_fetch page). Ring B's queues are deeper
because alr_fme refines one PU at a time and can hold the same four to seven
slot banks for hundreds of cycles. With 4 entries the fill then stopped on the
first group for such a bank, for up to 323 cycles of a slot. In ring A a write also goes through while the reader uses
the other RAM of its slot bank (Architecture, RAM macros).

A request addresses the oldest unreleased window, also in the cycle in which
that window's release pulse arrives. Requests made with no window in the ring
return undefined data and fire an assertion.
