Loop filter
===========

alr_lf is stage S3. It deblocks the reconstruction that alr_md leaves in its
two banks, collects SAO statistics of the deblocked samples against the
source, chooses the SAO parameters of the CTU, applies SAO and writes the
result to memory in the source format. The SAO parameters go to alr_cabac
through the SAO bank of the token.

Operation
---------

For every CTU we build a work store that holds the CTU and the samples it
needs from its neighbours. Luma covers CTU-relative rows and columns −6 to 31
and chroma covers −4 to 15:

* the CTU itself (32×32 luma, 16×16 for each chroma component), read from the
  reconstruction bank of the token,
* the six luma lines (four chroma lines) above the CTU from the line buffer,
  covering the CTU width plus four luma columns (two chroma columns) to the
  left,
* the six luma columns (four chroma columns) at the right of the previous CTU,
  kept in the work store from the previous CTU, including their lines above.

The work store is made of register files, as its section below describes.

The CTU is then processed in six steps.

1. Load. The five line-buffer words are read first. The 64 reconstruction
   rows (32 luma, 16 Cb, 16 Cr) follow. A luma row, or a Cb row with the Cr
   row of its line, goes into the store as four pairs of words, so these
   reads are four cycles apart.
2. Vertical edges. Every vertical edge of the CTU on the 8×8 luma grid
   (x = 0, 8, 16, 24 relative to the CTU) is filtered for the 32 CTU lines, and
   the chroma edges at chroma x = 0 and 8 for the 16 chroma lines. The edge at
   x = 0 reaches into the columns kept from the previous CTU.
3. Horizontal edges. Every horizontal edge at y = 0, 8, 16, 24 is filtered,
   for the columns from four luma columns left of the CTU up to column 27 of
   the CTU. The last three columns of a CTU still change when the next CTU
   filters its left edge, and the decision for columns 28 to 31 reads column
   31, so horizontal filtering of those four columns waits for that CTU. The
   last CTU of a row has no right neighbour and finishes its own columns. The
   edge at y = 0 reaches into the line-buffer lines.
4. SAO statistics. The source rows of the CTU are read from the source bank
   and compared with the deblocked work store, eight samples per cycle.
5. SAO choice. The offsets, types and merge flags are chosen from the
   statistics and written to the SAO bank of the token.
6. Write-back. The line buffer gets the CTU's bottom lines and SAO
   parameters for the row below, one word per cycle. Then SAO is applied to
   every sample whose deblocked neighbours are all final, as the rows go out
   to memory.

A luma edge segment (four lines) or a chroma segment (two lines) enters a
filter pipeline every cycle, and the vertical phase drains before the
horizontal phase starts, because horizontal decisions read vertically filtered
samples. Edges of one direction never share a sample that either of them
modifies, so segments in flight do not interfere.

Work store
----------

The work store is 24 register-file banks of 32 words of 40 bits, each one
fakeregfile_32x46 macro behind the RAM wrapper: 16 banks for luma and 8 for
chroma. A luma word holds four samples of one row. A chroma word holds two
Cb samples of one row and the two Cr samples at the same place, in the order
Cb, Cb, Cr, Cr. Both kinds of row are ten words wide. We number the store
rows r = y + 6 for CTU-relative luma rows y = −6 to 31 and r = y + 4 for
chroma rows y = −4 to 15. Luma word w holds columns 4w − 8 to 4w − 5 (luma
columns −8 and −7 are kept but never used), and chroma word w holds columns
2w − 4 and 2w − 3.

=============  ===========================================================
Item           Rule
=============  ===========================================================
Luma bank      2·(r mod 8) + (w mod 2)
Chroma bank    16 + 2·(r mod 4) + (w mod 2)
Luma address   5·⌊r / 8⌋ + ⌊p / 2⌋ with the physical word p = (w + base) mod 10
Chroma         5·⌊r / 4⌋ + ⌊p / 2⌋
address
base           0 after reset, and 8 words further (base − 2 mod 10) at the
               start of every CTU's load
