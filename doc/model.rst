Reference model
===============

The reference model is a C program that encodes the same pictures as the
hardware, from the same encoder keys, and writes what the hardware must
produce: the elementary stream, the decision trace and the reconstructed
frames. It was written from HEVC as published and from the pages of this
specification, without the RTL. Where the two disagree, the specification
decides, and the model or the RTL is fixed.

The model is transaction level. It walks the pictures in coding order and the
CTUs in raster order, and for each CTU it runs the work of the pipeline stages
in turn: rate control, window placement, integer search and rough intra
search (S1), mode decision with the bin guard and reconstruction (S2), SAO
parameters (S3) and entropy coding (S4). For the SAO statistics of a CTU the
model deblocks a copy of the reconstruction around it and reads only the
samples that the Loop filter page counts, whose values cannot change once the
CTU is in S3. Deblocking and SAO are applied to the whole picture once its
last CTU is coded, which gives the same samples as the hardware's CTU-by-CTU
filter. There is no notion of cycles, memory latency or
backpressure, because no decision depends on them.

Running it
----------

``make model`` builds ``build/model/alr_model`` with gcc. It is run as::

    build/model/alr_model CONFIG SOURCE.yuv OUT

``CONFIG`` is a test file (see the Verification page for its keys and for the
formats of the files). The model reads the encoder keys, accepts the
testbench keys without using them and stops with an error on any other key.
A picture listed in ``reset_frames`` is coded as the first picture after a
reset, and with ``roi`` set the offsets come from the map that ``roi_file``
names (relative to the test file's folder when the path is not found as
given), clamped to −51..51. Without ``roi_file`` the map is all zero.
``SOURCE.yuv`` holds the frames in the encoder's memory format at the coded
size. The model writes ``OUT.hevc``, ``OUT.trace`` and ``OUT.yuv``, and exits
with status 2 on a bad key, a short source or an internal consistency error.
For each picture it prints one line with its coded bits as rate control
counts them, its bytes on the stream and the virtual buffer ``V1`` after it::

    picture 3 p bits 4064 stream_bytes 508 buffer 1064

After the last picture it prints the longest run of outstanding bits that its
arithmetic coder released, and the longest run that a carry resolved, where
the pending bits are written as zeros after a one::

    cabac longest_outstanding 157 longest_carried 17

``-r SEED`` before the arguments replaces every encoder decision by a random
legal one: splits, PartModes including AMP, skip, merge indices, vectors far
outside the picture, all 35 luma modes, all five chroma syntax values, SAO
types, offsets and merges, and QP targets that change per CU. Such a stream is
never compared with the RTL. It checks the parts that HEVC fixes (syntax,
CABAC, prediction, transforms, QP derivation and the loop filters) against
ffmpeg, whatever the decision rules do.

Self-check
----------

``make model-check`` encodes a set of sources made with ffmpeg's lavfi
generators and decodes every stream with ffmpeg. A case passes when ffmpeg
reports no error and its output equals the model's reconstruction, both
cropped by the conformance window. The script prints one ``PASS`` or ``FAIL``
line per case and exits non-zero on any failure. The top-level runner can call
the comparison itself::

    python3 dv/model/decode_check.py CONFIG OUT.hevc OUT.yuv

.. list-table::
   :header-rows: 1

   * - Cases
     - Content
   * - ``i64_nv12`` and the cases starting with ``p``
     - Decision rules of the specification, I and P pictures, NV12 and P010,
       a width that is not a multiple of 32, a 1080-line picture with a
       cropped partial CTU row
   * - ``rand*``
     - Random decisions (``-r``), with QP groups of 8 and 16, AMP on and off,
       SAO, deblocking and TMVP each turned off once, forced IDR, an IDR
       period, QP 0 and QP 51, Main 10 down to QP −12, and a 1920×1088
       Main 10 picture
   * - ``noise_qp0``, ``noise_p010``
     - Uniform noise at the lowest QP, where the bin guard drops residuals
   * - ``mandel_p010``, ``testsrc_idr``
     - Longer runs with QP groups of 8, AMP off, an IDR period and no TMVP
   * - ``aq_fixed``, ``cbr_cut``, ``cbr_aq_p010``, ``vbr_aq``
     - Adaptive quantization at fixed QP, CBR with a cut from ``testsrc2``
       to black after four pictures, CBR and capped VBR with adaptive
       quantization in groups of 8 and 16
   * - ``roi_cbr_p010``
     - CBR in Main 10 with a random ROI map of offsets from −128 to 127 and
       adaptive quantization in groups of 16
   * - ``cbr_cut_noise``
     - CBR with a cut from ``testsrc2`` to noise after three pictures. The
       frame-bit guard ends every CTU of the picture of the cut forced, and
       the largest frame step follows
   * - ``sao_nodbk``, ``sao_p010``
     - SAO chosen by the Loop filter rules on the undeblocked reconstruction,
       and in Main 10 with QP groups of 8 and a cropped width (every case
       without ``sao = 0`` also chooses SAO)
   * - ``refresh_nv12``, ``refresh_pan``
     - Column intra refresh one column wide until the band has wrapped and
       swept again, and two columns wide in Main 10 on a pan whose vectors
       point toward the band

