Internal interfaces
===================

The eleven units talk through the records of ``alr_pkg``. This page gives the
timing rules behind those records, so that each unit can be built and tested
against its neighbours' contracts alone. Every unit runs on ``clk_i``, takes
``rst_ni`` as it enters the block and releases its own reset through a
two-stage synchronizer of its own (``alr_rst_sync``), so every unit leaves
reset at the second rising edge after the release, or one edge later where
the release falls too close to an edge for one unit's first stage. Every
unit-to-unit output stays idle until ``alr_ctl`` starts a picture, which
takes a register write, so a unit that leaves reset one edge after another
sees no transfer in that edge.

``clear_i`` is the soft reset of the pipeline: a
one-cycle pulse after which a unit holds no token, no pending work and no
partial output, exactly as after ``rst_ni``, except where the interface
specification says otherwise (the AXI4 port stage of alr_fetch). A register
that a later operation accumulates into, ORs into or counts on from its last
value is returned to its start value by the clear, or by the start of that
operation before its first update, so nothing left from a cut operation is
merged with new data.

Handshakes
----------

A channel with valid and ready transfers at every edge at which both are high.
A sender that raises valid keeps it high, with the payload unchanged, until
that edge. The soft reset is the one exception, because ``clear_i`` reaches
both ends of an internal channel in the same cycle and both forget the
transfer. In the cycle in which ``clear_i`` is high a sender may change or drop
its offer, and an offer that stood in that cycle need not stand after it. For
example, alr_cabac_bin may have a bin command waiting for alr_cabac_arith when
the pulse comes, and drops it at the edge that ends the pulse. The stream port
and the AXI4 port stage of alr_fetch keep the rules of the Interface
specification instead: a cut NAL unit ends with ``tlast``, and a write burst
whose address was accepted is completed.

The assertion macro ``ALR_ASSERT_HANDSHAKE`` checks this rule when the soft
reset is passed as its clear argument. It checks the hold after every edge at
which ``clear_i`` was low and valid was high without ready, and it checks
nothing after the edge of the pulse. The clear is part of the property and
not of its ``disable iff``, because ``disable iff`` reads the current value of
``clear_i``, not the sampled one. An event simulator then sees the pulse
already gone at the edge that ends it and checks an offer that the clear has
just dropped.

Slots and tokens
----------------

alr_ctl starts a slot with a one-cycle ``slot_start`` pulse. In the same cycle
``tokens[0..4]`` change to the tokens of the five stages and stay constant
until the next pulse. Stage 0 is alr_fetch, stage 1 is alr_ime, alr_intra and
alr_rc, stage 2 is alr_md with its engines, stage 3 is alr_lf and stage 4 is
alr_cabac.

A unit whose stage token has ``valid`` set starts its work on the pulse and
raises ``done_o`` for exactly one cycle when it has finished, at the earliest
one cycle after the pulse. A unit whose token is invalid does nothing and does
not raise ``done_o``; alr_ctl counts that stage as done. The next slot starts
when every stage holding a valid token has reported done. Stage 1 reports
done when all three of its units have.

The token's bank fields select the inter-stage buffer banks. Each counts
modulo its bank count (``SrcBanks`` 4, ``SresBanks`` 3, ``RecBanks`` 2,
``SynBanks`` 3, ``SaoBanks`` 2), advancing by one for every valid token that
enters S0, so a bank is never rewritten between its write and its last read.

``frame_start`` pulses once, before the first slot of a frame, in the cycle
the active configuration ``cfg`` changes. ``cfg`` is constant from that pulse
until the frame has drained.

A soft reset reaches the units one cycle after the edge at which it takes
effect, because alr_ctl registers ``clear_i`` before it fans out. At that edge
alr_ctl stops its walk, so no slot starts in the cycle of ``clear_i``, but it
keeps the tokens until the edge that ends the ``clear_i`` pulse. A unit that
finished its work just before the edge raises ``done_o`` in the cycle of
``clear_i``, and it still finds its token there. alr_ctl takes that done but
completes no slot in that cycle, so it neither ends the picture nor records a
slot length in ``MAX_SLOT``. For example, with the soft reset taking effect at
the end of cycle 100, ``clear_i`` is high in cycle 101, ``done_o`` may still
pulse in cycle 101 with ``tokens`` unchanged, and from cycle 102 every token
is invalid and no unit raises ``done_o``.