=============  ===========================================================

A CTU covers eight words of a row in both kinds, so moving the column origin
by eight words makes words 0 and 1 of a CTU the same words as words 8 and 9
of the CTU before, and the columns kept from the left CTU are never copied.
base is always even, so the bank of a word does not depend on it. Every
access reads or writes whole words:

.. list-table::
   :header-rows: 1
   :widths: 40 45 15

   * - Access
     - Words
     - Banks
   * - Vertical luma segment (x = 8e, lines 4s to 4s + 3)
     - luma words 2e + 1 and 2e + 2 of rows 4s to 4s + 3
     - 8
   * - Horizontal luma segment (y = 8e, columns 4t − 4 to 4t − 1)
     - luma word t + 1 of rows 8e − 4 to 8e + 3
     - 8
   * - Vertical chroma segment (x = 8e, lines 2m and 2m + 1)
     - chroma words 4e + 1 and 4e + 2 of rows 2m and 2m + 1
     - 4
   * - Horizontal chroma segment (y = 8e, columns 2t − 2 and 2t − 1)
     - chroma word t + 1 of rows 8e − 2 to 8e + 1
     - 4
   * - Reconstruction row, per cycle
     - words 2k + 2 and 2k + 3, k = 0 to 3
     - 2
   * - Line-buffer word k at the load
     - luma words 2k + 1 and 2k + 2 of rows −6 to −1, chroma words 2k + 1
       and 2k + 2 of rows −4 to −1
     - 20
   * - Line-buffer word k for the row below
     - luma words 2k + 1 and 2k + 2 of rows 26 to 31, chroma words 2k + 1
       and 2k + 2 of rows 12 to 15
     - 20
   * - Window row, per cycle
     - words 2k and 2k + 1, k = 0 to 4
     - 2

Word 10 of line-buffer word 4 lies right of the store and is skipped. The
rows of a segment fall in different row classes, so a segment reads its
words from different banks in one cycle, and the filter writes the same
words back whole (five cycles after the read for chroma, seven for luma).
Writing back samples that the filter did not change is safe because no two
segments of one direction and component share a word: luma and chroma edges
are eight samples apart, and the two-column horizontal chroma segments fall
on their own words. A chroma segment changes one component, and the samples
of the other component go back as they were read, carried beside the chroma
filter. That is safe because the Cb and Cr segments at one place are issued
at least 16 cycles apart (all Cb segments of a phase come before the Cr
segments).

Within an edge phase a segment is read in the cycle an earlier one is
written, always in other words, and the phases use the store one after
another (line-buffer words in load cycles 1 to 5, then the reconstruction
rows, the edge phases, the statistics, the line-buffer words and the
write-back). So no word is read in the cycle it is written. alr_lf_work
asserts that no bank port takes two requests in one cycle, and the RAM
wrapper asserts that no word is read while it is written.

Every read returns its data a cycle after the request. The segments, their
bS and their QpY enter the filters a cycle after their words are read, so a
luma segment comes back seven cycles after it was issued, inside the
eight-cycle drain of its phase. A chroma word needs the Cb and the Cr row of
its line, so the load reads a Cb row and then the Cr row of the same line,
and writes both in four cycles.

The statistics and the write-back see three rows around their current row,
luma or chroma, through a window (alr_lf_window) of three rows of 40 samples
in flops and a fill buffer. A row takes five cycles to read. The next row
starts to fill in the cycle the window moves down, and a reader waits at the
start of a row until the window holds its three rows. When a reader goes
from luma to chroma the window starts again with the first chroma rows.
Rows below the bottom of the store read as zero.

Deblocking rules
----------------

The filter is the HEVC deblocking process (ITU-T H.265, 8.7.2) for one slice
with ``slice_beta_offset_div2`` and ``slice_tc_offset_div2`` equal to 0 and
filtering across slice boundaries enabled. The output is the same as running
that process on the whole picture, all vertical edges first and then all
horizontal edges. With ``cfg.dbk_en`` clear no sample is changed.

