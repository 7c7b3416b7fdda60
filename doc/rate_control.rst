Rate control
============

alr_rc sets the QP of every CTU in S1, the quantizer target of each
quantization group and the two lambdas that the searches and mode decision
use. In CBR and capped VBR the CTU QP follows a virtual buffer that is fed
with the coded bits that alr_cabac reports per CTU. Adaptive quantization
moves each quantization group away from the CTU QP according to the source
activity that alr_rc measures on the S1 source broadcast, and the same
activity, compared with the previous picture, detects scene cuts. Every rule
below uses integer arithmetic on the coding index, the source and the active
configuration only, so it never depends on memory latency or backpressure.
Software writes both a frame and a CTU bit target, so no rule divides.

The record
----------

alr_rc gives one ``rc_res_t`` per CTU in S1:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``ctu_qp``
     - The CTU QP with the ROI offset, see QP of a CTU
   * - ``qg_qp[g]``
     - Quantizer target of the 8×8 block g (z-order in the CTU), the same
       for every block of one quantization group
   * - ``md_lambda``, ``ime_lambda``
     - Looked up from ``ctu_qp``, see Lambdas
   * - ``bit_allow``
     - Frame-bit allowance of the CTU, see Frame-bit guard

``res_valid`` pulses when ``ctu_qp`` and the lambdas are valid, six cycles
after the slot pulse. ``qg_valid`` and ``done`` pulse together when the whole
record is valid, eight cycles after the last luma row of the source broadcast
(about 45 cycles after the slot pulse). The record holds until the next slot.

All quantities on this page are exact integers. ``>>`` is an arithmetic shift
right, ``clip(x, lo, hi)`` is ``max(lo, min(x, hi))`` applied in that order
(so ``lo`` wins when the bounds cross), and QpBdOffsetY is
6 × (``bit_depth`` − 8). ``F``, ``C`` and ``P`` are ``rc_frame_bits``,
``rc_ctu_bits`` and ``rc_peak_bits`` of the picture named in the rule, ``N``
is ``ctu_cols`` × ``ctu_rows``, and n is the coding index of a CTU in its
picture (0 to N − 1, raster order).

QP of a CTU
-----------

Every mode first forms the rate-control QP ``Q(n)`` of the CTU. In fixed-QP
mode ``Q(n)`` is ``init_qp``. CBR and capped VBR are given below. ROI and
adaptive quantization are then added, and the clamps of the frame
configuration and the legal range are applied last::

    legal(x)  = clip(clip(x, min_qp, max_qp), -QpBdOffsetY, 51)
    ctu_qp    = legal(Q(n) + roi)
    qg_qp[g]  = legal(Q(n) + roi + aq[g])

``roi`` is the CTU's ``roi_offset`` from ``ctu_info_t`` when ``roi_en`` is set
(already clamped to −51..51 by alr_fetch) and 0 otherwise. ``aq[g]`` is the
adaptive offset of the quantization group that holds block g when ``aq_en``
is set, and 0 otherwise. The legal range wins when software programs a
``min_qp``..``max_qp`` window outside it. For example, in Main with
``init_qp`` 30, ROI −40 and ``min_qp`` −10, ``ctu_qp`` is −10 and a group
with AQ offset −3 stays at −10.

These values are quantizer targets only. alr_md derives the actual QpY of
each CU in decoding order, as the Mode decision document describes under QP
derivation, so a group without coded residual takes the predicted QP and a
target that a single delta cannot reach from the predictor is clamped there.

Virtual buffer
--------------

CBR and capped VBR share one virtual buffer with a fullness ``V`` in bits. It
fills with the bits that alr_cabac reports for each CTU and drains by ``C``
per CTU. Because CTU n is in S1 while CTUs n − 1 to n − 3 are still in S2 to
S4, the QP of CTU n uses the bits of CTUs 0 to n − 4 of its own picture only.
How far the picture has run over its plan when CTU n is due is::

    E(n) = sum of bits(m) for m = 0 .. n-4  -  C * max(0, n - 3)

which is negative when the picture runs under its plan. Values are read as
levels, the number of steps of a unit ``U`` that a value has reached::

    level(x, U, J) = number of j in 1 .. J with x >= j * U

A negative value is at level 0, and with ``U`` = 0 every value of 0 or more is
at level J.

