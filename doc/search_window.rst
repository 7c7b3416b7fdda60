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
of the chosen chroma component.

alr_fme reads whole segments, so a ring B request near the right or bottom
edge of the window reaches past it. For example, the chroma block of an 8×8
PU whose taps end on chroma row 35 is read as two segments from row 29, and
the second one also covers row 36. Samples past the edge are read as follows:

* a row below the last window row (luma y ≥ 72, chroma y ≥ 36) returns zero;
* a column group that holds no column of the window in the plane read (a
  group offset past ``(phase + 103) >> 3`` in luma or ``(phase/2 + 51) >> 2``
  in chroma, with ``phase = win_x & 7``) returns zero;
* the other samples of a group that the window only partly covers return
  the picture samples of that group as given above.

alr_fme gives these samples a nonzero weight only in outputs that it drops,
and meets them elsewhere with zero taps (Interpolation and SATD), so they
never reach a prediction or a cost. They read as zero, rather than as
whatever the ring holds, because those ring rows may not have been written
since reset and a four-state simulation would carry their unknown values
through the zero taps. Ring A requests stay inside the window.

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
14 of them. Each ring is a circle of slots, one group per slot, and the rows
of a slot form a circle too:

====== ===== ================== ===================================
Ring   Slots Luma rows per slot Chroma rows per slot (Cb and Cr)
====== ===== ================== ===================================
A      30    84                 none
B      48    96                 48
====== ===== ================== ===================================

A slot holds ``72 + k·D`` luma rows and ``36 + k·D/2`` chroma rows, where
``D`` = 12 is the largest vertical move that keeps rows and ``k`` is the
number of windows that a ring holds after its oldest one (1 in ring A, which
holds the windows of S1 and S0, and 2 in ring B, which holds those of S2, S1
and S0). A window occupies a contiguous run of slots and, in each of them,
the 72 luma rows (36 chroma rows) that follow its first ring row. Window row
``y`` of a window whose first luma ring row is ``r`` lies in ring row
``(r + y) mod (72 + k·D)``, and chroma row ``y`` in chroma ring row ``(c + y)
mod (36 + k·D/2)`` for the window's first chroma ring row ``c``. Readers keep
window coordinates, and the ring adds the first ring row of the oldest window
to each request.

Window reuse
~~~~~~~~~~~~

Every window is compared with the window allocated just before it. The new
window ``(win_x, win_y)`` reuses the previous window ``(px, py)`` when all of
these hold:

* both lie in the same picture, and the previous window is still unreleased
  in both rings;
* its first group lies inside the groups of the previous window, that is
  ``px >> 3 ≤ win_x >> 3 ≤ (px + 103) >> 3``, and its last group is not
  before the previous window's last one, ``(win_x + 103) >> 3 ≥ (px + 103) >>
  3``;
* it moves by at most ``D`` rows, ``|win_y − py| ≤ 12``;
* at the allocation ring A holds at most one window and ring B at most two.

The condition on the last group keeps every run of slots ending with its
window's last group. It fails only for a window of 13 groups after one of 14
with the same first group, which is fetched whole. The last condition holds
in normal operation, because alr_ime and alr_md release each window in the
slot in which they finish with it. Any other window is a
whole reload: it is fetched entirely into a fresh run of slots at the write
pointer, with first ring rows 0.

A reusing window starts in the slot of its first group inside the previous
window's run, appends slots for its new groups, and takes the first ring rows

.. code-block:: c

   m  = win_y - py;                   /* luma move, -12..12 */
   mc = (win_y >> 1) - (py >> 1);     /* chroma move, -6..6 */
   r  = (r_prev + m)  mod (72 + k*12);
   c  = (c_prev + mc) mod (36 + k*6);

with the mathematical modulo (a result from 0 to the row count minus one).
The fetch then reads:

* the rows that the move adds, over all groups of the window: luma window
  rows ``72 − m`` to 71 when ``m > 0`` and rows 0 to ``−m − 1`` when ``m <
  0``, chroma rows ``36 − mc`` to 35 or 0 to ``−mc − 1`` likewise;
* every other row for the new groups only, from the group after the previous
  window's last one up to the window's last group.

Nothing else is read. For example, with ``win_x = 121``, ``win_y = 51``
(groups 15 to 28) followed by ``win_x = 150``, ``win_y = 53`` (groups 18 to
31), the move is ``m = 2`` and ``mc = 26 − 25 = 1``. Luma rows 70 and 71 and
chroma row 35 are read over groups 18 to 31, and the other 70 luma and 35
chroma rows over groups 29 to 31. A whole reload of the same window reads 108
rows over 14 groups.

Reuse changes which reads are made, never what the readers see.

The windows that share a slot were allocated one after the other, each
reusing the one before, and at most ``k + 1`` of them are live. Each moved by
at most ``D`` rows, so together they span at most ``72 + k·D`` ring rows and
none of them wraps onto another's rows. A reusing window can read again a row
that an older window of the same run still holds (after a move up and then
down). It then writes the same picture row of the same group into the same
ring row, so the older window's samples do not change.