The process takes its inputs from the edge data of alr_md (``dbk_edge_t``).

==========================  ===================================================
Input                       Source
==========================  ===================================================
bS of a vertical luma edge  ``bs_v[x8][seg]`` for the edge at x = 8·x8 of the
                            CTU and lines 4·seg to 4·seg + 3
bS of a horizontal edge     ``bs_h[y8][seg]`` for the edge at y = 8·y8 and
                            columns 4·seg to 4·seg + 3
QpY of each side            ``qp_y`` of the 8×8 block holding p0 and of the
                            block holding q0, in raster order in the CTU
==========================  ===================================================

A bS of 0 turns the segment off. In addition, the unit forces bS to 0 on the
left and top picture edges and for every edge or segment that starts outside
the picture, whatever the edge data says.

For luma, qPL is (QpQ + QpP + 1) >> 1 with an arithmetic shift, β comes from
Q = Clip3(0, 51, qPL) and tC from Q = Clip3(0, 53, qPL + 2·(bS − 1)), both
scaled by 1 << (BitDepth − 8). The decisions use lines 0 and 3 of the segment,
and the strong, weak and no-filter cases follow the standard.

Chroma (4:2:0) is filtered on the 8×8 chroma grid, which is the 16-sample luma
grid, and only where bS is 2. A chroma segment of four lines takes the bS of
the luma segment at twice its position, so chroma lines 4m to 4m + 3 of a
vertical edge use the luma segment 2m, and chroma columns 4m to 4m + 3 of a
horizontal edge use luma segment 2m. QpC comes from the 4:2:0 table with
qPi = (QpQ + QpP + 1) >> 1 and no chroma offsets, and tC from
Q = Clip3(0, 53, QpC + 2), scaled by the bit depth. Only p0 and q0 change.

QpY may be negative in Main 10 (down to −12). The averages use arithmetic
shifts and the clips above, so no other rule applies.

After step 3 of the CTU in column n and row r, every deblocked luma sample up
to column 32n + 27 and row 32r + 27 is final (up to 32n + 31 in the last CTU
of a row and up to 32r + 31 in the last CTU row), and so is every chroma
sample up to column 16n + 13 and row 16r + 13 (16n + 15 and 16r + 15 at the
same edges). Statistics and application below read only final samples.

SAO
---

SAO follows HEVC (ITU-T H.265, 8.7.3) with one set of parameters per CTU.
When ``cfg.sao_en`` is set, ``slice_sao_luma_flag`` and
``slice_sao_chroma_flag`` are both 1 and every CTU codes its SAO syntax. When
it is clear, every CTU's parameters are all zero (no merge, every component
off) and no sample is changed. A CTU whose edge data has ``sao_off`` set
(the frame-bit guard of the Rate control page acted in it) gets the same
all-zero parameters while SAO is on, and the rules below are skipped for it.
Later CTUs that merge with it copy those zero parameters. With ``cfg.dbk_en`` clear the rules below apply
unchanged to the reconstruction, which is then the deblocked picture.

In the rules below, BitDepth is ``cfg.bit_depth`` (8 for NV12, 10 for P010),
OffsetMax is (1 << (BitDepth − 5)) − 1 (7 in Main, 31 in Main 10) and the band
shift is BitDepth − 5. Sample values and offsets are used without any further
scaling, because BitDepth never exceeds 10.

Categories
~~~~~~~~~~

A sample belongs to band ``v >> (BitDepth − 5)`` (0 to 31), where v is its
deblocked value.

For edge offset, class e compares the sample with two neighbours a and b:

=====  ============  ==================  ==================
Class  Direction     a at (dx, dy)       b at (dx, dy)
=====  ============  ==================  ==================
0      horizontal    (−1, 0)             (1, 0)
1      vertical      (0, −1)             (0, 1)
2      135°          (−1, −1)            (1, 1)
3      45°           (1, −1)             (−1, 1)
=====  ============  ==================  ==================

With s = Sign(v − a) + Sign(v − b), the category is 1 for s = −2 (local
minimum), 2 for s = −1, 0 for s = 0, 3 for s = 1 and 4 for s = 2 (local
maximum). A sample whose neighbour a or b lies outside the picture has
category 0 in that class. a and b are deblocked values, never SAO outputs.

Statistics
~~~~~~~~~~

For each component and each category the unit keeps a count N and a sum
S = Σ (source − deblocked) over the counted samples: 32 band categories and
4 edge categories for each of the 4 classes, so 48 pairs per component.
Category 0 is not kept.

The counted samples of the CTU in column n and row r are its own samples at
CTU-relative positions (x, y) with

* 0 ≤ x ≤ 26 for luma and 0 ≤ x ≤ 12 for chroma, or up to 31 and 15 in the
  last CTU of a row,
* 0 ≤ y ≤ 26 for luma and 0 ≤ y ≤ 12 for chroma, or up to 31 and 15 in the
  last CTU row,
* inside the picture (luma x + 32n below ``cfg.width``, y + 32r below
  ``cfg.height``, chroma at half these sizes).

Every counted sample adds to its band and to one category of each edge class
(none where its category is 0). These are exactly the samples whose deblocked
value and 3×3 neighbourhood are final while the CTU is in S3. The samples of
the CTU beyond these limits get the CTU's SAO applied later like every other
sample, but they are not counted. For example, in a 1920×1080 Main picture
CTU 5 of row 10 counts luma columns 160 to 186 of lines 320 to 346, and the
CTUs of row 33 count lines 1056 to 1079.

Offset of one category
~~~~~~~~~~~~~~~~~~~~~~

All costs are integers in units of 1/64 of a squared sample error. The
lambda is λ = ``md_lambda``\ (q) from the Rate control page, the
mode-decision lambda with six fractional bits, at q = QpY + QpBdOffsetY,
where QpY is ``qp_y[0]`` of the CTU's edge data (the QpY of the 8×8 block at
the CTU's top-left corner) and QpBdOffsetY is 0 in Main and 12 in Main 10.

The bins of an offset magnitude m (truncated unary with cMax = OffsetMax) are
bins(m) = m + 1 for m below OffsetMax and OffsetMax for m = OffsetMax. The
cost of magnitude m in a category with count N and a non-negative sum T is::

    C(m) = 64·(N·m² − 2·m·T) + λ·bins(m)

and the chosen magnitude is the m in 0 to OffsetMax with the smallest
category cost (below), which is C(m) for an edge offset and includes the sign
bin for a band offset, the smallest m on a tie. The sign and T depend on the
category:

=====================  ==================  ====================================
Category               T                   Offset
=====================  ==================  ====================================
Edge, category 1 or 2  max(S, 0)           +m
Edge, category 3 or 4  max(−S, 0)          −m
Band                   abs(S)              +m when S ≥ 0, −m when S < 0
=====================  ==================  ====================================

A band offset also carries its sign bin, so its cost is C(m) + λ for m > 0
and C(0) for m = 0. We call the cost of the chosen magnitude, with the sign
bin for bands, the category cost. No divide is needed: the hardware walks m
from 0 to OffsetMax, adding 64·(N·(2m + 1) − 2T) + λ·(bins(m + 1) − bins(m))
to get the next cost.

Type of each component
~~~~~~~~~~~~~~~~~~~~~~

The offset cost of a component for each candidate type is:

=============  ==============================================================
Type           Offset cost
=============  ==============================================================
Off            0
Band           The smallest sum of the four category costs of bands p,
               (p + 1) & 31, (p + 2) & 31 and (p + 3) & 31 over p = 0 to 31,
               plus 5·λ for ``sao_band_position``. The band position is the
               smallest p that gives this sum.