The buffer itself moves once per picture. With ``V0`` the fullness at the
start of the picture and ``B`` the sum of the bits of all its CTUs, the
picture is closed, with its own configuration, when its last CTU has
reported its bits::

    V1  = clip(V0 + B - C * N, 0, 2^32 - 1)
    A   = F - (V1 >> 1)                         in CBR
    A   = F - (V1 >> 3)                         in capped VBR
    r   = 8 if A <= 0, otherwise the number of k in {4, 6, 9, 11, 16, 24, 32, 48}
          with 8 * B >= k * A
    Qf  = clip(clip(Qf + I[r], min_qp, max_qp), -QpBdOffsetY, 51)

``A`` is what the next picture should spend so that it drains half of the
buffer in CBR, or an eighth in VBR, where the buffer is meant to carry the
average over several pictures. ``r`` measures this picture's bits against
that aim in eighths (below a half, three quarters, nine eighths and so on),
and the frame step ``I`` moves the frame QP ``Qf`` by about the QP change that
would bring the bits onto the aim:

=====  ====  ====  ====  ====  ====  ====  ====  ====  ====
r      0     1     2     3     4     5     6     7     8
=====  ====  ====  ====  ====  ====  ====  ====  ====  ====
I      −3    −1    0     +1    +2    +3    +4    +5    +6
=====  ====  ====  ====  ====  ====  ====  ====  ====  ====

For example, a CBR picture of 32 CTUs with ``F`` 1,375 and ``C`` 42 that
starts empty and spends 2,024 bits leaves ``V1`` = 2,024 − 1,344 = 680, so
``A`` is 1,035. 8 × 2,024 = 16,192 reaches 11 × 1,035 but not 16 × 1,035, so
r is 4 and the next picture starts 2 QP higher.

The frame-bit guard (below) holds a picture near its cap however much more it
would have spent, so after a scene cut the bits alone can look on plan while
most CUs are forced to skip, and ``Qf`` would stay where it was. alr_md
therefore reports for every CTU whether the guard ended it with ``forced``
set, and with f the number of such CTUs in the picture, r is 8 whatever
``B`` when 2·f ≥ N. A picture forced in half of its CTUs or more so raises
``Qf`` by 6.

``Qf`` is the base from which the CTU QPs of the next picture start. The
buffer overflows when ``V1`` exceeds ``F``. The rate requirement is that in
CBR this never happens after the first picture and that no picture after the
first spends more than ``F + (F >> 2)`` bits.

The next picture starts with ``V0`` = ``V1``. An IDR picture in CBR or VBR
moves ``Qf`` with its bits like any other, but the next picture starts with
``V0`` = 0, so its overrun does not stay in the buffer. A fixed-QP picture is
closed without the frame step: ``Qf`` stays at its ``init_qp`` and the next
picture starts with ``V0`` = 0. The first CBR or VBR picture after a fixed-QP
picture therefore starts from that picture's ``init_qp`` with an empty
buffer.

CBR
---

Within a picture the CTU target is the frame QP plus an offset from the
picture's own overrun, in eighths of the frame budget::

    U    = F >> 3
    T(n) = Qf + Tc[level(E(n) + 2 * U, U, 8)] + (cut(n) ? 6 : 0)

=====  ====  ====  ====  ====  ====  ====  ====  ====  ====
level  0     1     2     3     4     5     6     7     8
=====  ====  ====  ====  ====  ====  ====  ====  ====  ====
Tc     −1    0     0     +1    +2    +3    +4    +5    +6
=====  ====  ====  ====  ====  ====  ====  ====  ====  ====

A picture on its plan (``E`` from −U to just under U) keeps the frame QP.
``cut(n)`` is given under Scene cuts.

``Q(n)`` follows the target in limited steps. The first CTU of a picture
takes its target, clamped as below without the step limit. Every later CTU
moves at most 1 from the previous CTU of the picture, or 2 when it starts a
CTU row, and during a scene cut there is no upper limit::

    s    = (n is the first CTU of a row) ? 2 : 1
    hi   = cut(n) ? 51 : Q(n-1) + s
    Q(n) = clip(clip(T(n), Q(n-1) - s, hi), min_qp, max_qp)
    Q(n) = clip(Q(n), -QpBdOffsetY, 51)

For example, take ``Qf`` 34. If by CTU 100 the picture has spent three
eighths of a frame more than planned, ``E(100) + 2U`` is at level 5, the
target is 37, and CTU 100 gets 35 if CTU 99 had 34.

Capped VBR
----------

