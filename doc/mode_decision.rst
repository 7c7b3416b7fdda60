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
as soon as the CU starts and runs the residual passes of steps 3 to 5 without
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
4. **Searched vectors.** Each PU takes its IME vector ``pu_mv[node][p]``.
   PU 0's merge and AMVP lists are built first. When the vector equals the
   vector of a merge candidate, the PU is coded by merge with the lowest such
   index. Otherwise it is coded by AMVP with the predictor whose difference
   costs fewer bits, predictor 0 on equal bits. PU 1's lists are built only
   after PU 0's coding is fixed, with PU 0's motion visible as a neighbour.
   The prediction of all PUs is transformed and quantized as the CU's TUs
   (see Transform units), and J_inter uses the sum of their ``distortion``.
   When alr_fme reports a PU out of the window, the candidate is dropped.
5. **Intra.** The three candidates of the CU-sized PU are refined as for
   intra-only CUs (see below), and the best is transformed and quantized to
   give J_intra.
6. **Choice.** The costs are compared in the order skip, merge, inter, intra,
   with the earlier one winning on equal cost.

A 2N×2N CU whose PU is coded by merge (the merge choice, or a searched
vector equal to a merge candidate) and whose final residual is all zero is
coded as skip with the same index, because HEVC infers its luma cbf. Any
other inter CU with no residual is coded with ``rqt_root_cbf`` clear.

The half- and quarter-sample refinement of step 4 is later work. Until it is
built, the searched vector of a PU is its IME vector, and the refinement will
replace that vector before the merge comparison and the AMVP choice.

The AZB threshold is AzbThr(q) = round(2 · 2^((q − 4) / 6)), a table of 64
entries in ``alr_md_pkg`` made by ``gen_md_tables.py`` next to the RTL. SATD
is the value of alr_fme's SATD engine as the Interpolation page defines it,
and ``distortion``, ``cbf`` and ``pzb`` are alr_tq's as the Transform page
defines them. The RD comparison assumes that ``distortion`` is on the same
scale as a sum of squared sample differences.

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
     - one of 4
   * - 16×16 and 32×32 inter other than 2N×2N
     - four of S / 2, z-order
     - four of S / 4 (see below)

Intra luma TUs of N×N use the 4×4 DST. The four chroma TUs of 16×16 and 32×32
split CUs are not coded and their chroma is the prediction alone, because
``cu_syn_t`` holds one chroma cbf per component and CU. This is lifted when
the record carries one chroma cbf per TU.

Final pass
----------

The chosen mode is predicted and reconstructed. Where the evaluation already
left the same prediction in the working store (the searched vectors, or an
intra PU of up to 8×8 whose candidate prediction is kept), it is reused,
which gives the same samples. For skip and inter CUs
the luma prediction of every PU and then the chroma prediction (Cb and Cr,
from alr_fme) are placed first, then the luma TUs are quantized in z-order,
then the Cb TUs and the Cr TUs. For intra CUs with one luma TU the order is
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

The target of the QG is ``qg_qp`` of its first 8×8 block in z-order. The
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
(Cycle costs). The guard charges every CU a fixed amount for its syntax
without residual, every kept transform block an upper bound on the commands
and idle cycles of its ``residual_coding``, and every CTU a reserve.

For a block of log2 size L (2 to 5, luma or chroma) with statistics N =
``num_nz`` and A = ``abs_sum``, in integers with ``/`` rounding down::

    NSB     = 4^(L - 2)                  sub-blocks
    G       = min(NSB, N)                sub-blocks with a level, at most
    P       = min(NSB, N + 1)            sub-blocks coded, at most
    Lg      = number of bits of A        (0 for A = 0)
    S       = min(A, N * Lg)
    R       = min(N, max(A - N, 0) + max(N - 8, 0))
    regular = 2(2L - 1) + max(NSB - 2, 0) + 16P + min(N, 8G) + G
    bypass  = (L - 1)/2 + (N + 3G)/4 + R + (S + R)/2
    idle    = 6 + 2P                     when NSB = 1
              9 + NSB + 2P               when NSB > 1
    cycles  = regular + bypass + idle

The regular term counts the last-position prefixes, the coded sub-block
flags, the significance flags, and the greater-1 and greater-2 flags. The
bypass term counts commands, not bins, because alr_cabac sends each bypass
string in groups of up to four. (L - 1)/2 covers the last-position suffix,
(N + 3G)/4 the sign strings (one per sub-block), and R + (S + R)/2 the
strings of ``coeff_abs_level_remaining``. R bounds the number of those
strings, because only a level above 1 or a level past the eighth of its
sub-block codes one, and a level of B bits needs at most 1 + ceil(B/2)
commands for it. The idle term is the coded-block row of the idle table in
the Entropy coding document.