Source CTU
----------

alr_fetch writes the source CTU (luma 32×32, Cb and Cr 16×16, and the luma
line above it) into bank ``src_bank`` during S0.

In S1, alr_fetch broadcasts the CTU of ``tokens[1]`` on ``src_s1`` once, one
record per cycle while ``src_s1_valid`` is high, in this order: the above line
(``SrcRowAbove``, samples x−1 to x+63 relative to the CTU, ``avail`` clear for
samples outside the picture or in a row above row 0), then luma rows 0 to 31,
Cb rows 0 to 15 and Cr rows 0 to 15. Luma rows use ``pix[31:0]``, chroma rows
``pix[15:0]``. Samples outside the picture are padded by repeating the edge
sample and have ``avail`` clear. The broadcast starts within 4 cycles of the
slot pulse and has no backpressure, so every S1 reader keeps what it needs.

In S2 and S3 the readers (alr_md, alr_fme and alr_lf, each on its own port)
request one row with ``*_rd_valid`` and a ``src_rd_t``. The row comes back
exactly two cycles later with ``*_data_valid``. A reader may request every
cycle. A request made in the cycle of ``clear_i`` or in the cycle before gets
no row back, because alr_fetch forgets its reads in flight with the clear,
so a reader forgets its outstanding requests at the same edge.

Search rings
------------

Ring A serves alr_ime and ring B serves alr_fme. A reader addresses its oldest
unreleased window with window-relative coordinates (0 to 103 across, 0 to 71
down for luma; 0 to 51 and 0 to 35 for chroma). Window sample (0,0) is picture
sample (``win_x``, ``win_y``) of the CTU's ``ctu_info_t`` and chroma window
sample (0,0) is chroma sample (``win_x`` >> 1, ``win_y`` >> 1), with
arithmetic shifts. Every sample is padded by clamping its picture coordinates
into the picture. A ring A request
returns the 33 samples x to x+32 of row y; a ring B request returns the four
rows y to y+3 of the 24 samples x to x+23. Rows past the window and column
groups that hold none of its columns return zero, and the rest of a group
that the window only partly covers returns its picture samples (Search
window, Samples and padding). Data comes back exactly two cycles after the
request, and a request can be made every cycle. ``ringa_release`` (from alr_ime) and
``ringb_release`` (from alr_md) pulse once per CTU when the reader is finished
with its oldest window. alr_fetch reports S0 done only when both windows of
its CTU are complete in the rings.

CTU facts
---------

``info_s1`` and ``info_s2`` are the ``ctu_info_t`` of the CTUs in S1 and S2,
constant for the slot. They carry the window origin, the predictor ``pmv``,
the six co-located motion entries (16×16 blocks (0,0), (1,0), (0,1), (1,1) of
the CTU and (2,0), (2,1) of the first column of its right neighbour, in that
order, ``avail`` clear outside the picture or where the block was intra), the
clamped ROI offset, and the refresh fields of the Search window page
(``refresh_limited``, ``refresh_limit_x``, ``in_refresh_band``,
``refresh_edge``).

alr_ime pulses ``res_valid`` once in S1 with its result; ``res.ctu_mv`` is the
32×32 2N×2N vector that alr_fetch keeps for later predictors.

Search results
--------------

alr_ime, alr_intra and alr_rc each pulse ``res_valid`` once per S1 CTU with
their record. alr_rc's ``res_valid`` carries ``ctu_qp`` and both lambdas for
the searches. Its ``qg_valid`` pulses once per S1 CTU, no earlier than
``res_valid`` and before alr_rc reports done, when the whole record is valid
(``qg_qp`` and ``bit_allow`` too), and alr_md stores the record on that pulse. alr_md stores the three records in bank ``tokens[1].sres_bank``
and reads them in S2. alr_rc pulses ``res_valid`` within 8 cycles of the slot
pulse, because alr_ime and alr_intra need its QP and lambdas; they watch
``rc_valid`` for it.

Engines of S2
-------------

Command channels use valid and ready. Result channels have no backpressure:
alr_md must take every beat.