Capped VBR aims at ``F`` bits per picture on average and at most ``P`` bits in
any picture. The frame step uses a buffer of eight frames (``Uf`` = ``F``), so
the QP follows the long-run average slowly. Within a picture the offset comes
from the picture's own overrun measured against the headroom ``P − F``, in
quarters::

    H    = (P > F) ? (P - F) >> 2 : 0
    T(n) = Qf + Tv[level(E(n), H, 4)] + (cut(n) ? 6 : 0)

=====  ====  ====  ====  ====  ====
level  0     1     2     3     4
=====  ====  ====  ====  ====  ====
Tv     0     +1    +2    +3    +5
=====  ====  ====  ====  ====  ====

The step limits and clamps are those of CBR. Software must program ``P``
above ``F``. With ``P`` ≤ ``F`` the headroom is 0 and every CTU that has not
run under its plan takes the offset +5.

Picture start and the IDR rule
------------------------------

At the first CTU of a picture:

* an IDR picture and a fixed-QP picture set ``Qf`` to ``init_qp`` and ``V0`` to
  0, whatever came before;
* any other picture takes ``Qf`` and ``V0`` from the close of the picture before
  it.

So the first picture after either reset is coded from ``init_qp`` with an
empty buffer, and with CBR it runs the CBR rules against its own ``F`` and
``C``. Software can give an IDR picture a larger budget by writing larger
targets for it, since the targets are shadow registers. The IDR picture's
overrun raises the first P picture's ``Qf`` through the frame step, but does
not stay in the buffer, because the requirement on the buffer starts after the
first picture. The same rule applies to every later IDR picture.

A soft reset returns every state of this page to its reset value: ``V0`` 0,
``Qf`` 0, no picture to close and no previous picture for scene cuts. The
abandoned picture is never closed, and the next picture is IDR.

Activity
--------

alr_rc measures the luma activity of each 8×8 block from the source
broadcast, on the samples as broadcast (padded samples included). For block b
with samples s(x, y), x and y from 0 to 7 inside the block::

    act(b) = ( sum |s(x+1, y) - s(x, y)|  for x = 0..6, y = 0..7
             + sum |s(x, y+1) - s(x, y)|  for x = 0..7, y = 0..6 ) >> (bit_depth - 8)

Differences never cross a block edge. The mean block activity of a group of
blocks is its sum shifted by the base-2 logarithm of its block count:
``M32`` = (sum of the 16 blocks of the CTU) >> 4, ``M16`` = (sum of the four
blocks of a 16×16) >> 2, and ``M8`` = act(b). All means are below 2^15.

Adaptive quantization
---------------------

With ``aq_en`` set, each quantization group gets an offset from its mean
activity M (``M32`` for ``qg_depth`` 0, ``M16`` of its 16×16 for 1, ``M8`` of
its block for 2)::

    aq = clip(msb(M) - 8, -3, 3)

where msb(M) is the position of the highest set bit (floor(log2(M))) and
msb(0) counts as 0. A flat group therefore gets up to 3 below the CTU QP and a
busy one up to 3 above:

========  =====  ======  =======  =======  ========  =========  =======
M         < 64   64–127  128–255  256–511  512–1023  1024–2047  ≥ 2048
========  =====  ======  =======  =======  ========  =========  =======
aq        −3     −2      −1       0        +1        +2         +3
========  =====  ======  =======  =======  ========  =========  =======

The offsets are not centred on the picture's mean, so AQ shifts the average
QP a little. In CBR and VBR the buffer absorbs this, because ``Q(n)`` is formed
before the offsets are added.

Scene cuts
----------

alr_rc keeps ``M32`` of every CTU in a table of 2,048 entries indexed by the
coding index, written for every CTU in every mode. A CTU has changed when its
activity differs from the co-located CTU of the previous picture by more than
a factor of two::

    changed(n) = (M32 >= 2 * Mprev + 64) or (Mprev >= 2 * M32 + 64)

where ``Mprev`` is the table entry of index n before this picture wrote it.
Detection is active in a picture that is not IDR, is coded in CBR or VBR, and
has the same ``ctu_cols`` and ``ctu_rows`` as the picture before it since the
last reset. With c(n) the number of changed CTUs among CTUs 0 to n − 1 of the
picture::

    cut(n) = cut(n-1) or (c(n) >= 2 and 4 * c(n) >= 3 * n)

with cut(0) false, and cut is false throughout a picture where detection is
not active. A cut therefore needs at least two changed CTUs that are three
quarters or more of the CTUs so far, and it lasts to the end of the picture.
Only CTUs before n count, because the activity of CTU n is measured after its
QP is due.