Each CU counts CuCycles = 97, the largest residual-free CU: a 32×32 AMP CU
with two AMVP PUs whose MVD components each take 8 commands, its split
transform tree with every chroma flag, and the largest QP delta, which gives
73 commands and 24 idle cycles. The CTU counts a Reserve of 400 for SAO
syntax (at most 111 commands and 20 idle cycles), the split flags, the
segment end, the context initialization of row 0, the headers at the start
of a row and the tail from the last command to ``done_o``.

When a CU starts, ``used`` grows by CuCycles. A block with ``cbf`` set keeps
its residual when::

    used + cycles + CuCycles * (CUs after this one) + Reserve <= 2850

and ``used`` then grows by cycles. Otherwise the block is coded with cbf
clear. ``ctu_syn.bin_bound`` is the final ``used`` plus Reserve. With sixteen
CUs and no residual the bound is 1,952, so the guard can always be met.

For example, a 4×4 block with N = 16 and A = 30 has P = G = 1, Lg = 5,
S = 30 and R = 16, so regular = 6 + 0 + 16 + 8 + 1 = 31, bypass = 0 + 4 + 16
+ 23 = 43, idle = 8 and cycles = 82.

The charge is formed in one register stage and compared in the next, so the
keep decision comes two cycles after the statistics. Synthesized alone at the
slow corner (``make synth SYN_TOP=alr_md_guard``) the guard has 1,117 cells
and meets the 2,500 ps clock with 53 ps of slack by the synthesis estimate.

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
   * - ``cbf_luma[t]``, ``cbf_cb``, ``cbf_cr``
     - per luma TU in z-order (bit 0 only for one TU), per chroma component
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
QpY of the 8×8 block at x = 8(i mod 4), y = 8(i div 4).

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

The bin guard decides a final TU two cycles after its statistics. A 4×4 block
waits in the level FIFO until that decision is in, because the short path
would otherwise return the residual first. Blocks of 8×8 and up enter the
inverse path with their levels and rely on the long path taking longer than
the statistics and the guard. In the main_nv12_64x64 top-level test an 8×8
block had its decision 5 cycles after its last level beat and its first
residual beat 15 cycles after, and a 4×4 block had its decision 8 cycles
after its level beat against 6 cycles through the short path. alr_md asserts
that the decision is there before the first residual beat
(``tu_keep_before_residual``).

The coefficient store writes a strip of four level rows in as many cycles as
the strip took beats. A wide TU followed at once by a narrower one leaves
strips waiting, and a queue of four strips covers the worst case (the last
strip of a 32×32 TU followed by 4×4 blocks).

Cycles
------

With ``+md_cycles`` the simulation prints ``md_cycles ctu N cycles M`` for
every CTU in S2. The budget is 2,850 cycles for sixteen 8×8 CUs with no early
exit, inside the 3,200-cycle slot. The unit test (``make test-unit-md``)
drives alr_md with behavioral engine models that have the latencies the
engine pages give (the interpolator model has a fixed latency of 6 cycles),
and its pictures 3 and 4 are that worst case. The top-level tests run the
real engines.

.. list-table::
   :header-rows: 1

   * - Run
     - Worst CTU (cycles)
   * - ``make test-unit-md``, default seed, Verilator
     - 3,187
   * - ``make test-unit-md``, default seed, event simulator
     - 3,196
   * - ``make test-top-main_nv12_64x64`` with ``+md_cycles``
     - 2,827
   * - ``make test-top-main10_p010_64x64`` with ``+md_cycles``
     - 2,932
   * - ``make test-top-edge_72x40`` with ``+md_cycles``
     - 2,302
   * - ``make test-top-ring_wrap`` with ``+md_cycles``
     - 3,037

The unit-test worst case and the ring_wrap test miss the 2,850 budget, and
the unit test leaves only a few cycles of the slot. In I pictures the chroma of a CU can only be predicted once the
mode of PU 0 is known, and for N×N CUs its TUs go to the transform ahead of
the luma TUs, so about 20 cycles per CU are spent before the first luma TU
starts. Each 4×4 PU then waits for the reconstruction of the one before it
(prediction, SATD, forward and inverse transform and the bin guard), so 64
such PUs take most of the slot.
