Mode decision
=============

alr_md runs stage S2. It takes the CUs of the split that S1 fixed, one after
another in z-order, and for each CU chooses between skip, inter and intra,
predicts and quantizes the chosen mode, reconstructs it and writes its syntax.
alr_mrg builds the merge and AMVP lists for it (see the Merge and AMVP page),
alr_fme interpolates and computes SATDs, alr_intra's prediction engine
predicts intra blocks, and alr_tq transforms and quantizes. Every rule below
is part of the decision trace and must be matched bit for bit by the model.

Notation
--------

``S`` is the CU size (8, 16 or 32) and ``(x, y)`` its top-left luma sample
inside the CTU. QpBdOffsetY is 6·(bit_depth − 8). Wherever a table is indexed
by ``q``, q = QP + QpBdOffsetY, with QP the quantizer QP of the CU (see QP
derivation). Two lambdas come from alr_rc's record of the CTU: ``md_lambda``
with six fractional bits and ``ime_lambda`` with four. Bit estimates become
SATD cost with::

    bitcost(b) = (ime_lambda * b) >> 4

and rate-distortion cost is kept scaled by 64, in 48 bits::

    J = (D << 6) + md_lambda * R

All comparisons of costs are unsigned. Where a rule picks the minimum, a
later candidate replaces the current best only when its cost is strictly
smaller, so the earlier candidate wins on equal cost.

CU walk
-------

The split comes from alr_intra's record (``split32``, ``split16``, ``nxn``)
in I pictures and in CTUs with ``in_refresh_band`` set, and from alr_ime's
record (``split32``, ``split16``, ``part``) otherwise. Node 0 is the 32×32
CU, nodes 1 to 4 the 16×16 CUs and nodes 5 to 20 the 8×8 CUs, all in z-order.
A node whose top-left sample lies outside the picture is skipped. A node that
reaches past the right or bottom picture edge is always split, whatever the
record says, and codes no split flag. The CUs that remain are numbered 0 to
``num_cu`` − 1 in z-order, and that is the order of every record and of all
work below.

A CU is *intra-only* in I pictures and in refresh-band CTUs. Every other CU
of a P picture is *inter-allowed* and takes its PartMode from ``part`` of its
node. An intra-only 8×8 CU is N×N when its ``nxn`` bit is set. Inter-allowed
CUs evaluate intra as 2N×2N only.

Rate estimates
--------------

R counts bits. The tables are estimates for the decision only, and alr_cabac
codes what is decided, whatever it costs.

.. list-table::
   :header-rows: 1

   * - Item
     - Bits
   * - merge index m
     - min(m + 1, 4)
   * - PartMode
     - the part_mode bits of the Integer search page (for intra, 1 at 8×8
       and 0 otherwise)
   * - one vector difference component d
     - 1 when d = 0, 3 when \|d\| = 1, otherwise 3 + EG1(\|d\| − 2)
   * - EG1(v)
     - 2·floor(log2(floor(v / 2) + 1)) + 2
   * - PU coded by merge index m
     - 1 + index bits of m
   * - PU coded by AMVP with difference (dx, dy)
     - 2 + bits(dx) + bits(dy)
   * - intra mode of a PU
     - 2 when it is MPM 0, 3 when it is MPM 1 or 2, 6 otherwise
   * - luma TU with stats (cbf, num_nz, abs_sum)
     - 1, plus 4 + 2·num_nz + abs_sum when cbf is set

R_coef is the sum over the luma TUs of the CU. Then:

.. list-table::
   :header-rows: 1

   * - Choice
     - R
   * - skip with merge index m
     - 1 + index bits of m
   * - inter (merge 2N×2N or the searched vectors)
     - 3 + PartMode bits + sum of the PU bits + R_coef
   * - intra (only compared in P pictures)
     - 2 + PartMode bits + mode bits + 1 + R_coef

Inter-allowed CUs
-----------------

Skip and merge use the 2N×2N PU of the CU. The steps below are numbered in
the order of the decision. The hardware starts the intra refinement of step 5
as soon as the CU starts (or, when the CU before is still in its tail, as
soon as that tail ends) and runs the residual passes of steps 3 to 5 without
waiting for each other's results, but that order never changes a choice,
because every cost is compared only in step 6.

1. **Skip candidates.** alr_mrg builds the merge list of the 2N×2N PU. For
   m = 0 to 4, alr_fme computes the luma SATD of candidate m over the CU.
   A candidate whose reference block with its taps leaves the window
   (``in_window`` clear) is not usable but keeps its index. The best usable
   candidate m* minimizes SATD_m + bitcost(index bits of m). When no
   candidate is usable, skip and merge are not evaluated and the flow goes on
   at step 4.
2. **AZB.** The CU is skip with index m* when SATD_m* < AzbThr(q) · (S / 8)².
   Its evaluation ends here.
3. **Merge residual.** The luma prediction of m* is subtracted from the
   source, D_skip is the sum of the squared differences, and the residual is
   transformed and quantized as one TU of the CU size. When the TU has
   ``cbf`` clear or ``pzb`` set, the CU is skip with index m* and its
   evaluation ends. Otherwise J_skip uses D_skip and the skip rate, and
   J_merge uses the TU's ``distortion`` and the inter rate with a merge PU.
4. **Searched vectors.** PU 0's merge and AMVP lists are built first, and
   PU 0 is refined from its IME vector ``pu_mv[node][0]`` to its final vector
   (see Fractional refinement). When the final vector equals the vector of a
   merge candidate, the PU is coded by merge with the lowest such index.
   Otherwise it is coded by AMVP with the predictor whose difference costs
   fewer bits, predictor 0 on equal bits. PU 1's lists are built only after
   PU 0's final vector and coding are fixed, with PU 0's motion visible as a
   neighbour, and PU 1 is then refined and coded the same way. The prediction
   of all PUs at their final vectors is transformed and quantized as the CU's
   TUs (see Transform units), and J_inter uses the sum of the luma TUs'
   ``distortion``. When alr_fme reports a PU out of the window, the candidate
   is dropped.
5. **Intra.** The three candidates of the CU-sized PU are refined as for
   intra-only CUs (see below), and the best is transformed and quantized to
   give J_intra.
6. **Choice.** The costs are compared in the order skip, merge, inter, intra,
   with the earlier one winning on equal cost.

Two of the cycle guard's drops shorten this flow. At level 5 step 5 is not
run and J_intra is not formed. At level 6 step 3 is not run either, and
neither is the residual pass of the searched vectors in step 4, so no cost
is formed at all. The CU is then inter when every searched PU was in the
window, otherwise skip with index m* when a merge candidate was usable. At
either level a CU left with no choice (no usable merge candidate and a
searched PU out of the window) is coded intra 2N×2N with candidate 0 of its
PU. The AZB test of step 2 and, at level 5, the early skip of step 3 apply
as usual.

The frame-bit guard of the Rate control page checks the choice against the
CTU's ``bit_allow`` and can replace it by its forced form, skip with the
lowest usable index or DC intra without residual.

A 2N×2N CU whose PU is coded by merge (the merge choice, or a searched
vector equal to a merge candidate) and whose final residual is all zero is
coded as skip with the same index, because HEVC infers its luma cbf. Any
other inter CU with no residual is coded with ``rqt_root_cbf`` clear.

The AZB threshold is AzbThr(q) = round(2 · 2^((q − 4) / 6)), a table of 64
entries in ``alr_md_pkg`` made by ``gen_md_tables.py`` next to the RTL. SATD
is the value of alr_fme's SATD engine as the Interpolation page defines it,
and ``distortion``, ``cbf`` and ``pzb`` are alr_tq's as the Transform page
defines them. The RD comparison assumes that ``distortion`` is on the same
scale as a sum of squared sample differences.