alr_fme takes a ``fme_cmd_t`` for one block of the CTU in S2 (position and size
in luma samples inside the CTU, the vector in quarter samples relative to the
block). ``FmeOpPredLuma`` returns the luma prediction, ``FmeOpPredChroma`` the
Cb then Cr prediction of the co-sited chroma block, and ``FmeOpSatdLuma``
returns only ``stat`` with the SATD of source minus prediction. Prediction
beats carry 32 samples of the block in raster order (a 16-wide block puts two
rows in a beat, an 8-wide block four, a 4-wide block eight); ``pred_last``
marks the final beat. ``stat`` comes once per command, after the last beat,
with ``in_window`` clear when the reference block with its taps is not inside
the window (no prediction beats are sent then).

``FmeOpRefine`` returns one ``fme_refine_t`` on ``refine_o`` with a one-cycle
``refine_valid_o``, in the cycle before the command's ``stat``, and no
prediction beats. The points, their order and the cycles a refinement takes
are given on the Interpolation page.

alr_intra's prediction engine takes an ``ipred_cmd_t`` with the neighbours,
already gathered by alr_md, and returns the prediction in the same beat format.

alr_tq's forward path takes a ``tq_cmd_t`` and the residual in the same beat
format (a 4×4 block is one beat with 16 samples), and returns the quantized
levels in the same format, then one ``tq_stat_t``. The inverse path takes a
command and levels, and returns the residual. Both paths accept a new block
while the previous one is still in flight. alr_tq registers the forward
command and residual beats where they enter.

alr_md releases every inverse block with a valid and ready transfer on
``tqi_release`` once the bin guard has decided whether the block is kept,
one transfer per block in block order. alr_tq returns no residual beat of a
block before its release, so alr_md always holds the keep decision when the
first residual beat arrives, whatever the latencies. alr_md drives the
release with the guard's keep pulse. alr_tq takes a release at once while
fewer than 15 are waiting, which is more final TUs than alr_md has in flight. The Transform page gives the details.

S2 to S3 and S4
---------------

The CU record carries one chroma cbf per component and chroma TU:
``cbf_cb[0]`` and ``cbf_cr[0]`` alone for a CU with one chroma TU (every
2N×2N CU, and an 8×8 CU whose four 4×4 luma TUs share their parent's chroma
TU), entries 0 to 3 in z-order for the four chroma TUs of a split 16×16 or
32×32 CU. Unused entries are zero. The cbf coded at transform depth 0 of a
split CU is the OR of its four entries.

alr_md keeps the reconstruction (before deblocking) in two banks and the
syntax and coefficients in three. alr_lf reads reconstruction rows with
``rec_rd`` (data two cycles later) and takes the edge data of its bank from
``dbk_edge[rec_bank]``. alr_cabac reads CU records with ``syn_rd`` (record one
cycle later), the CTU record from ``ctu_syn[syn_bank]``, and coefficient 4×4
sub-blocks with ``coef_rd`` (data two cycles later). Coefficients are stored at
their position in the CTU for luma and in the CTU's chroma block for Cb and Cr.

alr_lf keeps the SAO parameters in two banks and alr_cabac reads
``sao_param[sao_bank]``.

alr_md pulses ``ctu_forced_valid`` once per CTU when the CTU leaves S2, with
``ctu_forced`` set when the frame-bit guard ended the CTU with ``forced`` set
(Rate control page). alr_rc counts these per picture for its frame step, and
the same value reaches alr_lf as ``sao_off`` in the edge data.

Memory write clients
--------------------

alr_lf, alr_md and alr_cabac write memory through alr_fetch. A client offers
a ``mem_wr_req_t`` (40-bit byte address, 16-byte aligned, ``len`` beats minus
one, never crossing 4 KB) and then exactly ``len``+1 beats with ``last`` on
the final one. Requests and beats each use valid and ready, and a client may
offer its next request before its beats are done. alr_fetch returns one
``resp_valid`` pulse per request, in request order, with ``resp_err`` set for
an error response. After ``clear_i`` a client receives no ``resp_valid`` for a
request that alr_fetch accepted before it.

Status
------

alr_fetch pulses ``rd_err`` and ``wr_err`` for every error response, and holds
``wr_idle`` high while no write is queued or outstanding. alr_cabac pulses
``ctu_bits_valid`` with the bits of each CTU, pulses ``row_done`` when the
last byte of a row's slice segment has left on every enabled output, pulses
``ring_err`` for every stream-ring line whose write response carries an
error (alr_ctl records it as ``ERR_STATUS.RING_WRITE``), and holds ``out_idle`` high while its output FIFO and ring writer are
empty. The same error response also gives a ``wr_err`` pulse from alr_fetch.