In IDR pictures the window is placed and allocated as usual, but none of its
rows are fetched, because alr_ime skips the search and alr_md codes every CU as
intra. Nothing of the reference picture is read in an IDR picture (alr_fetch
page, Work in S0), and ring reads of an IDR window return undefined data.

Each ring keeps a write pointer (the slot after the newest run) and release
pointers for slots and rows (the first slot and the first ring rows of the
oldest unreleased window). ``ringa_release`` and ``ringb_release`` retire the
oldest window, so the next window's first slot and rows become the release
pointers, and the slots up to the start of the next window become free.
alr_fetch allocates a new run only when it is shorter than the number of free
slots, and writes only into the newest window: any row of its new slots, and
the rows that its move adds in the slots it shares with the window before it.
One slot therefore always stays free, the ring is never full, and a write
pointer equal to the release pointer always means an empty ring. The ring
asserts this on every allocation (``alloc_fits``, and ``alloc_rows_fit`` for
the reuse conditions above), and the ring proofs (Formal proofs, Search ring)
assume exactly this allocation rule. Two windows of 14 groups take 28 of ring
A's 30 slots and three take 42 of ring B's 48, so allocation never waits in a
full-size picture.

The slots are spread over slot banks (``slot mod 5`` in ring A, ``slot mod
8`` in ring B) and 4 row banks (``ring row mod 4``) of single-port RAM, with
80-bit words of 8 samples. Ring rows are counted from the first luma row of a
slot, and the chroma rows of ring B follow the 96 luma rows. Every row count is
a multiple of 4, so a ring B read of four consecutive rows uses all four row
banks also where it wraps. A ring A read uses all 5 slot banks of one row bank and a
ring B read 4 (luma) or 7 (chroma) slot banks of all four row banks. The
reader always wins. Each slot bank has its own write queue (4 entries in
ring A, 16 in ring B), which writes its oldest entry in any cycle when the
reader leaves that bank alone. Consecutive groups of a row go to different
slot banks, so even a reader that reads every cycle only delays the fill a
little (see the budget in the alr_fetch page). Ring B's queues were made deeper
while alr_fme read every refinement point on its own and could hold the same
four to seven slot banks for hundreds of cycles. With 4 entries the fill then stopped on the
first group for such a bank, for up to 323 cycles of a slot. In ring A a
write also goes through while the reader uses the other RAM of its slot bank
(Architecture, RAM macros).

We chose ``D`` from the RAM macros. Ring A pairs its row banks, so each of its
10 RAMs holds 6 slots of half the rows, ``3·(72 + D)`` words, and ring B's 32
RAMs hold ``6·(108 + 3·D)/4`` words. With ``D`` = 12 these are 252 and 216
words, so every ring RAM is still one 256-word macro of 128 bits, 42 macros as
before rows became circular. ``D`` must be a multiple of 4 (see above), and
``D`` = 16 would take 264 words in ring A and double its macros. A move of
``m`` rows reads ``|m|`` luma and ``|mc|`` chroma rows of the window instead of
108 rows, 42 beats instead of 1,512 in P010 for ``m`` = 2 without new groups.

A request addresses the oldest unreleased window, also in the cycle in which
that window's release pulse arrives. Requests made with no window in the ring
return undefined data and fire an assertion. In simulation the ring also tags
every entry it writes with its window chain (a fresh window and the windows
that reuse it one after another) and its picture row within that chain, and
asserts on every RAM read that the entry holds the requested row of the
oldest window (``read_current_window``). Chains that get no write, those of
IDR pictures, are left out of the check.

Read throughput
---------------

A whole reload is the longest work of S0. In P010 it reads 1,512 window
beats, and the source CTU, its above line, the co-located motion and the ROI
row add at most 209 more, 1,721 beats (alr_fetch page, Budget). At read
latency 150 S0 then takes about ``170 + 1721/t`` cycles when the read channel
delivers ``t`` beats per cycle averaged over the CTU. With one beat per cycle
this is about 1,900 cycles, within the S0 budget of 2,400. A whole P010
reload still closes its slot of 3,200 cycles when the read channel delivers
at least 0.6 beats per cycle (3 beats in every 5 cycles) over the CTU at
read latency 150, which gives about 3,040 cycles. NV12 needs fewer beats
(865) for the same groups, and the unpacker's one group per cycle then
bounds S0 down to 0.5 beats per cycle.

The top-level memory model takes this limit as ``read_rate = 3/5`` with
``read_latency_min`` and ``read_latency_max`` at 150 in ``make
test-top-reload_jump_p010_192x96``, whose CTU columns move 28 rows apart, so
the windows of the second CTU row of each P picture are fetched whole. There
S0 took up to 3,033 cycles and the longest slot 3,034. Below the limit a whole
reload can make its slot longer than 3,200 cycles.