Every vector that alr_md codes has passed alr_fme's window check for its
own PU (Interpolation and SATD, Reference block and window). A skip or merge
candidate is usable only with ``in_window`` set, a refinement point is
evaluated only inside the window, and a searched PU that alr_fme reports out
of the window is dropped. The final pass predicts and reconstructs with the
same vectors. The reference block of a coded PU at (x, y) of size w×h in CTU
(ctu_x, ctu_y), taken with the margins of the 8-tap filter, covers picture
columns ``left`` to ``right`` and rows ``top`` to ``bottom``::

    left = 32*ctu_x + x + (mv.x >> 2) - 3      right  = left + w + 6
    top  = 32*ctu_y + y + (mv.y >> 2) - 3      bottom = top + h + 6

and meets three rules:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Condition
   * - inside the window
     - ``win_x ≤ left``, ``right ≤ win_x + 103``, ``win_y ≤ top`` and
       ``bottom ≤ win_y + 71``
   * - inside the picture padding
     - ``−64 ≤ left``, ``right ≤ W + 63``, ``−64 ≤ top`` and
       ``bottom ≤ H + 63``
   * - left of the refresh limit
     - ``right < refresh_limit_x`` when ``refresh_limited`` is set

The first rule is alr_fme's luma window rule. The second follows from it,
because the window stays inside the picture extended by 64 samples on every
side (Search window, Window placement). The chroma block needs no rule of its
own. Its margins are 1 and 2 chroma samples and ``mv.x >> 3`` equals
``(mv.x >> 2) >> 1``, so a luma block that meets these rules also meets the
chroma window and refresh rules of the Interpolation and SATD page. The
assertions ``md_vector_inside_pu0`` and ``md_vector_inside_pu1`` of alr_md
check the three rules on every PU of each skip and inter CU as its syntax
record is written.

Fractional refinement
---------------------

Every PU of an inter-allowed CU that reaches step 4 is refined from its IME
vector in two steps of nine points. The half step is centred on the IME
vector with a step of 2 quarter samples, and the quarter step is centred on
the best point of the half step with a step of 1. Point k = 3·(dy + 1) +
(dx + 1), for dx and dy in −1, 0 and 1, has the vector centre + step·(dx, dy),
so point 4 is the centre itself. alr_fme returns the SATD and the window flag
of all nine points of a step for one ``FmeOpRefine`` command (Interpolation
and SATD page). The best point of the quarter step is the PU's final vector.
It replaces the IME vector in the merge comparison and the AMVP choice of
step 4, in the luma and chroma prediction of the searched vectors and of the
final pass, in the syntax record and in the motion field.

The cost of a point with vector v is::

    C(v) = SATD(v) + ((3 * ime_lambda * min(R(v), Ra(v))) >> 4)

so the shift is applied once to the product, and the rate weighs about three
times what it weighs elsewhere. Ra(v) is the rate against the CTU's anchor
(see CTU anchor below), and in a CTU without an anchor the minimum is R(v)
alone. Against a
reference picture coded at a QP in the twenties, the SATDs of points a
quarter sample apart often differ by less than the quantization noise in
them, and the rate against the neighbours' vectors has to carry the choice.
R(v) is the rate of the PU coded with v, taken from the table of Rate
estimates with the PU's own lists. When v equals merge candidate m of the
PU's list (all five entries count, including zero fill and entries outside
the window, and m is the lowest such index), R(v) = 1 + index bits of m.
Otherwise R(v) = 2 + bits(dx) + bits(dy) for the AMVP predictor whose
difference (dx, dy) = v − predictor costs fewer bits, predictor 0 on equal
bits. In refreshed CTUs the entries blocked by the Merge and AMVP page
(Motion in refreshed CTUs) take no part in either choice.

A point whose ``in_window`` is clear is not evaluated. The others are
compared in the order 4, 0, 1, 2, 3, 5, 6, 7, 8, and a point replaces the best
so far only when its cost is strictly smaller, so the centre wins a tie and
otherwise the lower index does. When no point of a step is in the window, the
step's result is its centre.

**CTU anchor.** In the first P picture after an IDR picture no PU has a
temporal candidate, and beside the picture edges and in CTU row 0 its
spatial neighbours are missing or carry vectors fitted to content that the
pan has just brought in. The rate then pulls a PU towards the zero vector or
towards such a neighbour, and against a reference coded at a QP in the
twenties a point a quarter sample off the true one often has the lower SATD,
because its interpolation smooths the coding noise and the deblocked block
edges of the reference. Merged neighbours then copy the wrong vector. We
therefore give each CTU a vector found on a larger block, which the PUs of
the CTU can follow as cheaply as a neighbour.

A CTU has an anchor A when it is in a P picture, is not in the refresh band
and lies wholly inside the picture (32·ctu_x + 32 ≤ W and 32·ctu_y + 32 ≤ H).
Before CU 0, alr_md refines the 16×16 block at (8, 8) of the CTU from
``ctu_mv`` of alr_ime's record, in a half step and a quarter step exactly as
for a PU, with the same points, order, tie rule and window rule, but with
the cost C(v) = SATD(v) alone. A is the best point of the quarter step. The
cycle guard never drops these two steps. For every refinement point of the
CTU's PUs::

    Ra(v) = 2                                    when v = A
    Ra(v) = 2 + bits(v.x − A.x) + bits(v.y − A.y)  otherwise

with bits() the vector difference bits of Rate estimates. Ra only weighs
points. The coding of the final vector, by merge index or by the AMVP
predictor, and its rate in the RD path follow the PU's own lists as before.

For example, a PU with IME vector (32, 0) costs (30, −2) to (34, 2) in the half
step. If point 5, (34, 0), costs 410 against 415 at the centre and no point
is lower, the quarter step costs (33, −1) to (35, 1), and its point 4 is
(34, 0) again with the same cost.

The SATD of a point is the block SATD of the Interpolation and SATD page over
the PU. PUs whose width and height are both multiples of 8 are cut into 8×8
tiles. Every other PU (8×4, 4×8 and the AMP shapes of 16×16 CUs) is cut into
4×4 tiles, which the one 8×8 SATD engine takes four at a time in its 4×4 mode.
A PU narrower or shorter than 8 fills the unused quadrants with equal source
and prediction samples, which adds nothing. The value is the sum of the tile
SATDs whatever the grouping:

.. list-table::
   :header-rows: 1

   * - PU (w×h)
     - Tiles
   * - 8×8, 16×8, 8×16, 16×16, 32×16, 16×32, 32×32
     - 8×8, (w/8)·(h/8) tiles
   * - 32×8, 32×24, 8×32, 24×32 (AMP of 32×32 CUs)
     - 8×8, 4, 12, 4 and 12 tiles
   * - 8×4, 4×8 (two-PU 8×8 CUs)
     - 4×4, 2 tiles in one engine pass
   * - 16×4, 16×12, 4×16, 12×16 (AMP of 16×16 CUs)
     - 4×4, 4, 12, 4 and 12 tiles

The cycle guard (see below) can drop the quarter step, and then the half
step. Without the quarter step the final vector is the best half point.
Without the half step, the PU keeps its IME vector v when v is an entry of
its merge list. Otherwise it takes the first entry m of the list, in index
order, whose vector lies within three quarter samples of v in both
components (\|m.x − v.x\| ≤ 3 and \|m.y − v.y\| ≤ 3). Where there is
none, it takes the CTU's anchor A when A lies within three quarter samples
of v in the same way, and otherwise it keeps v. A blocked entry counts in neither test. Such an entry is a point the two steps could have
reached, usually the vector that a neighbour found with its own refinement,
and the PU is then coded by merge. Neither the entry nor the anchor needs a window check, because every
vector within three quarter samples of an IME vector lies in the window and
left of the refresh limit (Search window, Window placement, and Integer
search, Search points). For example, a PU with IME vector (−20, 0) and the
merge list (−19, −1), (−16, 0), (0, 0), (0, 0), (0, 0) takes (−19, −1) and is
coded with merge index 0.

Intra refinement
----------------

Intra-only CUs are coded intra without any RD comparison: each PU takes the
best refined candidate below, and the CU goes straight to the final pass.

