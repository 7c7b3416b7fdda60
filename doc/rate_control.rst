Rate control
============

alr_rc sets the QP of every CTU in S1, together with the quantizer target of
each quantization group and the two lambdas that the searches and mode
decision use. alr_ime and alr_intra wait for its record, and alr_md stores it
with theirs. Only the fixed-QP mode is built. CBR, capped VBR and adaptive
quantization are later work, and the rules they must follow are at the end of
this page.

Fixed QP
--------

For the CTU in S1 the unit computes::

    QpBdOffsetY = 6 * (bit_depth - 8)
    qp  = init_qp + (roi_en ? roi_offset : 0)
    qp  = clip(qp, min_qp, max_qp)
    qp  = clip(qp, -QpBdOffsetY, 51)

``init_qp``, ``min_qp``, ``max_qp``, ``roi_en`` and ``bit_depth`` come from the
active frame configuration and ``roi_offset`` from the CTU's ``ctu_info_t``
(already clamped to −51..51 by alr_fetch, zero when ROI is off). The second
clip is applied last, so the legal range wins if software programs a
min_qp..max_qp window outside it, and min_qp wins over max_qp if they cross.

``ctu_qp`` is this qp and every entry of ``qg_qp`` (one per 8×8 in z-order)
equals it. These are quantizer targets only. alr_md derives the actual QpY of
each CU in decoding order, so a group with no coded residual takes the
predicted QP as the decoder does.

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

On a slot pulse whose S1 token is valid the unit registers the QP, looks up
the tables in the next cycle and pulses ``res_valid`` and ``done`` together
two cycles after the pulse, well inside the 8 cycles that the S1 readers
allow. The record holds until the next slot. The ``ctu_bits`` reports of
alr_cabac and the source broadcast are wired to the unit but not used by the
fixed-QP mode.

Frame-bit guard for CBR
-----------------------

CBR has no hard bit limit, so the 1.25× frame cap cannot be guaranteed by the
virtual buffer alone. At 4 Mbit/s and 60 frames/s a random mosaic of black and
white 8×8 squares needs about 196,000 bits per frame at QP 51, against a cap
of 83,333. We therefore require a frame-bit guard for the CBR and VBR work,
and it is a test-plan entry (a mosaic source at 4 Mbit/s, every frame's bits
read back against 1.25 times its budget).

The guard works like the S4 bin guard, on bits instead of cycles. alr_rc adds
a frame-bit allowance to its record for CTU n::

    allowance(n) = cap - spent(n) - reserve * inflight(n) - minbits * remaining(n)

``cap`` is 1.25 times the frame budget (``rc_frame_bits`` + ``rc_frame_bits``/4,
taken once per frame). ``spent(n)`` is the sum of ``ctu_bits`` reported for
CTUs with coding index up to n − 4, the same CTUs the virtual buffer uses, so
the value depends on the coding index and never on timing. ``inflight(n)`` is
3, the CTUs n − 3 to n − 1 whose bits are not yet known, and ``reserve`` is
the largest number of bits that the bin guard lets one CTU spend. ``minbits``
is the syntax of a 32×32 skip CU with its SAO parameters and ``remaining(n)``
counts the CTUs after n in the frame. alr_md reads the allowance and, once
its running bit estimate for the CTU would exceed it, codes every remaining CU
as skip (or as residual-free intra where inter is not allowed), so the frame
stays below the cap whatever the content. The allowance is the 32-bit
unsigned ``bit_allow`` of ``rc_res_t``. In fixed-QP mode the allowance is the all-ones value and the guard never acts.
