Intra prediction
================

alr_intra_pred is the prediction engine of S2. alr_md gathers the
reconstructed neighbours of a transform block into an ``ipred_cmd_t`` and
the engine returns the block's prediction in beats. It implements HEVC's
intra sample prediction as published for every luma mode at 4×4 to 32×32 and
for 4:2:0 chroma at 4×4 to 16×16, with strong intra smoothing enabled as the
SPS of this encoder always signals it.

Command
-------

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``comp``
     - ``CompY`` for luma, ``CompCb`` or ``CompCr`` for chroma
   * - ``log2_size``
     - log2 of the block size N: 2 to 5 for luma, 2 to 4 for chroma
   * - ``mode``
     - The final intra prediction mode, 0 (planar) to 34. For chroma this is
       IntraPredModeC, derived by alr_md as described below.
   * - ``bit_depth``
     - 8 or 10
   * - ``no_right_edge``
     - Not used by the engine
   * - ``avail``, ``nbr``
     - The neighbour samples and their availability, indexed as below

The neighbours sit at fixed positions whatever the block size, with the
corner in the middle of the array:

.. list-table::
   :header-rows: 1

   * - Index
     - Sample
   * - 63 − y
     - p[−1][y], y = 0 to 63 (left column, going down as the index falls)
   * - 64
     - p[−1][−1]
   * - 65 + x
     - p[x][−1], x = 0 to 63 (top row)

Reading the array from index 0 upward gives the order p[−1][2N−1] to
p[−1][0], p[−1][−1], p[0][−1] to p[2N−1][−1] of the standard's substitution
process for N = 32. A block of size N uses indices 64 − 2N to 64 + 2N, and
the engine ignores the other entries and their ``avail`` bits. For example,
an 8×8 block reads p[−1][15] from index 48 and p[15][−1] from index 80.

Prediction
----------

The engine runs the steps of HEVC's intra sample prediction in order:

1. Substitution. A neighbour whose ``avail`` bit is clear takes the value of
   the nearest available neighbour before it in index order. Neighbours
   before the first available one take that one's value. With no neighbour
   available, all take 1 << (BD − 1).
2. Filtering, for luma only. Planar and the angular modes are filtered when
   min(\|mode − 26\|, \|mode − 10\|) exceeds 7 for N = 8, 1 for N = 16 and
   0 for N = 32. DC and every 4×4 block are never filtered. A filtered
   32×32 block uses strong smoothing when both
   \|p[−1][−1] + p[63][−1] − 2·p[31][−1]\| and
   \|p[−1][−1] + p[−1][63] − 2·p[−1][31]\| are below 1 << (BD − 5), and
   the [1 2 1] filter otherwise. In index order the [1 2 1] filter is
   (a[i−1] + 2·a[i] + a[i+1] + 2) >> 2 for every used index but the two
   ends, which keep their values.
3. Prediction by planar, DC or the angular process with HEVC's
   intraPredAngle and invAngle tables.
4. Boundary filters for luma blocks smaller than 32×32: the DC edge
   smoothing of the first row and column, and for mode 26 (vertical) and
   mode 10 (horizontal) the gradient correction of the first column or row,
   clipped to the sample range. Chroma blocks and 32×32 luma blocks get none.

Chroma mode
-----------

alr_md derives the chroma mode before it sends the command, as HEVC does
for 4:2:0. ``intra_chroma_pred_mode`` 0, 1, 2 and 3 select modes 0, 26, 10
and 1, except that a selected mode equal to the luma mode X of the CU (of its
first PU for N×N) is replaced by 34. ``intra_chroma_pred_mode`` 4 gives X
itself.

Output and timing
-----------------

The prediction comes in beats of 32 samples in raster order: a 32×32 block
has one row per beat, a 16×16 block two, an 8×8 block four, and a 4×4 block
is one beat with samples in lanes 0 to 15 and zeros in lanes 16 to 31.
``beat_last_o`` marks the final beat. Beats have no backpressure.

The engine takes a command every cycle while its pipeline has room and
sends one beat per cycle. The first beat of a command leaves 6 cycles after
the command is accepted when the beat generator is idle, so a 4×4 block is
ready in 6 cycles and an 8×8 block in 7 (measured by
``make test-unit-intra_pred``). The preparation of the next command overlaps
the beats of the current one, so a stream of 4×4 commands yields one block
per cycle.

Verification
------------

``make test-unit-intra_pred`` compares the engine with a C model written from
HEVC's intra sample prediction. It covers every mode at every luma size in
both bit depths and every chroma size, smooth neighbours that select strong
smoothing, and 600 random commands, with seven availability patterns (all,
none, random per sample, left only, top only, runs of four, and a middle span)
and random, ramp, alternating and near-flat samples. Commands come with random
gaps, and then 300 more back to back. A soft reset is applied in mid-traffic
and 100 new commands follow from the first cycle after it. The test passes
under Verilator and under the simulator.