For each intra PU (one for 2N×2N, four 4×4 PUs in z-order for N×N), the three
candidates of the rough search (``cand32``, ``cand16[i]``, ``cand8[i]`` or
``cand4[i]``, i the z-order index of the PU in the CTU) are taken in order
0, 1, 2. Each is predicted from reconstructed neighbours, and its cost is the
SATD against the source plus bitcost(mode bits), where the MPM list is the
one of that PU. The lowest cost wins. SATD here comes from the SATD engine
inside alr_md: the sum of the 8×8 SATDs of the PU, or for a 4×4 PU the 4×4
SATD, with the normalization of the Interpolation page.

An N×N PU is reconstructed (transform, quantization, inverse and the bin
guard) before the next PU's candidates are predicted, as a decoder would.
Today the hardware compares the three candidates of a 4×4 PU first and then
sends the winner alone through alr_tq's short path. The planned speculative
loop, which sends all three residuals back to back while their SATDs are
compared and keeps only the winner's levels and reconstruction, gives the
same result, and only the winner's statistics may reach the bin guard. Loop4
below is the charge of the loop as it runs today.

Two of the cycle guard's drops change this. When N×N is dropped for an
intra-only 8×8 CU with ``nxn`` set, the CU is coded 2N×2N with the
candidates ``cand8[i]``. When candidates 2 and 3 are dropped, a PU takes its
candidate 0 as the mode, with no prediction or SATD for the choice. Both
apply to intra-only CUs and to the intra check of step 5 alike.

The MPM list follows HEVC (clause 8.4.2) with A at (x − 1, y) and B at
(x, y − 1) of the PU. B above the CTU, and any neighbour that is outside the
picture, not yet coded or not intra, counts as DC. The chroma mode is always
derived from luma (``intra_chroma_pred_mode`` 4), so it equals the mode of
PU 0.

Transform units
---------------

.. list-table::
   :header-rows: 1

   * - CU
     - Luma TUs
     - Chroma TUs per component
   * - 2N×2N, inter or intra
     - one of S
     - one of S / 2
   * - 8×8 inter other than 2N×2N, 8×8 intra N×N
     - four of 4, z-order
     - one of 4, shared by the four luma TUs
   * - 16×16 and 32×32 inter other than 2N×2N
     - four of S / 2, z-order
     - four of S / 4, z-order

Intra luma TUs of N×N use the 4×4 DST. Every chroma TU is quantized with the
chroma QP (see QP derivation), passes the bin guard and is reconstructed like
a luma TU, and has its own cbf in the record. For the four chroma TUs of a
split 16×16 or 32×32 CU, TU t covers the chroma samples of luma TU t, so a
32×32 CU has 8×8 chroma TUs at chroma offsets (0, 0), (8, 0), (0, 8) and
(8, 8) of its chroma block. The four 4×4 luma TUs of an 8×8 CU share the one
4×4 chroma TU of their parent, and its cbf is coded once, at the parent, as
HEVC requires.

Final pass
----------

