Rough intra search
==================

The rough intra search (alr_intra_rough) runs in S1 beside the integer search.
It predicts every 4×4, 8×8, 16×16 and 32×32 PU of the CTU from source samples
instead of reconstructed ones, keeps the three best modes of each PU for the
refinement in S2, and chooses the CU split and the N×N partitions from its own
costs. alr_md uses that split in IDR pictures and in refresh-band CTUs.

Working on source samples means that every PU can be predicted as soon as the
source CTU has arrived, in any order. The price is that the costs differ from
what the reconstruction will give, which S2 corrects by refining three
candidates instead of one.

Neighbour samples
-----------------

A PU of size N at (px, py) inside the CTU uses the usual 4N + 1 neighbours:
the left column p[−1][0..2N−1], the corner p[−1][−1] and the top row
p[0..2N−1][−1]. They are read from these sources:

* samples inside the CTU come from the source CTU,
* row −1 comes from the source line above the CTU (samples x − 1 to x + 63 of
  the S1 broadcast),
* column −1 comes from the right source column of the previous CTU, which the
  unit keeps in flops.

A neighbour is available when it lies inside the picture and in one of these
three places, with two exceptions. The lower half of the left column
(p[−1][N..2N−1], below-left) is never available. Row −1 is not available in
CTU row 0, and column −1 is not available in CTU column 0. For a PU fully
inside the picture this gives:

.. list-table::
   :header-rows: 1

   * - Neighbours
     - Available when
   * - left p[−1][0..N−1]
     - px > 0 or ctu_x > 0
   * - corner p[−1][−1]
     - (px > 0 or ctu_x > 0) and (py > 0 or ctu_y > 0)
   * - top p[0..N−1][−1]
     - py > 0 or ctu_y > 0
   * - top-right p[N+i][−1]
     - top available, px + N + i < 32 when py > 0, and
       32·ctu_x + px + N + i < width

Unavailable neighbours are substituted exactly as in HEVC (clause 8.4.4.2.2),
with 1 << (bitDepth − 1) when none is available. The neighbours are not
filtered: there is no [1 2 1] smoothing and no strong smoothing.

Prediction
----------

Planar, DC and the 33 angular modes follow HEVC (clauses 8.4.4.2.4 to
8.4.4.2.6) on these unfiltered neighbours, including the projection of the
side neighbours for negative angles. We leave out the DC edge filter and the
edge filter of modes 10 and 26, so every prediction sample is the plain
formula. Samples are 10 bits wide in both formats, and 8-bit sources simply
carry values below 256.

Costs and candidates
--------------------

The cost of a mode is the SAD between the source PU and its prediction, over
all N×N samples. Modes are evaluated in two passes for each PU:

#. The coarse pass takes the 11 modes 0, 1, 2, 6, 10, 14, 18, 22, 26, 30, 34,
   in this order.
#. Let m be the angular mode of the coarse pass (2 to 34) with the smallest
   SAD, the earlier one on equal SAD. The fine pass takes m − 2, m − 1,
   m + 1, m + 2 in this order, leaving out any outside 2..34.

Every mode can be reached, because each of 2 to 34 lies within two of a
coarse angular mode. The three candidates are the three evaluated modes with
the smallest SAD, best first. On equal SAD the mode evaluated earlier ranks
first (coarse order, then fine order).

For example, if mode 14 has the smallest coarse SAD among the angular modes,
the fine pass evaluates 12, 13, 15 and 16.

A PU that is not fully inside the picture is not searched. Its candidates
are 0, 1, 26 (planar, DC, vertical). This concerns only 16×16 and 32×32 PUs,
because picture sizes are multiples of 8.

Split and N×N
-------------

The CU structure is chosen bottom-up with the same rules of outside and
crossing CUs as the integer search, and with bit estimates turned into cost
by::

    bitcost(b) = (ime_lambda * b) >> 4

using ``ime_lambda`` from alr_rc. Each PU is charged 3 bits for its mode, and
s is 1 for a 16×16 or 32×32 CU that codes a split flag (neither outside nor
crossing) and 0 otherwise. With SAD_N the best SAD of a PU:

.. list-table::
   :header-rows: 1

   * - Choice
     - Cost
   * - 8×8 CU, 2N×2N
     - SAD_8 + bitcost(3 + 1)
   * - 8×8 CU, N×N
     - sum of the four SAD_4 + bitcost(4·3 + 1)
   * - 16×16 or 32×32 CU, whole
     - SAD_N + bitcost(3 + s)
   * - 16×16 or 32×32 CU, split
     - sum of the four children's costs + bitcost(s)

The extra bit at 8×8 is the part_mode bin. An 8×8 CU takes N×N when its cost
is strictly smaller than 2N×2N, and its cost is the smaller of the two. A
larger CU is split when it is crossing, or when the split cost is strictly
smaller, and its cost is then the smaller of the two. Outside CUs cost 0, are
not split and have ``nxn`` clear.

Result
------

``intra_res_t`` carries ``split32``, ``split16`` (16×16 CUs in z-order),
``nxn`` (8×8 CUs in z-order) and the candidates ``cand32``, ``cand16[i]``,
``cand8[i]`` and ``cand4[i]``, where i is the z-order index of the PU in the
CTU and entry 0 is the best candidate. Candidates are given for every PU,
whether or not the chosen split uses it. In I and P pictures alike the search
runs on every CTU.

Timing
------

Each PU size has its own engine, and the four engines run at the same time.
An engine predicts one line of 32 samples per cycle: one row or column of a
32×32 PU, or the same line of 2, 4 or 8 PUs side by side. Horizontal modes
(2 to 17) are predicted column by column, the others row by row. One mode
slot takes 32 cycles for every size.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Source CTU arriving (above line and 32 luma rows)
     - up to 37 after the slot pulse
   * - Coarse pass, 11 mode slots
     - 352
   * - Gap, so that the last coarse SADs are in before the fine pass reads them
     - 32
   * - Fine pass, 4 mode slots
     - 128
   * - Engine pipeline and the split decision
     - about 20

``make test-unit-intra_rough`` measured at most 573 cycles from the slot
pulse to ``done`` over its CTUs, against the 2,300 cycles of S1.