Edge class e   The sum of the category costs of categories 1 to 4 of class e
=============  ==============================================================

The type bins are 1 for off, 2 for band and 4 for an edge class (2 for
``sao_type_idx`` and 2 for ``sao_eo_class``). Luma takes the type with the
smallest Jy = offset cost(Y) + λ·type bins. Cb and Cr share their type and
edge class, so chroma takes the type with the smallest
Jc = offset cost(Cb) + offset cost(Cr) + λ·type bins, with the type bins
counted once and each chroma component keeping its own band position. Both
choices go through the candidates in the order off, band, edge class 0, 1, 2,
3, and a later candidate replaces the one kept only if its cost is strictly
smaller.

Merge
~~~~~

The left CTU is available when the CTU is not the first of its row, and the
up CTU when it is not in row 0 (every row is a dependent slice segment of the
one slice of the picture, so both are in the slice). Their parameters are the
ones in effect for them, which for a merged CTU are those it copied. The
line buffer keeps the parameters of the row above.

With L and U equal to 1 for an available left and up CTU and 0 otherwise,
there are up to three candidates:

============  ==============================================================
Candidate     Cost
============  ==============================================================
New           Jy + Jc + λ·(L + U)
Merge left    64·D(left) + λ, only when L = 1
Merge up      64·D(up) + λ·(L + 1), only when U = 1
============  ==============================================================

D(P) is the distortion change of applying the parameters P to this CTU's
statistics, summed over the three components. A component that is off adds
0. A component with band position p and offsets o0 to o3 adds
N·oi² − 2·oi·S of band (p + i) & 31 for i = 0 to 3, and one with edge class e
adds N·oi² − 2·oi·S of category i + 1 of class e, with the offsets signed as
they are stored. The candidates are taken in the order new, merge left, merge
up, and a later one replaces the one kept only if its cost is strictly
smaller.

Every cost fits in 40 bits, signed.

Parameters
~~~~~~~~~~

The unit writes ``sao_param_t`` into ``sao_param[sao_bank]`` of the token
before it reports done, and alr_cabac reads it in S4.

=================================  ==============================================
Field                              Value
=================================  ==============================================
``merge_left``, ``merge_up``       1 for the chosen merge candidate, else 0
``comp[c].type_idx``               ``SaoOff``, ``SaoBand`` or ``SaoEdge``,
                                   component 0 luma, 1 Cb, 2 Cr
``comp[c].band_pos``               p for a band, else 0
``comp[c].eo_class``               e for an edge class, else 0
``comp[c].offset[i]``              The signed offset of band (p + i) & 31 or of
                                   edge category i + 1, all 0 for off
=================================  ==============================================

For a merged CTU the three ``comp`` fields are copies of the merged
neighbour's, so the record always holds the parameters in effect. Cr always
has the type and edge class of Cb.

Application
~~~~~~~~~~~

Every sample of a component with a type other than off gets the offset of its
band (when its band is one of the four from ``band_pos``) or of its edge
category in the component's class, and is clipped to 0 to
(1 << BitDepth) − 1. Edge categories are taken from the deblocked samples
around it, with category 0 wherever a neighbour lies outside the picture. A
sample uses the parameters of the CTU that contains it.

Write-back
----------

Each sample of the picture is written exactly once, by the CTU whose
processing makes its SAO output final, which needs the sample's deblocked
3×3 neighbourhood to be final. So the written region is the final deblocked
region of the CTU (the section on deblocking above) moved up and left by one
sample. For the CTU in column n and row r (luma picture coordinates):

==============  ================================================================
Bound           Luma rows and columns written
==============  ================================================================
First column    from 32n − 5, or from 0 when n = 0
Last column     up to 32n + 26, or to 32n + 31 for the last CTU of a row
First row       from 32r − 5, or from 0 when r = 0
Last row        up to 32r + 26, or to 32r + 31 in the last CTU row
==============  ================================================================