The chosen mode is predicted and reconstructed. Where the evaluation already
left the same prediction in the working store (the searched vectors, or an
intra PU of up to 8×8 whose candidate prediction is kept), it is reused,
which gives the same samples. For skip and inter CUs
the luma prediction of every PU and then the chroma prediction (Cb and Cr,
from alr_fme, at the PU's final vector) are placed first, then the luma TUs
are quantized in z-order, then the Cb TUs in z-order and the Cr TUs in
z-order. For intra CUs with one luma TU the order is
luma, Cb, Cr. For N×N CUs the Cb and Cr TUs come first, because their
prediction does not depend on the luma TUs, and then the four luma TUs in
z-order, each reconstructed before the next PU's candidates are predicted.
The chroma mode is the one of PU 0, so in I pictures the chroma of a CU is
predicted right after the candidates of PU 0 have been compared. Each TU passes the bin guard in this
order before it is reconstructed. A TU that keeps its residual is reconstructed as
clip(prediction + inverse residual), and any other TU as the prediction.

QP derivation
-------------

The quantization group (QG) is 32, 16 or 8 samples for ``qg_depth`` 0, 1 and
2. A CU starts a QG when its top-left sample is aligned to the QG size. At
the start of each QG alr_md derives, as HEVC does (clause 8.6.1):

* qPY_PREV is the QpY of the previous CU in decoding order, or SliceQpY
  (``init_qp`` of the frame configuration) for the first QG of the picture.
  The rows are dependent segments of one slice, so nothing else resets it.
* qPY_A is the QpY at (xQg − 1, yQg) when that sample lies in the same CTU,
  and qPY_PREV otherwise. qPY_B is the same for (xQg, yQg − 1).
* qPY_PRED = (qPY_A + qPY_B + 1) >> 1.

The target of the QG is min(``qg_qp`` + O, 51), with ``qg_qp`` of its first
8×8 block in z-order and O the CTU's pressure offset (Bin guard). The
quantizer QP of every CU in the QG is the target clamped to
qPY_PRED − (26 + QpBdOffsetY / 2) .. qPY_PRED + 25 + QpBdOffsetY / 2, and the
delta is that QP minus qPY_PRED. The delta is coded by the first CU of the QG
that has any coded residual after the bin guard. The QpY of a CU is the
quantizer QP once the delta has been coded in its QG (by it or an earlier CU),
and qPY_PRED before. The QpY of each CU goes into the syntax record, the
deblocking data and the prediction of later QGs.

Chroma TUs are quantized with QpC, looked up from qPi = QpY as in HEVC
(table 8-10, ChromaArrayType 1) since the chroma offsets are 0. ``tq_cmd_t``
carries QpY + QpBdOffsetY for luma and QpC + QpBdOffsetC for chroma, as the
Transform page asks.

Bin guard
---------

The guard keeps the S4 slot within 2,850 cycles on any content. alr_cabac
spends one cycle per coder command and, in the cycles in which its binarizer
has no command ready, the idle cycles that the Entropy coding document bounds
(Cycle costs). A command carries one regular bin followed by up to four
bypass bins, one group of up to four bypass bins, or one terminating bin. The
guard charges every CU a fixed amount for its syntax without residual, every
kept transform block an upper bound on the commands and idle cycles of its
``residual_coding``, and every CTU a reserve for the rest.

The charge of a block is counted from its levels, as alr_md receives them
from alr_tq, in the scan that the block is coded with (Entropy coding,
Syntax): the up-right diagonal, horizontal or vertical order of its 4×4
sub-blocks, and the same order of the positions inside each sub-block. The
sub-blocks are numbered 0 to NSB − 1 in that order (NSB = 4^(L − 2) for a
block of log2 size L), and the positions 0 to 15. For every sub-block i that
holds a non-zero level the guard takes:

* n_i, its number of non-zero levels, and a_i, its largest \|level\|;
* g_i = 1 when a_i > 1, else 0;
* d_i = 1 when its only non-zero level is at position 0, else 0;
* e_i, the sum over its levels with \|level\| ≥ 2 of
  1 + [\|level\| ≥ 5] + [\|level\| ≥ 11] + [\|level\| ≥ 35] + [\|level\| ≥ 131]
  + [\|level\| ≥ 515] + [\|level\| ≥ 2051] + [\|level\| ≥ 8195],
  where [x] is 1 when x holds and 0 otherwise;
* f_i, the number of its levels with 2 ≤ \|level\| ≤ 4.

The last sub-block LSB is the highest-numbered one that holds a non-zero
level, and LP is the position of its highest-numbered non-zero level. The last
position (lastX, lastY) is the column and row of that level in the block,
swapped for the vertical scan as HEVC codes them. With B(v) the bins of a
``last_sig_coeff_x_prefix`` or ``_y_prefix`` of value v in a block of log2
size L (the prefix p of HEVC's binarization, plus one when p < 2L − 1) and
X the bins of the two suffixes together, the charge is::

    regular = B(lastX) + B(lastY) + max(LSB - 1, 0) + SIG
              + sum over coded i of (min(n_i, 8) + g_i)
    bypass  = max(ceil(X / 4) - 1, 0)
              + sum over coded i of (max(ceil(n_i / 4) - 1, 0) + e_i
                                     + [a_i > 24] * (f_i + max(n_i - 8, 0))
                                     + max(n_i - 8, 0))
    idle    = 6 + 2P                 when NSB = 1
              9 + NSB + 2P           when NSB > 1
    cycles  = regular + bypass + idle

where "coded i" runs over the sub-blocks with a non-zero level, P is their
number plus one when sub-block 0 holds none, and SIG counts the
significance flags::

    SIG = LP + sum over coded i < LSB of (16 - d_i)
          + [LSB > 0] * (16 if sub-block 0 holds none, else d_0)

The regular term counts the two last-position prefixes, the coded
sub-block flags of sub-blocks 1 to LSB − 1, the significance flags (LP in
the last sub-block, 16 in any other coded sub-block, 15 when HEVC infers
its flag at position 0, and always 16 in sub-block 0 when it is not the
last one), the greater-1 flags and at most one greater-2 flag per
sub-block. The bypass term counts the commands that carry only bypass bins:
the last-position suffix past the group that the last prefix bin carries,
the signs past the first group of each sub-block, and the strings of
``coeff_abs_level_remaining``. A level codes such a string only when it is
past the eighth level of its sub-block or above 1, and its value is then
at most \|level\| − 1. With Rice parameter k a string of value v takes
ceil(bins / 4) commands, which over k = 0 to 3 is at most 1 for v < 4, 2
for v < 10, 3 for v < 34 and so on up to the thresholds above. The Rice
parameter of a sub-block starts at 0 and only passes 3 after a level above
24, and with k = 4 a string of v < 4 takes two commands, which is what the
a_i > 24 term adds. The idle term is the coded-block row of the idle table
in the Entropy coding document.

For example, a 4×4 block in the diagonal scan with the levels 5, 3, −2, −1,
1, 1 at positions 0 to 5 has LSB = 0, LP = 5 and lastX = 2, lastY = 0, so
B(2) = 3 and B(0) = 1. n_0 = 6, a_0 = 5, g_0 = 1, e_0 = 2 + 1 + 1 = 4 and
f_0 = 2, so regular = 3 + 1 + 0 + 5 + 6 + 1 = 16, bypass = 0 + 1 + 4 = 5,
idle = 8 and cycles = 29. The block is coded with 16 regular bins and three
commands of bypass bins alone, so the bound is above its commands by two
and leaves the idle row as it is.

Each CU counts CuCycles, the largest residual-free CU that the picture can
hold:

* P pictures, CuCycles = 93: a 32×32 AMP CU with two AMVP PUs whose MVD
  components take 31 bypass bins each, its split transform tree with every
  chroma flag, and the largest QP delta. That is 69 commands (skip flag,
  prediction mode, three part-mode commands, 21 per PU, ``rqt_root_cbf``,
  14 chroma and luma flags and 7 for the QP delta) and 24 idle cycles.
* I pictures, CuCycles = 38: an 8×8 N×N CU with the same QP delta. That is
  26 commands (part mode, four ``prev_intra_luma_pred_flag``, one more for
  the first mode, two for each other mode, one for the chroma mode, six cbf
  flags and 7 for the QP delta) and 12 idle cycles.

The CTU counts a Reserve for everything outside the CU and block charges,
from the derivation of the Entropy coding document (S4 cycle bound)::

    Reserve = Start + Sao + 7 + Tail + 16

Start is 210 for the first CTU of row 0 of an I picture, 144 for the first
CTU of row 0 of a P picture, 30 for the first CTU of any other row and 2 for
every other CTU. Sao is 125 in Main 10 and 53 in Main when ``cfg.sao_en`` is
set, and 0 otherwise. The 7 are the first record read, the split flags and
``end_of_slice_segment_flag``. Tail is 9 for the last CTU of a row and 3
otherwise. The 16 are a margin. The largest Reserve is 367, and a CTU
inside a row of a Main picture with SAO counts 81.

When a CU starts, ``used`` grows by CuCycles. A block with ``cbf`` set keeps
its residual when::

    used + cycles + CuCycles * (CUs after this one) + Reserve <= 2850

and the frame-bit guard of the Rate control page keeps it too, and ``used``
then grows by cycles. Otherwise the block is coded with cbf clear. A block
whose frame-bit check passes and whose check above fails is a *drop*.
``ctu_syn.bin_bound`` is the final ``used`` plus Reserve. With sixteen CUs and
no residual the bound is at most 1,855 in P pictures and 975 in I pictures, so
the guard can always be met.

Bin pressure
~~~~~~~~~~~~

alr_md keeps a pressure offset for I pictures and one for P pictures, each 0
to 12, which ``rst_ni`` and the soft reset set to 0. When a CTU starts in S2
it takes the offset of its picture type, O, and the quantizer target of every
QG of the CTU becomes min(``qg_qp`` + O, 51) (QP derivation). The lambdas
stay those of S1. When the CTU ends, its picture type's offset becomes:

* min(O + 1, 12) when any block of the CTU was a drop;
* O − 1 when there was none, O > 0 and the kept blocks took at most half
  the room that the CU charges and the Reserve left, that is
  2 · (``used`` − C) ≤ 2850 − Reserve − C, with C = CuCycles · (CUs of the
  CTU);
* O otherwise.

The CU charges stay out of the rule because a P CTU of sixteen CUs is
charged 1,488 cycles for them alone, so a bound on ``bin_bound`` would
hold the offset up on content that the slot carries easily. The offset
carries over from picture to picture of the same type. It is added after
every clamp of the Rate control page, in every rate-control mode, so QpY
can pass ``max_qp`` in every mode, and ``init_qp`` in fixed-QP mode, where
the S4 slot cannot carry the residual at those QPs. Content
whose residual the S4 slot cannot carry at the programmed QP is thus coded
at a coarser QP after its first CTUs, rather than losing its residual in the
later CUs of every CTU. Such residual is the texture that the reference
pictures need for the motion search.

Block charge
~~~~~~~~~~~~

``alr_md_charge`` counts the charge of every final block from the level
beats that alr_tq returns (Transform and quantization, Blocks and beats).
Evaluation blocks never enter it. The scan of a block is worked out with its
transform job (``tu_job_t.scan``) and travels with the level side's copy of
the job order (Engine order). We rearrange the formula so that every
sub-block can be counted on its own. Using d = 1 for the last sub-block
exactly when LP = 0, the significance flags become::

    SIG = LP + [LSB > 0 and LP = 0] + sum over coded i > 0 of (16 - d_i)

A coded sub-block then adds its *share*, min(n_i, 8) + g_i, plus 16 − d_i
unless it is sub-block 0, plus the bypass terms of its sum. The last coded
sub-block adds B(lastX) + B(lastY) + max(ceil(X / 4) − 1, 0) + max(LSB − 1,
0) + LP + [LSB > 0 and LP = 0]. In the example above the share is 6 + 1 + 1
+ 4 = 12 and the last sub-block adds 3 + 1 + 5 = 9, so with the idle row of
8 the charge is 29 again.

The unit has seven register stages:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 1
     - Per level, whether it is non-zero, above 1, above 24 or 2 to 4, and
       its term of e_i
   * - 2
     - Per beat, the counts of each sub-block part that the beat holds (up
       to eight sub-blocks, and the four rows of a 4×4 block in slot 0)
   * - 3
     - Per row of sub-blocks, the counts of its beats added up (four beats
       of a 32×32 block, two of a 16×16 block, one otherwise)
   * - 4
     - Per sub-block, its share, its last position in the scan and its
       index in the block's scan
   * - 5
     - Per row, the sum of the shares, the coded count and the row's last
       coded sub-block, which is its rightmost one, because every scan
       passes a row of sub-blocks from left to right
   * - 6
     - Per block, the sums over the rows, and the last sub-block with the
       part of the charge that it adds
   * - 7
     - The idle row and the charge

The charge is therefore ready 7 cycles after the block's last level beat.
A 4×4 block's statistics leave alr_tq 7 cycles after its level beat, so its
charge and statistics meet in the same cycle and its keep decision comes as
early as when the guard counted from the statistics. A larger block's
statistics may leave as early as the cycle after its last level beat, so
its charge can come later than its statistics. alr_tq's long path has a
block's statistics ready before its levels leave, and it sends them in the
cycle after the last level beat, so this is the common case for larger
blocks. Their keep decision is then in 9 cycles after the last level beat,
before the long inverse path can return the block's first residual beat (14
cycles and more after the last level beat by the figures of the Transform
page), so the wait does not hold the reconstruction.

``alr_md_pair`` therefore pairs the two by handshake. Each side waits in a
queue of eight entries, one for each job that alr_md_tu lets into the
forward path, until the other side of the same block arrives, and a side
that meets the other in its own cycle passes straight through. The bin
guard and the frame-bit guard take a block only when both sides are in.
The charge is registered in the guard's first stage and compared in the
second, so the keep decision comes two cycles after the later of the
charge and the statistics. The assertions of the pairing are:

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``pair_same_size``
     - The charge and the statistics that leave together are of the same
       block size
   * - ``pair_same_levels``
     - The charge counted as many non-zero levels as ``num_nz`` says
   * - ``pair_cbf_has_levels``
     - ``cbf`` is set exactly when the charge counted a non-zero level
   * - ``pair_one_side_waits``
     - The two queues never both hold an entry
   * - ``pair_charge_room``, ``pair_stat_room``
     - Neither queue is pushed when full

Synthesized alone at the slow corner (``make synth SYN_TOP=alr_md_charge``)
the charge unit has 9,645 cells, 1,488 of them registers, and meets the
2,500 ps clock with 251 ps of slack by the synthesis estimate. The pairing
has 1,671 cells with 1,222 ps of slack, and the guard 730 cells with 578 ps.

``make test-unit-md_charge`` checks the unit and the pairing against a
reference written from this section, on 6,000 blocks of every size and scan
with levels up to 32,767 and statistics before, with and after the charge,
and on blocks cut off by a soft reset. In the top-level tests, statistics
came before their charge in every run (cover point ``pair_stat_first``) and
never after it (``pair_charge_first``).

Cycle guard
-----------

S2 must finish every CTU within 2,850 cycles. Rather than count real cycles,
alr_md charges every CU a fixed number of cycles from the table below, each
an upper bound of what its evaluations take at the top level, and drops
optional evaluations of a CU when the charge of the whole CTU would
otherwise pass 2,850. The charges depend only on the CU list, so the model
reproduces every drop.

A CU runs at a *level* from 0 to 6. Each level drops one more evaluation, in
this fixed order:

.. list-table::
   :header-rows: 1

   * - Level
     - Dropped in addition
   * - 0
     - nothing
   * - 1
     - N×N of intra-only 8×8 CUs, which are coded 2N×2N
   * - 2
     - intra candidates 2 and 3 (every intra PU takes its candidate 0)
   * - 3
     - the quarter step of the fractional refinement
   * - 4
     - the half step of the fractional refinement (a PU may take a merge
       entry near its IME vector instead, see Fractional refinement)
   * - 5
     - the intra check of inter-allowed CUs (step 5)
   * - 6
     - the merge residual (step 3) and the residual pass of the searched
       vectors, so the CU is decided without costs (see Inter-allowed CUs)

A drop that does not apply to a CU leaves it unchanged, so an inter-allowed
CU runs the same at levels 0 and 1, and an intra-only CU the same at levels
2 to 6. The charges are given below in cycles. The charge Ref of a
refinement step follows the step's cycles on the Interpolation and SATD
page (Cycles). How the other charges cover the register stages added since
they were measured is given after the formula.

.. list-table::
   :header-rows: 1

   * - Charge
     - S = 8
     - S = 16
     - S = 32
   * - CtuCharge, once per CTU (start, source load, end of CTU)
     - 120
     - 120
     - 120
   * - CuBase, every CU
     - 12
     - 12
     - 12
   * - Skip, the merge list and skip check
     - 59
     - 74
     - 163
   * - MergeRes, the merge residual
     - 29
     - 36
     - 71
   * - Lists, the merge and AMVP lists of one PU
     - 6
     - 6
     - 6
   * - Snap, the choice of a merge entry near the IME vector of one PU
     - 1
     - 1
     - 1
   * - InterRes, the residual pass of the searched vectors
     - 40
     - 55
     - 100
   * - Cand3, three intra candidates of a 2N×2N PU
     - 24
     - 50
     - 160
   * - Cand1, the prediction of candidate 0 for the intra check
     - 12
     - 24
     - 60
   * - IntraRes, the intra residual of step 5
     - 20
     - 35
     - 70
   * - Loop4, one 4×4 PU of an N×N CU with its three candidates
     - 49
     -
     -
   * - FinalNxN, the chroma of an N×N CU
     - 25
     -
     -
   * - Final, the final pass of any other CU
     - 73
     - 131
     - 301
   * - FinalSkip, the final pass of a CU that is skip at the AZB test
     - 25
     - 33
     - 101

A refinement step of a w×h PU is charged::

    Ref(w, h) = 9 * ceil(w / 8) * ceil(h / 8) + C * (1 + G) + 29

with C = 1 for w ≤ 16 and 2 otherwise, and G = 3 for h = 4 and 4 otherwise.
The first two terms and 17 of the 29 are the cycles from the command to
``refine_valid_o`` on an idle engine. The other 12 cover the six stages of
the choice, the hand-over between steps and a command that waits behind the
last read of the engine's previous command. For example, Ref(8, 8) = 43,
Ref(8, 4) = 42, Ref(16, 16) = 70 and Ref(32, 32) = 183. The worst charge W(c, L) of
CU c at level L is then, with [x] = 1 when x holds and 0 otherwise:

* intra-only CU coded N×N (``nxn`` set, L = 0): CuBase + 4·Loop4 + FinalNxN;
* any other intra-only CU: CuBase + [L < 2]·Cand3(S) + Final(S);
* inter-allowed CU: CuBase + Skip(S) + Final(S)
  + [L < 6]·(MergeRes(S) + InterRes(S))
  + [L < 5]·(IntraRes(S) + [L < 2]·Cand3(S) + [L ≥ 2]·Cand1(S)),
  plus, for each PU of the CU's PartMode, Lists + [L ≥ 4]·Snap
  + ([L < 4] + [L < 3])·Ref(w, h).

For example, an 8×8 2N×N CU (two 8×4 PUs, Ref = 42) is charged 437, 437,
425, 341, 259, 227 and 158 at levels 0 to 6.

The guard starts each CTU with U = CtuCharge, plus 2·Ref(16, 16) = 140 in a
CTU with an anchor (Fractional refinement, CTU anchor). Before CU i of the CTU it
takes F = the sum of W(j, 6) over the CUs after i, and gives CU i the lowest
level L for which::

    U + W(i, L) + F <= 2850

Then U grows by W(i, L), except that a CU that ends as skip at the AZB test
(step 2) adds only CuBase + Skip(S) + FinalSkip(S). The floor, the starting U
plus W(j, 6) over all CUs, is at most 2,788 for any CTU (sixteen 8×8
two-PU CUs with an anchor), so level 6 always fits, and by induction so does every later CU. The
rule gives the early CUs of a CTU their full evaluation and lets the later
ones fall back.

The charges are not derived from the engines' latencies stage by stage.
They began as the largest cycles measured per CU kind and level at the top
level and in the unit test (see Cycle budget), rounded up with some margin
and split into the parts above. Four later changes added cycles, and the
table carries them as follows:

.. list-table::
   :header-rows: 1

   * - Change
     - Cycles it adds
     - Charges raised
   * - Register on alr_tq's inverse beats
     - 1 per final pass or 4×4 PU, whose reconstruction the sequencer waits
       for one cycle after alr_tq's last residual beat
     - Final, FinalSkip, FinalNxN and Loop4 by 1
   * - Cost sum over two stages
     - 1 per CU that compares costs (levels 0 to 5), in the cost states
     - MergeRes by 1
   * - One-read skip check (Interpolation and SATD, Cycles)
     - five candidates back to back take 39, 50 and 129 cycles for S = 8,
       16 and 32, against 36, 46 and 116 by the earlier engine's rule for
       refinement points (5·Rd(S, S) reads, the last result 16 cycles
       after the last read)
     - Skip by 3, 4 and 13
   * - One-read prediction of the searched vectors
     - not derived
     - InterRes by 10, 15 and 30

The last row is a measured allowance and not a bound. With the earlier
charges, 8×8 2N×2N CUs at level 5 took up to 214 cycles against 204 in
``make test-top-s2_inter_8x8_64x64``, and the first three rows account for
5 of the 10. The 15 and 30 cycles of the larger sizes are an estimate,
because no test has measured a 16×16 or 32×32 CU at level 5 with the
one-read refinement. A CU kind or an engine timing that no test has
measured could therefore exceed its charge, so every simulation asserts that
each CU's cycles stay within the charge the guard added for it
(``seq_cu_within_charge``), and that a CTU's cycles in S2 stay within its
final U (``seq_cycles_within_charge``). Because a CU can start while the one
before it finishes (Two CUs in flight), a CU's cycles are counted from the
end of the CU before it to its own end, where a CU ends at its retire or,
without a tail, in its last state. The first CU counts from the cycle
before it starts. The sum of these counts over a CTU is its cycles from the
first CU's start to the last CU's end, so the per-CU check still bounds the
CTU.

A CTU's cycles run from its slot start to its ``done_o``, less the cycles in
which the end of the CTU waits only for the memory port to take the motion
field. AXI4 bounds no ready latency, so no charge could cover them. A cycle is
left out when the sequencer is in ``SCtuWait``, the motion-field writer offers
its request or beat without ready, and the copy-out, the edge data and the
coefficient store are idle. Behind a memory port that takes the two writes as
they are offered, nothing is left out.

The level of each CU goes into its syntax record as ``guard_level`` and into
the decision trace, whose CU line ends with ``guard L``. The hardware must
finish every CTU within its final U, with the cycles counted as above.

CU syntax record
----------------

One ``cu_syn_t`` per CU, in z-order at index 0 to ``num_cu`` − 1 of the bank.
Every field that does not apply to the CU is zero.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``x8``, ``y8``, ``log2_size``
     - position in 8-sample units in the CTU, log2 of S
   * - ``pred``, ``part``
     - skip (part 2N×2N), inter or intra (2N×2N or N×N)
   * - ``merge_flag[p]``, ``merge_idx[p]``
     - per PU of skip and inter CUs; the index only when the flag is set
   * - ``mvp_flag[p]``, ``mvd[p]``
     - per AMVP PU, the difference to the chosen predictor
   * - ``mv[p]``
     - final vector of each PU of skip and inter CUs (PU 1 zero for 2N×2N)
   * - ``prev_intra_flag[k]``, ``mpm_idx[k]``, ``rem_mode[k]``, ``luma_mode[k]``
     - per intra PU (k = 0 only for 2N×2N); the MPM index or the remaining
       mode as HEVC codes them
   * - ``chroma_pred_mode``, ``chroma_mode``
     - 4 and the mode of PU 0, for intra CUs
   * - ``rqt_root_cbf``
     - 1 for an inter CU with any coded residual, else 0
   * - ``cbf_luma[t]``
     - per luma TU in z-order (bit 0 only for one TU)
   * - ``cbf_cb[t]``, ``cbf_cr[t]``
     - per chroma TU in z-order (bit 0 only for one chroma TU per component)
   * - ``guard_level``
     - the cycle guard's level of the CU, 0 to 6 (see Cycle guard)
   * - ``frame_guard``
     - 1 when the frame-bit guard of the Rate control page forced the CU
       into its forced form
   * - ``qp_delta_coded``, ``qp_delta``
     - set on the CU that codes the QG's delta, with its value
   * - ``qp_y``
     - QpY of the CU

``ctu_syn_t`` holds the split as coded (crossing nodes split), ``num_cu`` and
``bin_bound``.

Buffers for S3 and S4
---------------------

Levels are stored at their position in the CTU for luma and in the CTU's
16×16 chroma blocks for Cb and Cr. ``coef_sb_t`` element 4·r + c is the level
at row r and column c of the sub-block. Only sub-blocks of TUs with cbf set
are defined. A ``rec_rd`` row returns 32 luma samples, or 16 chroma samples in
the low half with the high half zero.

Deblocking edge data
--------------------

``bs_v[e][s]`` is the boundary strength of the vertical edge x = 8e for rows
4s to 4s + 3, and ``bs_h[e][s]`` of the horizontal edge y = 8e for columns 4s
to 4s + 3, from the final modes as HEVC defines them (clause 8.7.2.4):

* 0 when the edge is on the picture edge, or is neither a TU nor a PU
  boundary;
* 2 when either side is intra;
* 1 when the edge is a TU boundary and either side's luma TU has cbf set
  after the bin guard;
* 1 when either vector component differs by 4 or more quarter samples;
* 0 otherwise.

Edges x = 0 and y = 0 use the left CTU and the row above. ``qp_y[i]`` is the
QpY of the 8×8 block at x = 8(i mod 4), y = 8(i div 4). ``sao_off`` is set
when the frame-bit guard of the Rate control page ended the CTU with
``forced`` set.

Motion field
------------

At the end of each CTU alr_md writes the entries of its 16×16 blocks (format
on the Interface page): the vector of each block's top-left 4×4 and its inter
bit, with the vector zero for intra. Each 16×16 row of the CTU is one beat of
16 bytes. Entries of blocks whose top-left sample is outside the picture have
their strobes clear, and a beat with no strobe set is not written.

Row-above buffers
-----------------

alr_md keeps, 1920 luma samples wide, the reconstructed bottom line of the
row above (luma, Cb and Cr) and per 4×4 column its vector, inter bit and luma
cbf. A CTU reads its part (x − 4 to x + 35 in luma) when it starts and writes
its bottom line when it ends. The entry at x − 1 (x − 4 for motion) belongs to
the previous CTU's columns and is overwritten before this CTU starts, so the
previous CTU copies it into a corner register when it reads its own part.

Engine order
------------

alr_tq promises order but no latency, and the level beats of one block can
leave before the statistics of the block ahead of it. alr_md therefore keeps
the job order twice: one copy retires with a block's last level beat and
places its levels, the other retires with its statistics.

The bin guard decides a final TU two cycles after the later of its
statistics and its charge (Bin guard, Block charge), and alr_md passes every
decision to alr_tq as the release of the next inverse block
(Internal interfaces page). alr_tq returns no residual beat of a block before
its release, so the reconstruction always knows whether to add the residual,
whatever the latencies. alr_md still holds a 4×4 block in its level FIFO until
the decision is in, and asserts that every release is taken in its cycle
(``md_release_taken``) and that the decision is there before the first
residual beat (``tu_keep_before_residual``).

Every residual beat from alr_tq is registered on alr_md's side before the
store adds it to the prediction. Without that register the path from
alr_tq's inverse row valid through the store's add and clip into the
reconstruction flops was too long for the 2,500 ps clock. A TU's
reconstruction is therefore complete one cycle after alr_tq's last residual
beat, and the next 4×4 PU of an N×N CU starts its candidates a cycle later
than it would without the register.

The distortion of the searched vectors is summed in two 20-bit halves,
because one 40-bit accumulator missed the clock. Each statistic is added a
cycle after it arrives, and the low half's carry reaches the high half with
the next add or, after the last one, in the following cycle. The last
statistic can end the evaluation, so its carry may still be pending in the
first cycle of the cost states. That is harmless, because the cost unit
takes the inter sum in its third cost cycle (step 2, after skip and merge).
The rule that ``decide_inter_settled`` asserts is therefore that the carry
is clear when the cost unit takes the inter sum and when a CU starts and
clears the sum, and not in every cycle of the cost states.

FME and intra prediction beats share the write port of the working store.
FME beats take the port, and an intra beat that meets one waits in a
four-entry buffer, because neither engine can be stalled. The sequencer does
not overlap FME and intra prediction work yet, so the buffer stays empty
today. Residual beats of a CU in its tail cannot be stalled either, so the
next CU writes no prediction until the tail has ended, and the port has one
writer in every cycle (``md_one_store_writer``). An overlap of more than four intra beats with FME beats would
overflow it, and an assertion (``pred_ip_wait_room``) checks that it never
does.

With two CUs in flight (see below) the job order of alr_tq stays the coding
order, because a CU offers no transform job until the CU before it has
retired. The bin guard therefore decides every TU of CU i before any TU of
CU i+1, and the release handshake above needs no change.

The coefficient store writes a strip of four level rows in as many cycles as
the strip took beats. A wide TU followed at once by a narrower one leaves
strips waiting, and a queue of four strips covers the worst case (the last
strip of a 32×32 TU followed by 4×4 blocks).

Sequencer blocks
----------------

The S2 sequencer (``alr_md_seq``) has one state machine for the CU under
way, whose state every other block of the sequencer decodes, and a tail
block that finishes the transforms of the CU before it. The state machine
owns the CU's choice and the counters that pace the engine commands and
transform jobs. The other blocks keep the data of their own step and follow
the state.

===================  =====================================================
Block                Work
===================  =====================================================
``alr_md_fsm``       CU walk, state machine, choice, final-pass counters
``alr_md_pu``        Merge requests, skip check start, refinement steps and
                     the coding of each searched vector
``alr_md_ipu``       MPM lists, candidate refinement, intra modes and their
                     coding, intra prediction commands and the copy of kept
                     candidate predictions
``alr_md_decide``    Evaluation statistics, cost unit, the RD pick and the
                     rate of that pick for the frame-bit guard
``alr_md_budget``    Cycle guard level of each CU and what it drops, and in
                     simulation the cycles of each CU against its charge
``alr_md_cmd``       FME commands and transform jobs of the current state
``alr_md_record``    Syntax record and 4×4 facts of the CU under way, or of
                     the CU in its tail as it retires
``alr_md_tail``      Copy of a decided CU whose transforms still run, its
                     coded block flags and the time it retires
===================  =====================================================

The frame-bit guard and step 6 read the same pick in ``alr_md_decide``, so
the rate that the guard sees is always the rate of the choice that the costs
make.

Two CUs in flight
-----------------

An inter or merge CU spends most of its final pass waiting for alr_tq and
the reconstruction of its last TUs. We let the next CU start in that time.
When such a CU has had its last final-pass job accepted by alr_md_tu, and its
intra candidates are back, the state machine *hands it over*: it goes on to
the next CU in z-order, and ``alr_md_tail`` keeps a copy of the decided CU
(``cu_snap_t``: choice, vectors and their coding, intra modes, merge list,
guard level). The tail collects the CU's coded block flags as alr_md_tu
finishes each TU, and the CU *retires* in the first cycle in which alr_md_tu
is idle. Its syntax record, its 4×4 facts and its QpY are written then.
``alr_md_record`` takes its inputs from the copy while the CU retires.

Everything of CU i+1 that needs CU i's results waits for them:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Work of CU i+1
     - Waits for
   * - Cycle guard level
     - nothing, because CU i is charged at its handover
   * - Merge and AMVP lists, MPM list
     - nothing more, because CU i's vectors, inter bits and modes go into
       the 4×4 facts at the handover (its cbf bits follow at the retire)
   * - Skip check SATDs and refinement steps
     - nothing, because they only read the reference and the source
   * - Intra candidates, every prediction into the working store (merge,
       searched vectors, intra check, final pass) and every transform job
     - the end of CU i's tail, five cycles after its retire
   * - Start of a quantization group
     - CU i's retire: such a CU is never handed to (its QP prediction needs
       CU i's QpY)
   * - First CU of the bottom half of the CTU
     - CU i's retire, because its start releases the top half for the copy
       into the reconstruction bank

Predictions wait because the residual beats of CU i own the store's write
port and neither they nor alr_fme's beats can be stalled, and intra work
because it reads CU i's reconstruction as neighbours. Transform jobs wait so
that alr_tq serves CU i's jobs first and every keep of CU i is made before
CU i+1 offers a job (design review RS-4). The bin guard and the frame-bit
guard take the start of CU i+1 only at CU i's retire, and count the later
CUs from the CU they have started, so they see the CUs one after another
exactly as without the overlap. The QP unit has nothing to do at the start
of a CU inside a quantization group, and takes CU i's end at its retire.
The five cycles after the retire cover the three register stages through
which the frame-bit guard forms its room for a CU, before CU i+1 can reach
its decision.

Only inter and merge final passes hand over. Skip CUs have no transform
jobs, an inter-allowed CU that ends intra and every intra-only CU still run
their final pass before the next CU starts, and the last CU of a CTU ends
before the CTU does. In an I CTU the next CU's candidates need the
reconstruction of the one before, so nothing overlaps there.

Working store
-------------

The working store holds the CTU's source and, in the same layout, its
reconstruction, which first takes each block's prediction and then has the
inverse residual added in place. Rows 0 to 31 are luma, 32 to 47 Cb and 48
to 63 Cr, 32 samples wide (chroma rows use the low 16).

The source for the transform passes sits in 16 single-port RAMs of 64 words,
each word a pair of samples. The pairs of a row are rotated across the RAMs
by the row's low bits, so that a loaded row and every TU beat (one row of 32,
two rows of 16, or four rows of 8 or 4 samples) meet each RAM once. Pair p
(columns 2p and 2p + 1) of row r sits in RAM::

    b = 4 * ((p[3:2] + {r[0], r[1]}) mod 4) + (p[1:0] xor {r[2], 0})

