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

``clamp(v, lo, hi)`` applies the lower bound first, then the upper one. The
refresh limit is not applied yet, so ``refresh_limited``, ``refresh_limit_x``
and ``in_refresh_band`` of ``ctu_info_t`` are always zero.

``ctu_info_t.pmv`` carries the clamped predictor in quarter samples
(``4*pmv_x``, ``4*pmv_y``).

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

Ring organisation
-----------------

Both rings store the window in column groups of 8 luma columns aligned to the
picture (group ``g`` holds columns ``8g`` to ``8g+7``, and ``g`` is negative
left of the picture). Group ``g`` also holds chroma columns ``4g`` to ``4g+3``
in ring B. A window uses groups ``win_x >> 3`` to ``(win_x + 103) >> 3``, 13 or
14 of them. Each ring is a circle of slots, one group per slot: ring A has 32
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
intra. Ring reads of an IDR window return undefined data.

Each ring keeps a write pointer (the slot after the newest run) and a release
pointer (the first slot of the oldest unreleased window). ``ringa_release``
and ``ringb_release`` retire the oldest window, and its slots up to the start of
the next window become free. alr_fetch allocates a new run only when it fits in
the free slots, and writes only into the slots of that run, so a slot between
the release pointer and the write pointer is never overwritten. A run must leave
at least one slot free, so the ring is never full and a write pointer equal to
the release pointer always means an empty ring. Two windows of 14 groups take
28 of ring A's 32 slots and three take 42 of ring B's 48, so the rule never
delays a full-size picture. In normal
operation ring A holds the windows of S1 and S0 and ring B those of S2, S1 and
S0, 42 slots at most, so allocation never waits.

The slots are spread over 8 slot banks (``slot mod 8``) and 4 row banks (``row
mod 4``) of single-port RAM, with 80-bit words of 8 samples. A ring A read
uses 5 slot banks of one row bank and a ring B read 4 (luma) or 7 (chroma) slot
banks of all four row banks. The reader always wins. Each slot bank has its own
4-entry write queue, which writes its oldest entry in any cycle when the reader
leaves that bank alone. Consecutive groups of a row go to different slot banks,
so even a reader that reads every cycle only delays the fill a little (see the
budget in the alr_fetch page).

A request addresses the oldest unreleased window, also in the cycle in which
that window's release pulse arrives. Requests made with no window in the ring
return undefined data and fire an assertion.
