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
configuration and the legal range are applied last in alr_rc::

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

These values are quantizer targets only. alr_md adds its bin pressure
offset to them, after these clamps and in every mode (Mode decision, Bin
guard), and derives the actual QpY of each CU in decoding order, as the Mode decision document describes under QP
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

CBR has no hard bit limit, so the virtual buffer alone cannot keep a picture
within 1.25 times its budget. At 4 Mbit/s and 60 frames/s a random mosaic of
black and white 8×8 squares needs about 196,000 bits per frame at QP 51,
against a cap of 83,333. The guard is therefore an upper bound, not an
estimate. Before alr_md lets a CU or a transform block spend bits, it adds up
an upper bound of every bit the picture can still produce if everything after
that point is coded in its cheapest form, the *forced form*, and it forces the
CU (or drops the block's residual) when that sum passes the cap. Because the
forced form of every later CTU is always held in reserve, a picture that
passes its first check can never end above its cap.

The guard works in bits as alr_cabac reports them (Entropy coding document,
CTU bits), that is renormalization shifts plus eight bits per header byte.
A regular bin shifts at most 6 times, because the smallest ``rangeTabLps``
entry is 6 and the range is at least 256 before the bin. A bypass bin shifts
exactly once and a terminating bin equal to 0 at most once. Every bound below
is built from bin counts at 6 bits a regular bin and 1 bit a bypass bin.
Emulation prevention bytes are not in the reported bits and not in the bound
(see Known issues).

The guard acts in every CBR and capped VBR picture except the first picture
after a reset (hard or soft). That picture, and every fixed-QP picture, gets
``bit_allow`` all ones, which no check can exceed. IDR pictures later in the
stream, including those forced by an error, are guarded like P pictures.

Cap and allowance
~~~~~~~~~~~~~~~~~

The cap of a picture is::

    cap = min(F + (F >> 2), F + C * N - V0)     in CBR
    cap = P                                      in capped VBR

The second term in CBR is the room left in the virtual buffer. A picture of
B bits leaves ``V1`` = ``V0`` + B − C·N, so B ≤ F + C·N − ``V0`` keeps ``V1``
at or below ``F``.

alr_rc gives CTU n the cap less what it already knows in S1, the bits that
alr_cabac reported for CTUs 0 to n − 4, and less the forced form of every CTU
after n::

    allow(n)  = cap - sum of bits(m) for m = 0 .. n-4 - sum of Fctu(m) for m = n+1 .. N-1
    bit_allow = clip(allow(n), 0, 2^32 - 1)

The checks below compare their sums with this clipped value, so a negative
allowance fails every check. ``Fctu`` is given under
Forced form.

Fixed terms
~~~~~~~~~~~

All values are in bits. ``OffsetMax`` is 7 in Main and 31 in Main 10.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Term
     - Value
     - Bins it bounds
   * - ``SaoMax``
     - 137 (Main), 425 (Main 10), 0 with ``sao_en`` clear
     - The largest SAO syntax of a CTU: both merge flags and the first bins
       of the luma and chroma type indices (4 regular), and band offsets on
       all three components (the second type bins, 4 magnitudes of up to
       ``OffsetMax`` bins, 4 signs and 5 band position bins per component,
       29 + 12·``OffsetMax`` bypass)
   * - ``SaoOff``
     - 24, 0 with ``sao_en`` clear
     - SAO off: both merge flags and both type indices, 4 regular
   * - ``Split``
     - 30
     - The split flags of S1's split, at most five ``split_cu_flag``
   * - ``End(n)``
     - 1, or 16 when n is the last CTU of its row
     - ``end_of_slice_segment_flag`` equal to 0, or equal to 1 with its 7
       shifts, the 2 flush bits and up to 7 alignment bits
   * - ``Hdr(n)``
     - 0, or when n is the first CTU of a row: 64 for rows 1 and up, 96 for
       row 0 of a P picture, 800 for row 0 of an IDR picture
     - Start code, NAL unit header and slice segment header of the row, and
       for an IDR picture the VPS, SPS and PPS before it
   * - ``IntraCbf``
     - 36
     - The cbf flags that an intra CU codes even without residual,
       ``cbf_cb``, ``cbf_cr`` and up to four ``cbf_luma`` (6 regular)
   * - ``ResExtra``
     - 124
     - What a CU codes once it has residual: its cbf flags (at most 14
       regular, for a split inter transform tree) and ``cu_qp_delta_abs``
       with its sign (5 regular and 10 bypass at ``|CuQpDeltaVal|`` up to
       32)
   * - ``Fc(s)``
     - P picture: 47, 53 for s = 8. I picture: 35, 41 for s = 8
     - A forced CU of size s, the larger of its two forms (below). DC intra
       codes ``prev_intra_luma_pred_flag``, the chroma mode bin and three cbf
       flags (5 regular), ``part_mode`` at 8×8 (1 regular) and at most 5
       bypass bins for the luma mode, and in a P picture also
       ``cu_skip_flag`` and ``pred_mode_flag`` (2 regular). Skip with index m
       codes ``cu_skip_flag`` and the index (2 regular and at most 3 bypass,
       15 bits), which is never more
   * - ``Fc8``
     - ``Fc(8)``
     - The charge of every forced CU inside a CTU coded with S1's split

The first three header values are bounds of the headers of the Entropy
coding document. A dependent slice segment header is at most 2 bytes for
N ≤ 2,048, the independent one of a P picture at most 6 bytes, and the
parameter sets with an IDR slice segment header stay below 90 bytes.

Forced form
~~~~~~~~~~~

A forced CU carries no residual and its CTU codes SAO off. In a P picture, a
forced CU of a CTU outside the refresh band is skip with the lowest merge
index whose candidate is usable, that is whose reference block with its
interpolation taps lies inside the window and, in the refreshed area, inside
the refresh limit (Merge page, Search window page). Every other forced CU is
intra DC: in I pictures, in refresh-band CTUs, and where no candidate of the
list is usable. Its syntax is, in order:

* in a P picture ``cu_skip_flag`` 0 and ``pred_mode_flag`` 1,
* ``part_mode`` 2N×2N when the CU is 8×8,
* ``prev_intra_luma_pred_flag`` 1 with the ``mpm_idx`` of DC when DC is in
  the candidate list, otherwise 0 with the ``rem_intra_luma_pred_mode`` of
  DC,
* ``intra_chroma_pred_mode`` 4, so chroma is DC too,
* ``cbf_cb`` 0, ``cbf_cr`` 0 and ``cbf_luma`` 0, so there is no
  ``cu_qp_delta_abs``.

The prediction is HEVC's DC prediction from the reconstructed neighbours,
with the usual substitution and the DC edge filter of luma blocks below
32×32, and the reconstruction is the prediction.

A CU is forced either when it starts (intra-only CUs, and every CU once the
CTU is forced) or at its decision (inter-allowed CUs). An intra-only CU
forced at its start is evaluated with DC as its one candidate and without
N×N, and its cycle guard level and charge stay as the Mode decision page
gives them. An inter-allowed CU runs its evaluation as usual. When its
evaluation ends as skip at the AZB test or after the merge residual, it
stays skip with index m* even if it is forced, because that form is within
the bound too. Otherwise a forced CU is skip with the lowest usable index,
or DC intra when no candidate is usable.

A CTU that the guard forces as a whole, at its start (below), does not use
S1's split. It is coded as one 32×32 CU, or at the right and bottom picture
edges with exactly the split that HEVC infers: every node that crosses the
edge splits without a flag, nodes wholly outside are dropped, and every node
wholly inside is one CU with ``split_cu_flag`` 0 when it is larger than 8×8.
The cycle guard of the Mode decision page works on the list that is coded,
so the CUs of a CTU forced whole take their charges and levels from the
forced form's list as if S1 had chosen that split. With w and h the width
and height of the CTU inside the picture, the form has f split flags and k32, k16 and k8 CUs of each size, and its bound is::

    Fctu(n) = 6 * f + k32 * Fc(32) + k16 * Fc(16) + k8 * Fc(8) + SaoOff + End(n) + Hdr(n)

.. list-table::
   :header-rows: 1

   * - w × h
     - f
     - k32
     - k16
     - k8
     - bins part, P
     - bins part, I
   * - 32 × 32
     - 1
     - 1
     - 0
     - 0
     - 53
     - 41
   * - 16 × 16
     - 1
     - 0
     - 1
     - 0
     - 53
     - 41
   * - 8 × 8
     - 0
     - 0
     - 0
     - 1
     - 53
     - 41
   * - 16 × 8, 8 × 16
     - 0
     - 0
     - 0
     - 2
     - 106
     - 82
   * - 32 × 16, 16 × 32
     - 2
     - 0
     - 2
     - 0
     - 106
     - 82
   * - 24 × 8, 8 × 24
     - 0
     - 0
     - 0
     - 3
     - 159
     - 123
   * - 24 × 16, 16 × 24
     - 1
     - 0
     - 1
     - 2
     - 159
     - 123
   * - 32 × 8, 8 × 32
     - 0
     - 0
     - 0
     - 4
     - 212
     - 164
   * - 24 × 24
     - 1
     - 0
     - 1
     - 5
     - 318
     - 246
   * - 32 × 24, 24 × 32
     - 2
     - 0
     - 2
     - 4
     - 318
     - 246

The "bins part" is ``Fctu`` without ``SaoOff``, ``End`` and ``Hdr``. For
example, the last CTU row of a 1080-line P picture has h = 24, so each of its
CTUs reserves 318 + 24 + 1 = 343 bits with SAO on, against 53 + 24 + 1 = 78
for a CTU inside the picture.

alr_rc forms the sum over the CTUs after n by classes. With W = ``ctu_cols``,
H = ``ctu_rows``, CTU n at column x and row y, wr and hb the width of the
last column and the height of the last row inside the picture, and
G(w, h) the bins part of the table for the picture type::

    later  = N - 1 - n
    bottom = (y < H-1) ? W : W - 1 - x                 CTUs of the last row after n
    corner = (y < H-1 or x < W-1) ? 1 : 0
    right  = (x < W-1) ? max(H - 1 - y, 0) : max(H - 2 - y, 0)
                                                       last-column CTUs after n, last row excluded
    inner  = later - bottom - right
    ends   = (x < W-1) ? H - y : H - 1 - y             rows ending after n
    starts = H - 1 - y                                 rows starting after n

    sum of Fctu(m), m = n+1 .. N-1 =
          inner * G(32, 32) + right * G(wr, 32) + (bottom - corner) * G(32, hb)
        + corner * G(wr, hb) + later * (SaoOff + 1) + 15 * ends + 64 * starts

A picture whose cap is below the sum of ``Fctu`` over all its CTUs cannot
be held to it: every CTU is then forced, and the bound of the picture is
that sum.

Checks in alr_md
~~~~~~~~~~~~~~~~

alr_md keeps, for its CTU n:

* ``flight``, the sum of ``B(m)`` of CTUs n − 1, n − 2 and n − 3 of the same
  picture (a CTU before 0 counts 0). ``B(m)`` is the bound that CTU m left
  at its end in S2 (below). These CTUs are in S3, in S4 or just reported,
  and alr_rc has not yet counted their bits in ``bit_allow``.
* ``used``, the bound of what CTU n has committed so far, 0 at its start.
* ``forced``, clear at the start of the CTU and set by the first check that
  fails. It never clears within the CTU.
* ``whole``, set when the CTU is forced as a whole at its start.

With ``after`` the number of CUs of S1's split after the current one, and
``base`` = ``SaoMax`` + ``Split`` + ``End(n)`` + ``Hdr(n)``, the checks are,
in this order:

1. **CTU start.** The CTU is forced as a whole, ``whole`` and ``forced``
   set, when::

       flight + SaoOff + Split + End(n) + Hdr(n) + num_cu * Fc8 > bit_allow

   where ``num_cu`` is the number of CUs of S1's split. This asks whether
   S1's split still fits with every CU forced. When it does not, the CTU is
   coded in the forced form, which the check of an earlier CTU reserved.
   Every CU of a whole CTU is forced, and no further check is made in it.
2. **CU.** An intra-only CU (I picture or refresh band) is checked when it
   starts, an inter-allowed CU when its choice is fixed (skip at the AZB
   test, skip after the merge residual, or the choice of step 6). Its bound
   X is::

       inter-allowed:  X = 6 * R + (intra ? IntraCbf : 0)
       intra-only:     X = 6 * (nxn ? 28 : 10) + IntraCbf

   where nxn is the CU's bit in the CU list, whatever the cycle guard drops
   later.
   R is the rate of the choice as the decision formed it (Mode decision
   page, Rate estimates), its ``R_coef`` included, and *intra* is set when
   that choice is intra (the CU's final pass is the intra one). Without
   ``R_coef`` the rate is exactly the bin count of the CU's prediction
   syntax, ``rqt_root_cbf`` included, so 6·R is a bound of those bits. An
   inter CU without residual codes ``rqt_root_cbf`` 0 and no cbf flag. At
   cycle guard levels 5 and 6 the decision forms less, and R is what it did
   form, without ``R_coef``: a CU decided at level 6 without costs as inter
   has R = 3 + the PartMode bits + the rates of its PUs, and a CU that falls
   back to intra 2N×2N with candidate 0 has R = 2 + [S = 8] + the mode bits
   of candidate 0 + 1. For
   intra-only CUs 10 and 28 count ``cu_skip_flag``, ``pred_mode_flag``,
   ``part_mode``, six bins per PU and the chroma mode.
   The CU is forced when::

       forced  or  flight + base + used + X + after * Fc8 > bit_allow

   An unforced CU adds X to ``used``. A forced CU sets ``forced``, adds
   ``Fc8`` and is coded in the forced form at its own size (it keeps its
   place in S1's split).
3. **Transform block.** Every TU with ``cbf`` set, luma and chroma, of every
   CU that is not forced, is checked in the order of the final pass. For a
   TU of log2 size L with N = ``num_nz`` and A = ``abs_sum``, in integers::

       NSB     = 4^(L - 2)                  sub-blocks
       G       = min(NSB, N)                sub-blocks with a level, at most
       P       = min(NSB, N + 1)            sub-blocks coded, at most
       Lg      = number of bits of A        (0 for A = 0)
       S       = min(A, N * Lg)
       R       = min(N, max(A - N, 0) + max(N - 8, 0))
       regular = 2(2L - 1) + max(NSB - 2, 0) + 16P + min(N, 8G) + G
       bypass  = 2(L - 2) + N + 8R + 2S
       T       = 6 * regular + bypass + (first ? ResExtra : 0)

   The bypass term counts the last-position suffixes, the signs and the
   ``coeff_abs_level_remaining`` strings. A string for a level of b bits has
   at most 8 + 2b bins whatever its Rice parameter, and the bits of the
   levels sum to at most S. *first* is set when no earlier TU of the same
   CU has kept its residual, so the CU's cbf flags and QP delta are counted
   with its first kept TU. The TU keeps its residual when::

       not forced  and  flight + base + used + T + after * Fc8 <= bit_allow

   and the bin guard keeps it too, and it then adds T to ``used``. A TU that
   fails the check is coded with cbf clear and sets ``forced``, so the later
   TUs of its CU and every later CU are forced, while its own CU keeps its
   choice. A TU that the bin guard drops adds nothing. A TU of a forced CU
   is coded with cbf clear and is not checked.

When the CTU ends, it leaves::

    B(n) = Fctu(n)                                              when whole
    B(n) = used + Split + End(n) + Hdr(n) + (forced ? SaoOff : SaoMax)   otherwise

The luma residual of an inter-allowed CU is counted twice, once in 6·R and
once in T, because the decision's rate is not split into its two parts. This
costs headroom but keeps every sum a bound. Note that a CTU can pass its start
check and still force every CU from the first on. It then keeps S1's split,
which the start check has found room for.

A CTU that ends with ``forced`` set gets no SAO: alr_md passes the flag to
alr_lf as ``sao_off`` in the CTU's edge data, and alr_lf gives the CTU
all-zero SAO parameters (Loop filter page, SAO). ``cu_syn.frame_guard`` is
set on every forced CU, and the decision trace prints it as ``frame 1``. A
CU whose TU fails its check is not forced itself and keeps the flag clear.

Checks happen strictly in coding order. The check of CU i + 1 is made after
every TU check of CU i, and the checks of CTU n after every check of CTU
n − 1, so ``used`` and ``forced`` are the same whatever the timing.

For example, take the second CTU of a P picture in Main with SAO on and
``bit_allow`` 1,000, four 16×16 CUs and ``flight`` 400 (CTU 0 only). The
start check needs 400 + 24 + 30 + 1 + 4 × 53 = 667, so the CTU keeps S1's
split, and ``base`` is 137 + 30 + 1 = 168. CU 0 is skip with index 1, R = 3,
so X = 18 and 400 + 168 + 0 + 18 + 3 × 53 = 745 passes and ``used`` becomes
18. CU 1 chooses inter with R = 60, so X = 360, and 400 + 168 + 18 + 360 +
2 × 53 = 1,052 fails: CU 1 is forced and ``used`` becomes 71. CUs 2 and 3
are forced as well, the CTU ends with ``forced`` set, SAO off, and
B = 71 + 53 + 53 + 30 + 1 + 24 = 232.

Widths
~~~~~~

``bit_allow`` is 32 bits unsigned. In alr_rc the sums are 48-bit signed. In
alr_md ``flight``, ``used``, every ``B`` and the left-hand sides of the
checks are 36-bit unsigned, wider than any value they can take, so every
sum on this page is exact. R is the 24-bit rate of the decision.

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
cycle 6. The activity of each 8×8 block is summed as the luma rows stream
past, and the means, the AQ offsets and the scene-cut test follow the last
luma row. The close of a picture takes six cycles after its last
``ctu_bits`` report, and the next picture cannot reach S1 in that time.

In alr_md the CTU start check takes six cycles after the CTU start, while
the CU list of S1's split is walked, and the sequencer leaves its walk state
only after the verdict. A CTU forced whole is walked again in the cycle
after the verdict, and the cycle guard starts again on the new list. The CU
and TU checks register their sums in one stage and compare in the next, in
the same way as the bin guard.

Synthesized alone at the slow corner, alr_rc (``make synth SYN_TOP=alr_rc``)
has 21,247 cells and meets the 2,500 ps clock with 3 ps of slack by the
synthesis estimate, its latest path running from the configuration to the
register of F + C·N. The guard in alr_md (``make synth
SYN_TOP=alr_md_fguard``) has 3,859 cells and 47 ps of slack, its latest path
running from the first-TU flag to the TU verdict.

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