at address r. alr_md_tu gathers each residual beat into a two-entry queue
in front of alr_tq, so the store's selects and the subtraction end in a
register. It tells the store which beat it will gather in the next cycle,
and the store reads that beat's words a cycle ahead. A job's first beat is
gathered while its command is offered, and the queue refills in the cycle
its head leaves, so beats reach alr_tq in the same cycles as when they were
gathered at the port (assertion ``tu_resid_ahead``). The load writes a
row into every RAM and no transform job starts before the load is done, so
the two never meet. The intra candidates read an 8×8 luma tile of the source
every cycle while the load and the transform passes run, and take it from a
luma copy in flops.

The reconstruction is written by one beat a cycle (prediction, candidate
copy or residual) while the transform passes, the intra neighbours and the
copy into the reconstruction bank read it, so it stays in flops (see the
Architecture document). A beat is rotated by its first row before it is
stored, so that sample (r, c) of the store takes lane
((r mod rows per beat) · w) + (c mod w) of the rotated beat, where w is the
block width. A residual beat reads its prediction rows first, as a TU beat
does, and adds to them lane by lane. It gathers the prediction straight
into the rotated order of the beat, so that the selects of the rotation
are worked out beside the prediction read and not after the add.

A beat is written into the array one cycle after it arrives. It is
registered whole, with its row and column enables and its width, and the
write enables and the lane choice of each of the 2,048 samples therefore
start at registers, not at the sequencer's or alr_tq's outputs. Until the
beat is written, every reader (the transform passes, the residual add, the
intra neighbours, the left column and the copy into the reconstruction
bank) sees the array with the pending beat laid over it. That view holds
exactly what the array would hold had the beat been written in its own
cycle, so no reader and no cycle of S2 sees the register. The width is
kept in 16 copies, one for each row mod 16, because it chooses the lane of
every sample. Without the register, the path from alr_fme's prediction
valid through the write arbitration, the residual add and the scatter into
the array missed the clock by 1,479 ps at the slow corner after detailed
placement.