During a cut each CTU target is 6 higher and ``Q(n)`` may rise without a step
limit, so the picture that follows the cut, which is mostly coded against an
unrelated reference, spends about half as much as it would at the old QP. Its
overrun then stays in the buffer and raises ``Qf`` for the pictures after it.

Frame-bit guard
---------------

CBR has no hard bit limit, so the 1.25× frame cap cannot be guaranteed by the
virtual buffer alone. At 4 Mbit/s and 60 frames/s a random mosaic of black and
white 8×8 squares needs about 196,000 bits per frame at QP 51, against a cap
of 83,333. alr_rc therefore gives every CTU an allowance, and alr_md keeps the
CTU within it by coding CUs as skip, without residual, once the allowance is
used up.

Allowance
~~~~~~~~~

In fixed-QP mode, and in the first picture after a reset (hard or soft),
``bit_allow`` is all ones and the guard never acts. The rate requirement
leaves that picture free, and it is the IDR picture that every later picture
predicts from, so it is coded in full. Every later CBR or VBR picture has a
cap::

    cap = min(F + (F >> 2), F + C * N - V0)     in CBR
    cap = P                                      in capped VBR

The second term in CBR is the room left in the virtual buffer. A picture of
B bits leaves ``V1`` = ``V0`` + B − C·N, so B ≤ F + C·N − ``V0`` keeps ``V1``
at or below ``F`` and the buffer cannot overflow. With ``a(m)`` the
``bit_allow`` given to CTU m of the same picture (0 for m < 0), first(n) = 1
when CTU n is the first of its CTU row and 0 otherwise, and rows(n) the number
of CTU rows whose first CTU is n or later::

    R(n)     = 8 * (N - n) + 80 * rows(n)
    free(n)  = cap - sum of bits(m) for m = 0 .. n-4 - (a(n-1) + a(n-2) + a(n-3)) - R(n)
    a(n)     = min(8 + 80 * first(n) + (max(0, free(n)) >> 2), 2^32 - 1)

``R(n)`` keeps 8 bits for this CTU and each later one and 80 bits for the
slice segment header of this row, if CTU n starts it, and of each later row.
Each CTU gets back its own share of that reserve and a quarter of what is
free after the CTUs whose bits are not yet known have been given their full
allowance. For example, the first CTU of a P picture of 16 CTUs in two rows,
with a cap of 660 bits, gets 8 + 80 + (660 − 128 − 160) / 4 = 181 bits.

If every CTU spends at most its allowance, ``free`` never goes negative and
the picture stays within the cap. The guard in alr_md holds a CTU to its
allowance only as far as its estimate below is right, and two costs are
typical values rather than bounds:

* A CTU whose CUs are all forced still codes a skip flag and a merge index
  per CU, its split flags, its SAO syntax and the end of its slice segment.
  For one 32×32 skip CU with index 0 that is three context-coded bins, which
  normally cost a few bits, so 8 bits cover it. A CTU that S1 split into
  sixteen 8×8 CUs codes 37 such bins, and the guard estimates it at 32 bits
  (2 per CU, see below), more than its 8-bit reserve.
* A dependent slice segment header with its start code and NAL unit header
  takes about 64 bits, but the independent segment of row 0 takes more when
  the slice header is long.

Estimate in alr_md
~~~~~~~~~~~~~~~~~~

alr_md keeps a running estimate ``e`` of the bits of its CTU and a flag
``forced``. Both are set when the CTU starts: ``e`` to 80 × first(n), which
stands for the slice segment header of a row, and ``forced`` clear. The rates
are those of the Rate estimates table on the Mode decision page, and
``after`` is the number of CUs of the CTU after the current one. Each CU
reserves 2 bits for every later CU, the rate of a skip CU with index 0.

An inter-allowed CU is checked once its choice is fixed: skip at the AZB
test (step 2), skip after the merge residual (step 3), or the RD choice of
step 6. With R the rate of that choice as the decision formed it (1 + index
bits of m* for skip, and for merge, inter and intra the full R with
``R_coef`` of its luma TUs), the CU is *forced* when::

    forced  or  e + R + 2 * after > bit_allow

A CU that is not forced adds R to ``e`` and is coded as chosen. A forced CU
sets ``forced``, adds nothing, and is coded:

* as skip with the best usable candidate m* of the skip check, when the skip
  check found one;
* otherwise as intra 2N×2N with the mode that step 5 chose and no residual
  (every TU with cbf clear).

