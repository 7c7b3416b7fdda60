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

Intra refresh
-------------

A band CTU must not depend on the unrefreshed area, but the last band column
touches it through the above-right neighbours. In a CTU with
``refresh_edge`` set (Search window, Intra refresh) the PUs whose top edge is
the CTU's top edge and whose right edge is the CTU's right edge read their
above-right samples p[N..2N−1][−1] from the CTU row above, right of the band.
In alr_md these are reconstructed samples of the unrefreshed area, so those
PUs must avoid every mode whose final prediction depends on them, directly or
through the neighbour filtering of the Intra prediction page. The chroma
block of a CU takes the luma mode (of PU 0 for N×N) and reads its own
above-right samples, so PU 0 of the 8×8 CU in the corner is restricted too.

.. list-table::
   :header-rows: 1

   * - PU (candidates)
     - Position in the CTU
     - Excluded modes
   * - 32×32 (``cand32``)
     - (0, 0)
     - every mode but 1, 10 and 26
   * - 16×16 (``cand16[1]``)
     - (16, 0)
     - 0, 19 to 24, 27 to 34
   * - 8×8 (``cand8[5]``)
     - (24, 0)
     - 0, 27 to 34
   * - 4×4 (``cand4[21]``)
     - (28, 0)
     - 0, 27 to 34
   * - 4×4 (``cand4[20]``), for the chroma of N×N
     - (24, 0)
     - 0, 27 to 34

The sets follow from HEVC's prediction process with the sequence parameters
of this encoder (strong intra smoothing on):

* Planar reads p[N][−1], and modes 27 to 34 read above-right samples at
  every size.
* The [1 2 1] filter makes the filtered p[N−1][−1] depend on p[N][−1]. Modes
  19 to 25 read p[N−1][−1] in their first row, and at 16×16 modes 19 to 24
  are filtered. At 8×8 the filtered modes 2, 18 and 34 leave 2 and 18 safe,
  and 4×4 blocks and chroma blocks are never filtered.
* At 32×32 every filtered mode (all but 1, 10 and 26) may switch to strong
  smoothing, whose test reads p[63][−1], and strong smoothing changes every
  neighbour sample.
* The negative horizontal modes 11 to 17 project the top row only up to
  p[N−2][−1] at 16×16 and 32×32, and to p[N−1][−1] at 8×8 where they are not
  filtered, so they stay safe.

The exclusion is applied to the three candidates that the engine delivers,
after the search, so the coarse and fine passes run as above. For a
restricted PU, the excluded modes are removed from its candidates, the others
keep their order, and the modes 1, 26 and 10 follow in this order, each only
when it is not already in the list, until there are three. For example, a
16×16 PU at (16, 0) with candidates 22, 26, 21 gets 26, 1, 10.

The split and N×N choice below then use, as SAD of a restricted PU, the SAD
of the first engine candidate that was kept, or the SAD of engine candidate 2
when none was kept. The other modes have SADs of at least that value, so it is
a lower bound of what the PU can reach. For the example above that is the SAD
of mode 26. Every other PU, and every CTU without ``refresh_edge``, is
unchanged.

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

One engine searches every PU size, taking the sizes in turn. It predicts one
line of 32 samples per cycle: one row of a 32×32 PU, or the same row of 2, 4
or 8 PUs side by side. Every mode is predicted row by row, horizontal modes
included, because the SAD of a PU does not depend on the order of its
samples. One mode slot covers every PU of the size in 32 cycles, whatever the
size.

The engine first runs the coarse pass of every size (32×32, 16×16, 8×8, 4×4),
then the fine pass of every size in the same order. The fine pass of a size
starts three passes after its coarse pass ended, so the best coarse angles
that it reads are long settled, and no gap is needed between the passes.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Source CTU arriving (above line and 32 luma rows)
     - up to 37 after the slot pulse
   * - Coarse passes, 4 sizes × 11 mode slots
     - 1,408
   * - Fine passes, 4 sizes × 4 mode slots
     - 512
   * - Engine pipeline, the split decision and the record
     - 24

``make test-unit-intra_rough`` measured at most 1,981 cycles from the slot
pulse to ``done`` over its CTUs (rows 0 to 4 and the last row of a 1080-line
picture, with column 0, the right picture edge and band-edge CTUs among
them), against the 2,300 cycles of S1.

Storage
-------

The source CTU is written into a register file (alr_ram_1r1w) as its rows
arrive, and the engine reads one row per cycle. Rows 3, 7, .. 27 and columns
3, 7, .. 31 are kept in flops as well, because they hold every neighbour
that a PU takes from inside the CTU (the row above and the column left of
each PU, whose positions are multiples of 4). Column 31 becomes the left
column of the next CTU at its slot pulse.