A transform pass reads the reconstruction in two steps. The rows of a beat
are consecutive, so its one to four rows fall into the four row banks of the
store (the rows with the same row mod 4), one row each. Every column first
picks one row of each bank, a choice of 16, and every lane then picks its
bank and one of eight columns. A TU is at least 4×4 and aligned to its size,
so lane i always reads a column that is i mod 4. For example, a 4×4 Cb TU at
x = 4, y = 8 reads store rows 40 to 43, which are row 10 of banks 0 to 3,
and lane 6 (row 41, column 6) picks bank 1 and column 6 of the second group
of four. The bank rows are worked out from the generator's next beat, as the
source addresses are, and every column registers its own copy of them, so
no select of the read drives more than the muxes of one column. With one
copy of the row selects for the whole array, the layout built a tree of
about 20 buffers from each select bit to the read muxes, and the path into
alr_md_tu's residual queue missed the clock by 1,124 ps at the slow corner.
A residual beat reads its prediction rows in the same two steps, with the
bank rows worked out in its own cycle. The copies of the bank rows and of
the pending width carry the ``keep`` attribute, because synthesis would
otherwise merge registers that always hold the same value.

Cycle budget
------------

The table gives the charge of the worst CTUs of each kind, which bounds S2
for them. A is CtuCharge plus the sum of W(c, 0), the charge with nothing
dropped, and the floor is CtuCharge plus the sum of W(c, 6).