At cycle guard levels 5 and 6 (Mode decision page, Cycle guard) the decision
forms less, and R is what it did form. A CU decided at level 6 without costs
as inter has R = 3 + the PartMode bits + the rates of its PUs, with no
``R_coef``. A CU that falls back to intra 2N×2N with candidate 0 has R = 2 +
[S = 8] + the mode bits of candidate 0 + 1, with no ``R_coef``. The luma TUs
of both are treated like those of any unforced inter-allowed CU below, so
they add their D only.

In an inter-allowed CU forcing changes the choice only at step 6, because the
AZB and merge-residual exits are skip already. Those CUs are still checked,
so a skip CU can set ``forced`` and a skip CU after it carries the flag.

An intra-only CU is checked when it starts. It counts I = 10, or 28 when its
``nxn`` bit is set in the CU list (2 + PartMode bits + 6 per PU + 1, whatever
the cycle guard later drops), and is forced when::

    forced  or  e + I + 2 * after > bit_allow

A forced intra-only CU sets ``forced`` and is coded as the intra
refinement decides (N×N and candidates as the cycle guard allows), with every
TU's cbf clear. Otherwise it adds I to ``e``.

Residual that R did not count goes through a check of its own: the chroma TUs
of every CU and all TUs of intra-only CUs. In the order of the final pass,
each such TU with ``cbf`` set, of log2 size L (2 to 5), counts::

    D = 8 * min(4^(L - 2), num_nz)
    T = 5 + 2 * num_nz + abs_sum + D

D stands for the coded sub-block flags and the significance flags of the
zero positions, which the rate estimate of the decision leaves out and which
make most of the cost of a sparse large TU (about 8 bits for each sub-block
that holds a level, and at most min(4^(L − 2), num_nz) sub-blocks do). A
TU keeps its residual only when::

    not forced  and  e + T + 2 * after <= bit_allow

and the bin guard keeps it too. It then adds T to ``e``. A TU that fails the
check is coded with cbf clear and sets ``forced``, so the later TUs of the
CU and every later CU are forced. A TU that the bin guard drops adds nothing.
A TU of a forced CU is coded with cbf clear, and the bin guard does not count
it in ``used``. The luma TUs of an inter-allowed CU that was not forced are
never dropped by this guard, because R counted them, but each one with
``cbf`` set that the bin guard keeps adds its D to ``e``.

``cu_syn.frame_guard`` is set on every forced CU, and the decision trace
prints it as ``frame 1``. A CU whose chroma TU fails the check is not forced
itself and keeps the flag clear.

SAO syntax is not in the estimate, and band offsets on three components can
take more than 100 bits in one CTU of Main, which is more than a whole CTU's
share at low rates. A CTU that ends with ``forced`` set therefore gets no SAO:
alr_md passes the flag to alr_lf as ``sao_off`` in the CTU's edge data, and
alr_lf gives the CTU all-zero SAO parameters (Loop filter page, SAO), which
code in about four context-coded bins.

For example, take a CTU in the middle of a row with ``bit_allow`` 50 and four
16×16 CUs. CU 0 chooses inter with R = 30: 0 + 30 + 6 ≤ 50, so ``e`` = 30. Its
8×8 Cb TU (L = 3) has N = 3 and A = 5, so D = 24 and T = 40, and
30 + 40 + 6 > 50, so the Cb TU is coded with cbf clear and ``forced`` is set.
CUs 1 to 3 are coded as skip, each with ``frame_guard`` set.

Lambdas
-------

Both lambdas are looked up with the index q = ctu_qp + QpBdOffsetY (0 to 63),
so a Main 10 CTU at QP 26 uses the same lambdas as a Main CTU at QP 38. The
mode-decision lambda follows the usual model::

    lambda_md(q) = 0.57 * 2^((q - 12) / 3)

``md_lambda`` is lambda_md(q) rounded to the nearest integer after scaling by
64, so it carries six fractional bits. ``ime_lambda`` approximates the square
root of lambda_md with four fractional bits. It is the value with at most two
bits set that is nearest to 16·sqrt(lambda_md(q)), the smaller one on a tie,
so the searches multiply by it with two shifts and one add. The tables are
built by the generator script kept next to the RTL and are these values:

.. list-table::
   :header-rows: 1

   * - q
     - md_lambda
     - ime_lambda
     - q
     - md_lambda
     - ime_lambda
   * - 0
     - 2
     - 3
     - 32
     - 3706
     - 128
   * - 1
     - 3
     - 3
     - 33
     - 4669
     - 136
   * - 2
     - 4
     - 4
     - 34
     - 5883
     - 160
   * - 3
     - 5
     - 4
     - 35
     - 7412
     - 160
   * - 4
     - 6
     - 5
     - 36
     - 9339
     - 192
   * - 5
     - 7
     - 5
     - 37
     - 11766
     - 192
   * - 6
     - 9
     - 6
     - 38
     - 14825
     - 256
   * - 7
     - 11
     - 6
     - 39
     - 18678
     - 272
   * - 8
     - 14
     - 8
     - 40
     - 23533
     - 320
   * - 9
     - 18
     - 9
     - 41
     - 29649
     - 320
   * - 10
     - 23
     - 10
     - 42
     - 37356
     - 384
   * - 11
     - 29
     - 10
     - 43
     - 47065
     - 384
   * - 12
     - 36
     - 12
     - 44
     - 59298
     - 512
   * - 13
     - 46
     - 12
     - 45
     - 74711
     - 544
   * - 14
     - 58
     - 16
     - 46
     - 94130
     - 640
   * - 15
     - 73
     - 17
     - 47
     - 118596
     - 640
   * - 16
     - 92
     - 20
     - 48
     - 149422
     - 768
   * - 17
     - 116
     - 20
     - 49
     - 188260
     - 768
   * - 18
     - 146
     - 24
     - 50
     - 237193
     - 1024
   * - 19
     - 184
     - 24
     - 51
     - 298844
     - 1088
   * - 20
     - 232
     - 32
     - 52
     - 376520
     - 1280
   * - 21
     - 292
     - 34
     - 53
     - 474386
     - 1280
   * - 22
     - 368
     - 40
     - 54
     - 597688
     - 1536
   * - 23
     - 463
     - 40
     - 55
     - 753040
     - 1536
   * - 24
     - 584
     - 48
     - 56
     - 948771
     - 2048
   * - 25
     - 735
     - 48
     - 57
     - 1195377
     - 2176
   * - 26
     - 927
     - 64
     - 58
     - 1506080
     - 2560
   * - 27
     - 1167
     - 68
     - 59
     - 1897542
     - 2560
   * - 28
     - 1471
     - 80
     - 60
     - 2390753
     - 3072
   * - 29
     - 1853
     - 80
     - 61
     - 3012160
     - 3072
   * - 30
     - 2335
     - 96
     - 62
     - 3795084
     - 4096
   * - 31
     - 2942
     - 96
     - 63
     - 4781507
     - 4352


Timing
------

The slot pulse starts a six-cycle pipeline. The bits of CTU n − 4 are added
to the overrun (cycle 1), the overrun is compared with its thresholds
(cycle 2), the target and the step window are formed (cycle 3), then
``Q(n)`` (cycle 4), ROI and the clamps give ``ctu_qp`` (cycle 5), and the
lambda tables are read (cycle 6, ``res_valid``). ``bit_allow`` is ready in
cycle 4. The activity of each 8×8 block is summed as the luma rows stream
past, and the means, the AQ offsets and the scene-cut test follow the last
luma row. The close of a picture takes six cycles after its last
``ctu_bits`` report, and the next picture cannot reach S1 in that time.

In alr_md the guard registers the rate of the RD choice and the room left
(``bit_allow`` − ``e`` − 2·``after``) every cycle and compares them in the
next, because both are stable from the last cost step of a CU to its final
pass. The check of a TU is formed in one register stage and compared in the
next, like the bin guard's. Synthesized alone at the slow corner
(``make synth SYN_TOP=alr_md_fguard``) the guard has 1,125 cells and meets
the 2,500 ps clock with 6 ps of slack by the synthesis estimate, its latest
path running from ``e`` to the TU verdict.

The bits of CTU m are kept in one of four slots (m mod 4) until CTU m + 4
reads them. alr_cabac reports CTU m after CTU m + 3 has entered S1 at the
earliest, and CTU m + 4 reaches S1 only after the report, so a slot is never
read early or overwritten unread.

Register settings for CBR
-------------------------

Software writes ``F`` and ``C`` so that ``C`` × ``N`` is close to ``F``. For
4 Mbit/s at 1920×1080 and 60 frames/s, ``F`` is 66,667 and ``C`` is 32
(2,040 CTUs). A small test picture at the same bits per sample takes
``F`` = 0.0322 × width × height plus 80 bits per CTU row for its slice
segment headers, which a 1080-line picture pays from the same budget
(2,720 of 66,667 bits), and ``C`` = ``F`` / ``N`` rounded down. For
256×128 (32 CTUs in 4 rows) this gives ``F`` = 1,375 and ``C`` = 42.
