Loop filter
===========

alr_lf is stage S3. It deblocks the reconstruction that alr_md leaves in its
two banks and writes the result to memory in the source format. SAO is not
applied yet, so the picture in memory is the deblocked reconstruction and the
SAO parameters handed to alr_cabac are off.

Operation
---------

For every CTU we build a work array that holds the CTU and the samples it
needs from its neighbours:

* the CTU itself (32×32 luma, 16×16 for each chroma component), read from the
  reconstruction bank of the token,
* the four luma lines (two chroma lines) above the CTU from the line buffer,
  covering the CTU width plus four luma columns (two chroma columns) to the
  left,
* the four luma columns (two chroma columns) at the right of the previous CTU,
  kept in the work array from the previous CTU.

The CTU is then processed in four steps.

1. Load. The 64 reconstruction rows (32 luma, 16 Cb, 16 Cr) are read one per
   cycle, and five line-buffer words are read alongside.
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
4. Write-back. The final samples are written to memory, and the line buffer
   gets the CTU's bottom lines for the row below.

A luma edge segment (four lines) or a chroma segment (two lines) enters a
filter pipeline every cycle, and the vertical phase drains before the
horizontal phase starts, because horizontal decisions read vertically filtered
samples. Edges of one direction never share a sample that either of them
modifies, so segments in flight do not interfere.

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

Write-back
----------

Each sample of the picture is written exactly once, by the CTU whose
processing makes it final. For the CTU in column n and row r (luma picture
coordinates):

==============  ================================================================
Bound           Luma rows and columns written
==============  ================================================================
First column    from 32n − 4, or from 0 when n = 0
Last column     up to 32n + 27, or to 32n + 31 for the last CTU of a row
First row       from 32r − 4, or from 0 when r = 0
Last row        up to 32r + 27, or to 32r + 31 in the last CTU row
==============  ================================================================

Chroma follows the same rule at half the size: columns from 16n − 2 to
16n + 13 and rows from 16r − 2 to 16r + 13, extended to 16n + 15 and 16r + 15
in the last column and row. Everything is also cut at the picture width and
height, so nothing outside the picture is written. For example, in a
1920×1080 picture the CTU at column 5 of row 10 writes luma columns 156 to
187 of lines 316 to 347, and the CTUs of row 33 write lines 1052 to 1079.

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

The line buffer holds, for the whole picture width, the four bottom luma
lines and two bottom chroma lines of the CTU row above in their vertically
filtered state, and the QpY of the bottom 8×8 blocks. It is one single-port
RAM of 241 words of 494 bits. Word k covers luma columns 8k − 4 to 8k + 3 (four
lines), chroma columns 4k − 2 to 4k + 1 of Cb and Cr (two lines), and the QpY
of its left and right four-column halves. Offsetting the words by four columns
makes the region that a CTU writes (columns 32n − 4 to 32n + 27) exactly words
4n to 4n + 3, so no word needs a read-modify-write.

A CTU reads words 4n to 4n + 4 during its load and writes words 4n to 4n + 3
after its horizontal edges, plus word 4n + 4 at the end of a row. Word 4n + 4
still holds the row above when the next CTU reads it as its own word 4(n + 1),
which is how the above-left corner of that CTU is kept before it is
overwritten.

Soft reset and SAO
------------------

``clear_i`` stops the CTU in progress, withdraws a pending write request or
beat and forgets outstanding responses, which the memory port absorbs. The
work array and line buffer keep stale data that the next picture does not use,
because its first row and column have no edges to their left and top.

SAO statistics and SAO application will sit between the horizontal edges and
the write-back, working on the same work array. Until then
``sao_param_o`` gives ``SaoOff`` for every component with both merge flags 0,
and the source port is not used.

Budget
------

The stage budget is 2,000 cycles per CTU. The load takes 67 cycles, each edge
phase about 45, and the write-back one cycle per beat and request plus the
handshake with the memory port. ``make test-unit-lf`` measured at most 827
cycles from the slot pulse to done under Verilator and 849 under the
simulator (seed 1), with 10 to 60% random backpressure on the write requests
and beats and response delays of up to 120 cycles.
