Transform and quantization
==========================

alr_tq is the S2 engine that turns a residual block into quantized levels and
levels back into a residual. alr_md drives it for every luma and chroma
transform unit, from 4×4 to 32×32. The forward direction is the encoder's own
choice and is specified here exactly, so that the C model matches it bit for
bit. The inverse direction is HEVC's scaling and transformation process with
flat scaling and 16-bit intermediate clipping, as published.

Blocks and beats
----------------

A block of size N×N (N = 2\ :sup:`log2_size`) travels in beats of 32 lanes in
raster order. Sample (x, y) of the block is lane (y·N + x) mod 32 of beat
(y·N + x) / 32, so a 32×32 block has one row per beat, a 16×16 block two rows,
an 8×8 block four rows and a 4×4 block is one beat with lanes 16 to 31 unused
(they are ignored on input and zero on output).

.. list-table:: Command fields (``tq_cmd_t``)
   :header-rows: 1

   * - Field
     - Meaning
   * - ``log2_size``
     - 2 to 5
   * - ``dst``
     - Use the 4×4 DST instead of the DCT. Only legal with ``log2_size`` 2.
       alr_md sets it for luma transform units of intra CUs at 4×4.
   * - ``comp``
     - Component. It does not change the arithmetic.
   * - ``qp``
     - The qP of HEVC's scaling process, which is Qp′Y = QpY + QpBdOffsetY
       for luma and Qp′Cb or Qp′Cr for chroma (0 to 51 in Main, 0 to 63 in
       Main 10)
   * - ``bit_depth``
     - 8 or 10
   * - ``intra``
     - Selects the intra rounding offset of the quantizer

Matrices
--------

C\ :sub:`32` is the 32×32 transform matrix of HEVC (transMatrix of the
standard, row k holding basis function k). The N-point DCT uses
C\ :sub:`N`\ [k][n] = C\ :sub:`32`\ [k·32/N][n]. The 4×4 DST matrix is HEVC's::

    29  55  74  84
    74  74   0 -74
    84 -29 -74  55
    55 -84  74 -29

In what follows, Clip16(v) clips to −32768..32767 and every right shift of a
negative number rounds toward minus infinity (arithmetic shift).

Forward transform
-----------------

The forward transform runs horizontally first. With residual r[x][y],
BD = ``bit_depth`` and s1 = log2_size + BD − 9, s2 = log2_size + 6::

    t[k][y] = Clip16((sum over n of C_N[k][n] * r[n][y] + (1 << (s1 - 1))) >> s1)
    c[k][l] = Clip16((sum over m of C_N[l][m] * t[k][m] + (1 << (s2 - 1))) >> s2)

c[k][l] is the coefficient at horizontal frequency k and vertical frequency l,
returned at block position (x = k, y = l). The clips only act on residuals
that no real prediction produces, but they are part of the rule.

Quantization
------------

With T = 15 − BD − log2_size, qbits = 14 + ⌊qp/6⌋ + T and
QS = {26214, 23302, 20560, 18396, 16384, 14564}::

    offset = (intra ? 171 : 85) << (qbits - 9)
    mag    = min(32767, (|c| * QS[qp % 6] + offset) >> qbits)
    level  = (c < 0) ? -mag : mag

Levels therefore lie in −32767..32767. There is no rate-distortion
optimized quantization and no sign hiding.

Dequantization and inverse transform
------------------------------------

Both follow HEVC. With LS = {40, 45, 51, 57, 64, 72} and
bs = BD + log2_size − 5::

    d[x][y] = Clip16((level[x][y] * 16 * LS[qp % 6] << (qp / 6) + (1 << (bs - 1))) >> bs)

The inverse transform runs vertically first, with the first stage clipped::

    e[x][y] = sum over k of C_N[k][y] * d[x][k]
    g[x][y] = Clip16((e[x][y] + 64) >> 7)
    res[x][y] = (sum over k of C_N[k][x] * g[k][y] + (1 << (19 - BD))) >> (20 - BD)

The DST takes the place of C\ :sub:`N` when ``dst`` is set. The residual is
returned clipped to 16 bits (Clip16(res)) in the lanes of ``coef_beat_t``.
The clip never changes a reconstructed sample, because a residual beyond
that range saturates the sample anyway.

Block statistics
----------------

After the last level beat of a forward block, alr_tq returns one
``tq_stat_t``.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``num_nz``
     - Number of nonzero levels
   * - ``cbf``
     - ``num_nz`` ≠ 0
   * - ``abs_sum``
     - Sum of \|level\|, saturated at 2\ :sup:`20` − 1
   * - ``pzb``
     - ``num_nz`` ≤ 2 and every \|level\| ≤ 1. An all-zero block is a
       pseudo-zero block too.
   * - ``distortion``
     - Quantization error in the transform domain, scaled to the sample
       domain, defined below

The distortion compares every coefficient c with its dequantized value d
(the d of the inverse path, computed from the level just produced) and
removes the transform gain of 2\ :sup:`T` per dimension::

    distortion = min(2^40 - 1, (sum over the block of (c - d)^2) >> (2 * T))

T is never negative for the supported sizes and depths, so the shift is
plain. For example, an 8×8 block at 8 bits has T = 4 and its sum of squared
errors is divided by 256. The value approximates the sum of squared sample
errors that the reconstruction would have, at the coded bit depth, without
running the inverse transform.

Throughput, order and latency
-----------------------------

Both paths take one beat per cycle and accept the next block while earlier
ones are still in flight. Blocks leave each path in the order their commands
were accepted, and a forward block's ``tq_stat_t`` follows its last level
beat. A command may be accepted before or together with its first beat, and
the block then takes exactly the beats its size implies, the last one with
``*_in_last_i`` set. Forward commands and residual beats enter through
registers (a two-entry queue each), so ``fwd_cmd_ready_o`` and
``fwd_in_ready_o`` depend only on those queues.