Every refresh case also gets a recovery verdict, printed as ``NAME_recovery``
(``dv/model/refresh_check.py``). The model encodes the source once more,
mirrored left to right and inverted, and the first pictures of that stream
are spliced in front of the rest of the case's stream, once after the IDR
picture and once up to the first band wrap. A decoder of the spliced stream
therefore joins with other samples and, at the wrap, other motion. ffmpeg's
output must then equal the case's reconstruction in every later picture left
of the band's right edge, less the four luma and two chroma columns that
deblocking and SAO take from the unrefreshed side, and it must differ right
of the band in the first picture after the join, or the check fails as
proving nothing. Three deliberate test bugs, each applied to a copy of the
model (reads past the refresh limit, blocked merge and AMVP entries used, and
band-edge intra modes not excluded), each made ``refresh_nv12_recovery``
fail.

Every CBR case also gets a rate verdict, printed as ``NAME_rate``. It passes
when no picture after the first takes more than ``F + (F >> 2)`` bits on the
stream and no ``V1`` after the first picture exceeds ``F``, which is the rate
requirement. Every case and verdict passed when ``make model-check`` was
last run on this model. Before the frame-bit guard counted the coded
sub-block and zero significance flags of each TU, ``cbr_cut_noise`` took
3,936 bits against a cap of 3,750 in the picture of the cut.

What the model covers
---------------------

The parts fixed by HEVC follow the standard as published: the bit writer,
NAL packing with emulation prevention, VPS, SPS, PPS and slice segment
headers as the Entropy coding page lists them, the CABAC engine with every
context the encoder uses, dependent slice segments that carry their contexts
from the row above, the forward and inverse transforms, quantization,
intra prediction with strong smoothing, luma and chroma interpolation, merge
and AMVP lists with the temporal candidate, QpY prediction across CTUs and
rows, deblocking and SAO.

The decision rules are those of the Rate control, Search window,
Integer motion search, Rough intra search, Mode decision, Merge and AMVP,
Interpolation and SATD, Transform and quantization, and Loop filter pages.
That includes the fractional refinement, the cycle guard with the level it
gives each CU (levels 0 to 6, the last two deciding inter-allowed CUs
without the intra check and then without costs), the bin guard with its
charges per picture type, the chroma
TUs of split inter CUs and the SAO choice. The refinement is costed point by
point as the Mode decision page states, so the model does not depend on the
order or timing in which alr_fme returns the points.

Column intra refresh follows the band position of each P picture. Band CTUs
are intra-only with the rough search's split, refreshed CTUs clamp their
predictor and leave out the search points that reach the refresh limit, every
reference read of a refreshed CTU stays left of the limit, temporal-blocked
PUs never use their blocked merge and AMVP entries, and the PUs at the top
right of the last band column drop the intra modes that read unrefreshed
samples.

The frame-bit guard takes alr_rc's allowance per CTU and keeps alr_md's
running estimate. It forces CUs to skip or to intra without residual, drops
the chroma residual and the residual of intra-only CUs that no longer fits,
and codes SAO off in a CTU that ends forced. A picture with half of its CTUs
or more ended forced takes the largest frame step. Rate control takes the bits of
each CTU as the Entropy coding page counts them, from the renormalization
shifts of the model's own coder and the header bytes, and the model stops
with an internal error when the CTU counts of a picture do not add up to
eight times its bytes without emulation prevention.

What it leaves out
------------------

* The motion field in memory and the stream ring are not modelled, because
  no output of the model depends on them.
* Frames with an AXI error response are encoded from the clean source. The
  runner leaves such frames out of the comparisons, and the frame after them
  is made IDR through ``force_idr``.

Assumptions to confirm
----------------------

These points are not settled by the pages above. The model takes the
simplest reading, and each changes the trace or the stream if the hardware
reads it another way.

#. ``split`` in the trace holds the split as coded. A 16×16 digit is 0 when
   the 32×32 node is not split or the 16×16 node lies outside the picture.
#. The ``sao`` line is written for every CTU, all zero when SAO is off.
#. AzbThr(q) is 2·2^((q − 4)/6) rounded half up.