Chroma follows the same rule with columns from 16n − 3 to 16n + 12 and rows
from 16r − 3 to 16r + 12, extended to 16n + 15 and 16r + 15 in the last
column and row. Everything is also cut at the picture width and height, so
nothing outside the picture is written. For example, in a 1920×1080 picture
the CTU at column 5 of row 10 writes luma columns 155 to 186 of lines 315 to
346, and the CTUs of row 33 write lines 1051 to 1079. The same regions are
written with SAO off.

A written row mixes the parameters of up to two CTUs, because columns left of
the CTU belong to its left neighbour, and rows above the CTU to the CTUs
above. The unit keeps the parameters of the left, up and up-left CTUs for
this.

Within a CTU the luma rows go out top to bottom, then the chroma rows top to
bottom (Cb and Cr interleaved as in memory). Each row is one INCR burst of
16-byte beats that covers the row's bytes, with byte strobes clear outside
them, and a burst that would cross a 4 KB boundary is split there. A row
takes two or three beats in NV12 and up to five in P010. The base addresses
and stride must be 16-byte aligned.

The CTU reports done when the last beat has been accepted. The last CTU of
the picture writes the last lines of the picture itself, so nothing is left
to flush, and it reports done only once every write response of the picture
has returned.

Line buffer
-----------

The line buffer holds, for the whole picture width, the six bottom luma lines
and four bottom chroma lines of the CTU row above, the QpY of the bottom 8×8
blocks and the SAO parameters of every CTU of that row. Lines 26 and 27 (chroma
12 and 13) are stored final, and lines 28 to 31 (chroma 14 and 15) in their
vertically filtered state. It is one single-port RAM of 241 words of 915
bits. Word k covers luma columns 8k − 4 to 8k + 3, chroma columns 4k − 2 to
4k + 1 of Cb and Cr, and the QpY of its left and right four-column halves.
Word 4n also holds the SAO parameters of CTU n, and the other words hold zero
there. Offsetting the words by four columns makes the region that a CTU
finalizes (columns 32n − 4 to 32n + 27) exactly words 4n to 4n + 3, so no
word needs a read-modify-write.

A CTU reads words 4n to 4n + 4 during its load and writes words 4n to 4n + 3
after its SAO choice, plus word 4n + 4 at the end of a row. Word 4n + 4 still
holds the row above when the next CTU reads it as its own word 4(n + 1),
which is how the above-left corner of that CTU is kept before it is
overwritten. Columns 32n − 6 and 32n − 5 of the lines above come with the
previous CTU's columns in the work store.

Soft reset
----------

``clear_i`` stops the CTU in progress, withdraws a pending write request or
beat and forgets outstanding responses, which the memory port absorbs. The
work store and line buffer keep stale data that the next picture does not use,
because its first row and column have no edges and no merge candidates to
their left and top.

Budget
------

The stage budget is 2,000 cycles per CTU. The load takes about 200 cycles:
the reconstruction reads start in cycle 4, and the 32 luma rows and the 16
lines of chroma are read four cycles apart. Each edge phase takes about 45
cycles. A statistics step (one luma row, or a Cb and a Cr row) waits for its
window, about six cycles, after about 20 cycles for the first three rows of
luma and again of chroma. The choice takes
OffsetMax + 35 cycles per component plus 8, which is 134 cycles in Main and
206 in Main 10. The line-buffer words take five or six cycles. The
write-back takes one cycle per beat and request, one cycle of SAO per row,
the handshake with the memory port, and a wait for the window where a row
goes out in fewer cycles than the next one takes to read.
``make test-unit-lf`` measured at most 1,542 cycles from the slot pulse to
done under the simulator and 1,580 under Verilator (seed 1), with SAO on in
all but two of its pictures, 10 to 60% random backpressure on the write
requests and beats and response delays of up to 120 cycles.