.. list-table::
   :header-rows: 1

   * - CTU
     - A
     - Floor
     - Levels chosen by the guard
     - Final charge U
   * - I or refresh band, sixteen 8×8 N×N CUs
     - 3,848
     - 1,480
     - CUs 0 to 8 at 0, 9 at 1, 10 to 15 at 2
     - 2,836
   * - P, sixteen 8×8 N×2N CUs (4×8 PUs)
     - 7,176
     - 2,648
     - CU 0 at 3, CUs 1 to 15 at 6
     - 2,833
   * - P, sixteen 8×8 2N×N CUs (8×4 PUs)
     - 7,112
     - 2,648
     - CU 0 at 3, CUs 1 to 15 at 6
     - 2,831
   * - P, sixteen 8×8 2N×2N CUs
     - 5,704
     - 2,536
     - CU 0 at 0, CU 1 at 4, CUs 2 to 15 at 6
     - 2,835
   * - P, one 32×32 2N×nU or 2N×nD CU (AMP at 32×32, the largest AMP
       charge)
     - 1,453
     - 610
     - 0
     - 1,453
   * - P, four 16×16 nL×2N or nR×2N CUs (AMP at 16×16)
     - 2,716
     - 1,044
     - 0
     - 2,716

For example, the first CU of the N×2N CTU would be charged 441 at level 0.
The fifteen CUs after it have a floor of 15 × 158 = 2,370, which leaves
2,850 − 120 − 2,370 = 360, so CU 0 takes level 3 (343). CU 1 then has
2,850 − 463 − 14 × 158 = 175 left and takes level 6 (158), as does every
later CU. The guard acts on I CTUs of sixteen N×N CUs too,
because the 4×4 loop runs its candidates and the winner's transform one
after another (Intra refinement), so the last seven CUs are coded 2N×2N.