4×4 blocks take a short path built for latency, since intra N×N is
latency bound. Blocks of 8×8 and up take the long path, which has a
transpose buffer after each one-dimensional stage. Because the two paths
must not reorder blocks, a 4×4 command waits until the long path is empty,
and a larger command waits until the short path is empty.

Every inverse block needs a release from alr_md on ``inv_release_valid_i``
and ``inv_release_ready_o``, one transfer per block in block order, which
alr_md gives once the bin guard has made the block's keep decision. No
residual beat of a block leaves before its release has been accepted. A 4×4
block waits for its release at the input (``inv_in_ready_o`` stays low), and
a larger block holds its first residual beat at the end of the long path,
which stalls the path behind it. Releases may run ahead of the blocks by up
to 15. For example, alr_md can release a 16×16 block while its levels are
still entering, and the residual then leaves without waiting.

.. list-table:: Latency, in cycles after the last input beat is accepted
   :header-rows: 1

   * - Path
     - Forward
     - Inverse
   * - 4×4
     - 6
     - 5
   * - 8×8 to 32×32
     - 15 plus the block's beats
     - 14 plus the block's beats

The figures were measured by ``make test-unit-tq`` on lone blocks whose
release came before their levels. The 4×4 figures are part of the contract,
because alr_md runs the three candidates of a 4×4 intra PU through the short
path back to back and its cycle guard charges them. A 4×4 forward block
therefore returns its levels 6 cycles after its residual beat is accepted,
and a 4×4 inverse block its residual 5 cycles after its level beat. For the
long path only the order rules above are the contract.

The statistics of a block pass through six register stages (scaling back,
error, square, two stages for the sum of the 32 squares of a beat, and the
block accumulator) and the statistics queue. Those of a 4×4 block therefore
leave 7 cycles after its level beat. A larger block's statistics leave no
earlier than the cycle after its last level beat.

Transpose buffers
-----------------

Each long path has a transpose buffer after each one-dimensional stage. A
block is written a beat at a time in raster order and read back a beat at a
time in column order, so read beat j of an N×N block holds columns j·R to
j·R + R − 1 with R = 32/N, column after column, each from row 0 down.

The storage works on words of four samples. Word w of a pair of write beats
(beats 2d and 2d + 1) holds lanes 2w and 2w + 1 of both beats, which is a 2×2
tile of a 32×32 block and a pair of columns from two rows of a smaller one.
Every word lies inside one pair of read beats too, so a word is written by two
consecutive write beats and read by two consecutive read beats. A buffer has
16 banks, and with M = N/2 and R = 32/N the word w = a·M + c of write pair d
goes to bank a·M + ((c + R·d) mod M) at entry d. A write pair then fills
each bank once, and a read pair takes one word from every bank at entries
that differ from bank to bank. For example, with N = 32 write pair 5 (rows 10
and 11) goes to entry 5 of banks 5 to 15 and 0 to 4, and read pair 3 (columns
6 and 7) comes from entry (k − 3) mod 16 of bank k.

Each bank keeps the two halves of its words in separate register-file RAMs
(32 entries of 32 bits, one read and one write port), so the even beat of a
write pair writes one RAM and the odd beat the other. Every read beat reads
both RAMs of every bank and keeps the samples it needs, so the second beat of
a read pair reads the same words again. The two sets of the ping-pong pair
are the upper and lower 16 entries of each RAM. One set takes a block while
the other is read, and a set is written again from the cycle after its last
beat is read, so blocks of one size stream through at one beat per cycle and
the latency is the same as with one bank per lane. A short block that follows
a long one waits for the long block to be read. The 128 RAMs of alr_tq
(four buffers of 32) are fakeregfile_32x46 macros.

The bank data pass through a two-entry output queue, and a read is only
issued when the queue has room for it, so the data on the bank ports is
always taken in the cycle after the read.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``fwd_cmd_*``
     - in
     - Forward command, valid and ready
   * - ``fwd_in_*``
     - in
     - Residual beats, valid and ready, ``fwd_in_last_i`` on the last
   * - ``fwd_out_*``
     - out
     - Level beats, no backpressure
   * - ``fwd_stat_*``
     - out
     - One ``tq_stat_t`` per block after its last level beat
   * - ``inv_cmd_*``
     - in
     - Inverse command, valid and ready
   * - ``inv_in_*``
     - in
     - Level beats, valid and ready, ``inv_in_last_i`` on the last
   * - ``inv_release_valid_i``, ``inv_release_ready_o``
     - in, out
     - Release of the next inverse block, valid and ready
   * - ``inv_out_*``
     - out
     - Residual beats, no backpressure

Verification
------------

``make test-unit-tq`` checks the unit against a C reference written from this
page, with the inverse transform taken from HEVC as published and the 32×32
matrix checked against rows of the published matrices. It runs 600 forward and
600 inverse blocks of every size, with and without the DST, at 8 and 10 bits
and every qp of the depth, on random, flat, checkerboard and basis-aligned
residuals at full scale and on random and saturated levels. Commands and beats
arrive with random stalls, so blocks follow each other back to back and
overlap in the pipeline. Releases come up to 40 cycles after the previous
one, so some arrive long before their block and some after its residual is
ready, and the testbench checks that no residual beat leaves before its
release and that some blocks had to wait. A soft reset is then applied in the middle of
traffic, and 100 more blocks start in the first cycle after it. The test runs
under Verilator and under the simulator and passes in both.