The worst CTUs measured so far, with the final charge U of the same CTU.
The top-level rows were measured with the tail overlap of Two CUs in flight,
and in I pictures, where nothing overlaps, the worst CTU is the N×N CTU of
every test. The P rows give the worst P CTU of the test, and the serial
column the same test before the overlap.

.. list-table::
   :header-rows: 1

   * - Run
     - Measured
     - Charged
     - Serial sequencer
   * - ``make test-unit-md``, picture 3 (I, sixteen 8×8 CUs with N×N set)
     - 2,347
     - 2,836
     - 2,283
   * - ``make test-unit-md``, picture 4 (P, sixteen 8×8 CUs)
     - 2,044
     - 2,808
     - 1,789
   * - ``make test-top-s2_inter_8x8_64x64``, P
     - 2,294
     - 2,808
     - 2,606 (charged 2,791)
   * - ``make test-top-s2_intra_nxn_64x64``, I
     - 2,437
     - 2,836
     - 2,437
   * - ``make test-top-bins_noise_p010_64x64``, P
     - 2,301
     - 2,833
     - 2,637
   * - ``make test-top-s2_amp_128x64``, P
     - 2,284
     - 2,848
     - not recorded

The unit test's interpolation model answers sooner than alr_fme. Its
transform model takes the short path's latencies of the Transform page for
4×4 blocks (levels 6 cycles after the residual beat, statistics 7 cycles
after the level beat, residual 5 cycles after the level beat) and returns
a larger block's statistics in the cycle after its last level beat. Its
rows come from its Verilator run, and its event simulator run gives up to
2,337 cycles in picture 3 and 2,046 in picture 4. Before the transform
model took these latencies it returned every block's statistics in the
cycle after its levels, and the unit test measured 2,296 and 1,755 cycles.
Its serial figures were taken on an earlier state of the design and not
measured again on the one the overlap was built on, so the change in
picture 3, where nothing overlaps, is not explained by the overlap. The
top-level rows were measured under Verilator with the charges of the Cycle
guard section, Ref and Snap included. Per CU, the closest margins over
every test of ``make test`` are a 16×16 nL×2N CU at level 6 (228 cycles
against 231), 8×8 2N×2N CUs at level 6 (147 against 151) and 8×8 two-PU
CUs at level 6 (154 against 158). Of the CUs that run a refinement step
(levels 0 to 3), the closest is an 8×8 N×2N CU at level 3 (310 cycles
against 343). ``seq_cu_within_charge`` and ``seq_cycles_within_charge``
held in every test of ``make test``.

Most of an 8×8 CU at level 6 is serial engine latency. In a P CTU of
``s2_inter_8x8_64x64`` that took 2,587 cycles without the overlap (picture
1, CTU 0, run with ``+md_states``), a CU spent about 41 cycles in the skip
check, 21 predicting the searched vectors, 24 predicting the final pass, 12
issuing its transform jobs and 37 waiting for their transform and
reconstruction. The overlap hides most of the last 37 under the next CU's
skip check, and that CTU now takes 2,185 cycles. The worst P CTU of the
test took 2,606 cycles (picture 2, CTU 0) before the overlap. With the
overlap and the refinement charge of the step's own cycles, which leaves
more CUs at low levels, the worst P CTU is CTU 2 of picture 1, 2,294 cycles
against its charge of 2,808.
The unit test's engine models are faster, mostly in the skip
check, whose five alr_fme commands took about 43 cycles per CU at the top
level against 15 in the unit test. An N×N CU spends most of its 197 to 212
cycles in the candidate comparison and in the transform and reconstruction
of each 4×4 PU, one after the other.

With ``+md_cycles`` the simulation prints ``md_cycles ctu N cycles M charged
U port_wait W`` for every CTU in S2, where M is counted as
``seq_cycles_within_charge`` counts it and W gives the cycles left out of it.
For every CU it prints a line ``md_cu`` with its size, PartMode, level,
measured cycles (from the end of the CU before it to its own end, as
``seq_cu_within_charge`` counts them) and charge. A CU that ends in the cycle
of the soft reset's clear belongs to the abandoned CTU and is neither
checked nor printed. ``+md_states`` adds the
cycles the sequencer spent in each state over the CTU.

Before the cycle guard and the fractional refinement, the unit test
(``make test-unit-md``) measured 3,187 cycles (Verilator) and 3,196 (event simulator), and the
top-level tests up to 3,037 (``make test-top-ring_wrap`` with
``+md_cycles``). With the fractional refinement and the charges of the
previous table (four levels, Loop4 of 32 and no level for the residual
passes), the top-level tests measured up to 3,770 cycles
(``make test-top-bins_noise_p010_64x64``).
