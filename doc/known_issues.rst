Known issues
============

This is the one list of failing tests, missed targets, features not yet built
and weaknesses found by probes or by reasoning. Each line gives the reason.
Tests named here stay in the suite and are listed in ``dv/known_failures.txt``
with the checks that fail. The run reports them as skipped while they fail
exactly those checks, and fails on any other check, on an assertion or when a
named check passes (Verification, Known failures). Test results come from one
``make ci`` run in a fresh clone of the design as it stands, unless a make
target is named.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 28 14 58

   * - Test
     - Failing checks
     - Reason
   * - top-bins_noise_p010_64x64, top-carry_noise_p010_64x64
     - ``carry_run``
     - ``carry_run`` fails: the decisions change with the cycle guard and
       bin guard charges, and the model's streams carry through at most 12
       and 11 outstanding bits against the 16 required. Stream, trace,
       decode and every assertion pass. The corner case now has its own
       test, carry_noise_136_p010_64x64, with a seed that gives 19 bits
       (Verification, Test plan).
   * - top-pan_quarter_256x128
     - ``true_vector``
     - Motion target missed: 57 of 84 counted inter PUs (67.9%) carry the
       true quarter-sample vector (5, −3) against 95%, as in the model. The
       source moves by bilinear interpolation rather than by HEVC's filters,
       so most misses are quarter steps won by a neighbouring point (Targets
       and budgets). Stream, trace and decode equal the model.
   * - top-pan_quarter_128x64, top-pan_hevc_quarter_128x64
     - ``true_vector``
     - No inter PU is counted (0 of 0), so the motion target is not
       measured at this size. Every P picture of the 4×2-CTU picture is
       coded in 32×32 CUs, and the true reference block of each, with the
       taps of its fractional vector (5, −3), reaches past a picture edge.
       Stream, trace and decode equal the model.
   * - top-ring_wrap
     - ``max_slot``
     - MAX_SLOT 3,491 against 3,200. The IDR picture of 64×64 keeps 1,202
       bytes of residual since the bin guard counts its charge from the
       levels, about 300 bytes a CTU, more than the 256-byte ring read every
       3,000 cycles takes in a slot, so the full ring stalls the pipeline as
       the Interface specification requires (as in ring_only_full_64x64).
       Stream, trace, ring contents and decode equal the model.
   * - top-write_stalls_64x64
     - ``max_slot``
     - MAX_SLOT 5,585 against 3,200. The memory model holds ``AWREADY`` and
       ``WREADY`` low and gives no write response for 1,500 to 4,000 cycles,
       four times, far outside the memory conditions of the Search window
       document, and the slots in flight wait for their writes. Stream,
       trace and decode equal the model and no assertion fires.
   * - top-rc_cbr_error_idr_4m
     - ``rate``
     - Rate target missed, with stream, trace and decode equal to the model
       (``make test-top-rc_cbr_error_idr_4m``). Picture 2, the IDR picture
       forced by the read error in picture 1, is forced whole and still
       takes 105 bytes (840 bits, 792 of them reported by alr_cabac and six
       emulation prevention bytes) against a cap of 660 at 256×64, which is
       127% of 1.25 times the budget, with the buffer at 50% of a frame. Its
       parameter sets and slice segment header alone pass the cap, so no
       guard can hold this picture at this size and rate. Under the guard as
       first specified it took 376%.
   * - top-sao_bands_top_nv12_128x64
     - ``trace_points``
     - ``trace_points`` fails: sao_bands_top_nv12_128x64 no longer codes
       luma band position 29. Its seed and QP were chosen in the model
       under the earlier cycle guard charges, and the raised charges change
       the decisions that come before SAO. sao_bands_top_p010_128x64, which
       failed in the same way on its chroma band position 29, hits all four
       of its points again since the bin guard counts its block charge from
       the levels (``dv/run_top.sh``). Every other check passes under
       both simulators, with stream, trace and decode equal to the model
       (``make ci`` in a fresh clone). Under the earlier charges both also
       failed ``seq_cu_within_charge``, as camera_lead_64x64 did, which now
       passes. Both points are now reached by sao_band29_nv12_128x64 and
       sao_band29_p010_128x64, I-picture tests in which the cycle guard
       never acts. A copy of the model with every charge cut by 30% gave
       the two failing tests other traces again, in which both hit every
       point they name.
   * - top-soft_reset_sao_stat_p010_64x48
     - ``rate``
     - ``rate`` fails for the reason of rc_cbr_reset_idr_64x32, with
       stream, trace and decode equal to the model. Picture 1 is coded
       again after a soft reset 4,961 cycles after its doorbell, so it is
       the first picture after a reset, which the frame-bit guard leaves
       alone. It takes 623% of 1.25 times its budget, and the buffer reaches
       742% of the budget. The check exempts only picture 0.
   * - top-random_348
     - ``rate``
     - ``rate`` fails for the reason of rc_cbr_reset_idr_64x32, on picture
       2 coded again after the soft reset. Every other check passes under
       both simulators, and their outputs are equal outside picture 2,
       which also has a write error. The seed is kept as drawn, because it
       was found at the end of the run and not cut down.
   * - top-ring_only_full_64x64, top-ring_full_backpressure_64x64
     - ``max_slot``
     - ``max_slot`` fails (``MAX_SLOT`` 4,613 and 10,497 against 3,200),
       with stream, trace, ring contents and decode equal to the model. The
       first test has a 32-byte ring, which holds 16 bytes, as the only
       output and reads it every 300 cycles. The second has a 48-byte ring
       read every 1,500 cycles beside 60% backpressure on the stream port.
       A full ring stalls the pipeline as the Interface specification
       requires, and the stall counts in the slot. The check has no setting
       that leaves out slots stretched by the output.
   * - top-soft_reset_slow_reads_p010_64x64
     - ``max_slot``
     - ``max_slot`` fails (``MAX_SLOT`` 4,479 against 3,200), and every
       other check passes against the model, the soft reset with 15 read
       bursts open included. The test gives the memory model
       ``read_rate = 1/4``, below the 0.6 beats per cycle that the Search
       window document asks of memory for S0 to fit its slot, so the slots
       of the P010 window loads stretch. The rate was chosen to keep many
       beats outstanding at the reset, without regard to the slot.
   * - top-rc_cbr_reset_idr_64x32
     - ``rate``
     - ``rate`` fails, with stream, trace and decode equal to the model.
       Picture 1 is coded again after a soft reset, so it is the first
       picture after a reset, which the frame-bit guard leaves alone. It
       takes 682 bytes against a cap of 750 bits (727%, the buffer at 801% of
       a frame). The check exempts
       only picture 0. Fifteen of the new random seeds fail the same way
       (Random seeds).
   * - top-rc_cbr_forced_idr_32x16
     - ``rate``
     - ``rate`` fails, with stream, trace and decode equal to the model. The
       IDR picture forced in frame 1 of a 32×16 picture with a budget of 149
       bits takes 82 bytes against a cap of 186 bits (353%), because its
       parameter sets and slice segment header alone pass the cap, as in
       rc_cbr_error_idr_4m. Random seeds 165, 212, 232 and 314 fail the
       same way.
   * - top-latency_fast_rows_96x256
     - ``latency``
     - ``latency`` fails (43,730 cycles against a bound of 35,200), with
       stream, trace and decode equal to the model. The row pulses come
       every 1,000 cycles, far faster than a row of three CTUs is coded, so
       the rows queue. The bound of (CTU columns + 8) slots holds only for
       rows that arrive no faster than the pipeline takes them. The same
       test at 96×192 stayed within the bound (34,120 cycles). Seven of the
       new random seeds fail the same way (Random seeds).
   * - top-latency_ring_only_32x64
     - ``latency``
     - ``latency`` fails with no row latency measured, and every other check
       passes. The testbench measures row latency at the ``tlast`` of each
       slice segment on the stream port, which is off when the ring is the
       only output. Random seeds 175, 270, 300 and 338 fail the same way.
   * - mutant-M16
     - not run
     - Not run, waived, one of the two waivers. It survives main_nv12_64x64,
       random_6, bottom_96x48 and tmvp_halves_96x64. Its difference at the
       ports needs a start for a CTU whose first row lies outside the
       picture, which alr_md never gives. formal-mvw-skip proves that
       under that start rule the writer never skips its first row, so the
       mutated address step happens only before the idle state, where the
       next start loads the address again. That last step is by reading the
       module: the equivalence checker with the same start rule and
       payloads counted only while valid (``formal/equiv/alr_md_mvw_placed.sv``)
       ran out of its hour without a verdict.
   * - mutant-M23
     - not run
     - Not run, equivalent. It survived main_nv12_64x64, random_14,
       s2_inter_8x8_64x64 and pan_quarter_128x64. It changes only the
       reset value of ``merge_zero_q``, which every CU start clears before
       it is read. The equivalence checker proves the mutated
       alr_md_decide equal to the unchanged RTL from reset under the
       sequencer's rule that a CU starts with ``SCuStart``
       (``formal/equiv/alr_md_decide_started.sv``), a rule that
       ``decide_cu_started`` asserts in alr_md's unit testbench.
   * - mutant-M30, M33
     - not run
     - Equivalent to the design. The equivalence checker proves the mutated alr_rc_activity
       (M33, the one parameter set in use) equal to the unchanged RTL from
       reset. For alr_fme_satd (M30) the proof ran out of its hour with 208
       points undecided, but the mutant and the unchanged module synthesize
       to byte-identical netlists for both parameter sets in use, and the
       reference of the mutant has no read past the end of an array.
   * - mutant-M06, M20
     - not run
     - Equivalent to the design: the widened select is cut back to the same
       bits on assignment. The mutant and the unchanged module synthesize to
       byte-identical netlists (alr_fme_filter, and alr_tq_stage for each of
       its four parameter sets). For M06 this was repeated on the filter of
       the one-read refinement, whose line is the same. A run of the equivalence checker on the mutated alr_fme_filter
       against its RTL was stopped after 8 minutes for lack of memory on the
       shared machine and was not run again.
   * - mutant-M27
     - not run
     - Waived: the line is in a simulation-only byte checker of the NAL
       packer, so the mutant leaves the design unchanged.

Random seeds
------------

Every drawn configuration, the eight random tests of the suite and
``tmvp_halves_96x64`` now run under Verilator, from its random start state,
and under the event simulator (``sim = both``). They were run with
``make test-top-NAME``, two at a time, on a shared and heavily loaded
machine:

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Test
     - Wall-clock
     - Result
   * - random_14, random_19, random_69, random_138, random_153,
       tmvp_halves_96x64
     - 162 to 876 s
     - every check passes under both simulators, and the event simulator's
       outputs equal Verilator's
   * - random_6
     - 344 s
     - ``fme_place_settled`` fired at cycle 92,577 under both simulators,
       with equal outputs that equal the model. The assertion stated the
       wrong rule during a soft reset's clear (Interpolation and SATD). With
       the rule corrected it still fired in the event simulator, which
       reads disable iff at the edge where the one-cycle clear falls, so the
       clear is now also sampled in the antecedent, and the test passes
       under both simulators (the event simulator's half run alone after
       the change)
   * - random_33
     - 54 s
     - every check passes under both simulators with the frame-bit guard as
       a bound (``make test-top-random_33``), and the event simulator's
       outputs equal Verilator's. Picture 2, the IDR picture forced by the
       read error, takes 80% of 1.25 times its budget, against 192% before
       the bound
   * - random_38
     - 79 s
     - every check passes under both simulators with the guard as a bound
       (``make test-top-random_38``), as it did after the runner change
       below (the first run, 478 s, failed the comparison between them)

In random_38 the two simulators coded frame 0 differently. That frame gets
``DECERR`` on its ROI read, and the memory model answers the read with
random data that each simulator draws in its own way. The stream of each
simulator equals the model's outside that frame, so the runner now leaves
the frames of ``error_ranges`` out of the comparison between the simulators,
as it does in the comparison with the model.

Two cuts of random seed 268 fired assertions just after a soft reset in
mid-picture. In soft_reset_sao_stat_p010_64x48 the latency check of the SAO
statistics still expected the source rows of the requests made in the clear
cycle and the cycle before, which alr_fetch drops with the clear. The check
stated the wrong rule and now follows the one given under Source CTU in the
Internal interfaces document. In soft_reset_s1_done_p010_64x48 alr_ime
finished in the cycle in which the soft reset took effect and raised done in
the next one, the cycle of the units' clear, after the scheduler had already
dropped its tokens. The scheduler now keeps its tokens until that clear
(Internal interfaces, Slots and tokens), and the scheduler proofs
(``make formal-sched-order formal-sched-banks formal-sched-reach
formal-ctl-bounded``) pass with the two reset inputs tied as alr_ctl drives
them. Both tests now pass every assertion and every check against the model
under both simulators (``make test-top-NAME TOP_SIM=both``), except ``rate``
in the first (Failing tests). After the change, ``make test-top-NAME`` for
soft_reset, soft_reset_stream, soft_reset_packet_64x256,
soft_reset_doorbell_64x64, soft_reset_rows_wait_64x160,
soft_reset_writes_packet_64x128, hard_reset, hard_reset_reads,
hard_reset_doorbell_64x64 and hard_reset_rows_wait_64x160 passed every check,
and soft_reset_slow_reads_p010_64x64 and rc_cbr_reset_idr_64x32 failed only
``max_slot`` and ``rate`` with the figures given under Failing tests. These
ran under the simulators that their test files name, which is Verilator alone
for all but soft_reset_packet_64x256. soft_reset, soft_reset_stream,
hard_reset and soft_reset_doorbell_64x64 were also run with ``TOP_SIM=both``
and passed every check, with the event simulator's outputs equal to
Verilator's.
``make test-unit-ctl`` and ``make test-unit-lf`` passed under both
simulators.

The nine rate tests name Verilator alone in their test files. With the
frame-bit guard as a bound they were also run in the event simulator alone
(``TOP_SIM=simulator bash dv/run_top.sh NAME DIR``), with the same checks
against the model. Each gives the model's stream and trace, and the results
equal Verilator's: eight pass every check and rc_cbr_error_idr_4m misses the
rate target by the same 127% (Failing tests). The four refresh tests and
s2_intra_nxn_ctu_32x32 passed every check in the event simulator as well.

``make test-random SEEDS="102 117 121 127 137 144 146 150 154"`` ran the
seeds that had run under the event simulator alone before (they draw intra
refresh, an ROI map or a reset). All nine passed every check under both
simulators, so no seed is added to the failing tests.

The event simulator's run follows the Verilator run in the same job. In
random_14, random_19, random_138 and tmvp_halves_96x64 it took 97 to 311 s,
against 40 to 541 s for Verilator. By these figures the nine tests that now
run both add 15 to 45 minutes of CPU time to ``make ci``, 2 to 6 minutes on 8
cores, and random_19, whose job took 876 s, may become one of the longest
jobs. No ``make ci`` run measured this.

New seeds from 155 on were run under Verilator alone, each drawn file
through ``dv/run_top.sh`` as ``make test-random`` runs it, with
``TOP_SIM=verilator``, two at a time beside other jobs, until 21:00 UTC.
The 221 seeds 155 to 375 took 8 to 105 s each, and 182 of them passed.
Every seed that failed was run again with ``TOP_SIM=both``. In every one
the event simulator's stream, trace and reconstruction equal Verilator's
(outside the pictures with an error response) and the same checks fail,
except that an assertion fires in one simulator only in two seeds: 268
under Verilator and 348 under the event simulator. One kind of failure is
a difference between the RTL and the specification, one is a set of
assertions that fire just after a soft reset, and the rest come from drawn
conditions outside those that the checks assume. Each kind has a short
test of its own among the failing tests:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Seeds
     - Result
   * - 155, 156, 158 to 164, 166, 169, 171, 173, 176 to 183, 185, 187,
       188, 190 to 192, 194, 196 to 201, 203 to 209, 213 to 218, 220, 222
       to 226, 228 to 231, 233 to 247, 249 to 267, 269, 271 to 275, 277 to
       281, 283 to 299, 301 to 308, 310, 312, 313, 315 to 323, 325, 327 to
       333, 335 to 337, 339 to 347, 349 to 355, 357 to 360, 362, 364 to 373,
       375
     - every check passes
   * - 172, 184, 193, 202, 211, 219, 276, 326
     - ``trace`` differed from the model in the cycle guard levels of the
       CUs of a CTU forced whole at the right or bottom picture edge, with
       stream and decode equal to the model (``guard_whole_edge_88x32``,
       ``guard_whole_edge_p010_24x32``). This was the one difference
       between the RTL and the model that the new seeds found. alr_md walked such
       a CTU with every CU 2N×2N and without N×N, where the cycle guard
       must charge each CU with the PartMode and ``nxn`` bit that S1 gave
       its node. With the walk fixed, ``make test-random`` passes every
       check in 172, 184, 193, 202 and 276, 211, 219 and 326 fail ``rate``
       alone, as in the row below, and guard_whole_edge_88x32 and
       guard_whole_edge_p010_24x32 pass. A copy of the model that printed every CTU forced whole found
       the ``nxn`` case in random_33 alone among the suite's tests (seven
       intra-only CTUs), which passes under both simulators
       (``make test-top-random_33``)
   * - 268, 348
     - an assertion fired just after a soft reset, alr_lf's
       ``stat_src_latency`` in 268 (soft_reset_sao_stat_p010_64x48) and
       alr_lf_wb's ``wb_beat_hold`` in 348 (random_348, as drawn). Both
       checks stated a rule that the soft reset's clear may break, and both
       now state the rule of the Internal interfaces document (Source CTU,
       Handshakes). With them, both tests fail ``rate`` alone
   * - 157, 167, 168, 195, 210, 211, 219, 221, 268, 309, 311, 326, 348,
       361, 363, 374
     - ``rate`` fails on the picture coded again after a soft or hard
       reset, which the frame-bit guard leaves alone
       (rc_cbr_reset_idr_64x32)
   * - 165, 212, 232, 314
     - ``rate`` fails on an IDR picture forced by ``FORCE_IDR`` (165), an
       ``IDR_PERIOD`` of 1 (212) or an error response in the picture before
       (232, 314), whose parameter sets pass a cap of a few hundred bits
       (rc_cbr_forced_idr_32x16). 157 and 167 show the same in picture 1,
       behind their larger miss after the reset
   * - 170, 186, 189, 227, 248, 282, 324
     - ``latency`` fails because the drawn row pacing (1,077 to 8,589
       cycles) is faster than a row of five to eight CTUs is coded
       (latency_fast_rows_96x256)
   * - 175, 270, 300, 338
     - ``latency`` fails with no latency measured, with the ring as the
       only output (latency_ring_only_32x64)
   * - 174, 334, 356
     - ``max_slot`` fails (3,587, 3,632 and 3,282) in Main 10 with random
       gaps of up to 7 or 8 cycles between read beats. Seed 174 with gaps of
       up to 4 or none passes (``MAX_SLOT`` 2,649). A 152×96 cut of it
       (slot_read_gaps_p010_152x96) failed with ``MAX_SLOT`` 3,640 (S0 3,639
       for a CTU of picture 2 that loads its whole window) until the bin
       guard counted its block charge from the levels, and now passes with
       3,012 (``dv/run_top.sh``, Verilator), so its margin rests on how the
       later stages happen to time the reads. Seeds 334 and 356 without the
       gaps pass (``MAX_SLOT`` 2,438)

Random seed 268 fired its assertion in a soft reset, so the delay of the
soft reset was swept over a cut of its configuration (64×48 Main 10 in
fixed QP, ``soft_reset = 1:N`` for N from 300 to 13,723 in steps of 433,
32 runs under Verilator). Three delays fired an assertion just after the
clear: 6,795 (``sched_s1_done_needs_token`` of alr_ctl_sched), 9,826
(``bin_cmd_hold`` of alr_cabac_bin) and 10,259 (``stat_src_latency``
again, this time without CBR). The first two became tests of their own
(soft_reset_s1_done_p010_64x48, soft_reset_bin_cmd_p010_64x48). In every
run the pictures after the reset equal the model. A second sweep over the
configuration of soft_reset with 30% output backpressure (64×64, delays 211
to 13,321 in steps of 690, 20 runs) fired none. Ten of the first sweep's
resets and five of the second's fell inside a NAL unit.

Seed 348 also fired an assertion, alr_lf_wb's ``wb_beat_hold``, under the
event simulator only and one edge after the clear pulse. Neither it nor
``bin_cmd_hold`` found a fault of the design. alr_cabac's handshake
assertions took the clear out of valid on both sides of the implication, so
they failed at the edge of the pulse whenever an offer was waiting when it
came. alr_lf_wb put the clear in ``disable iff``, which reads current values,
so the event simulator checked the edge after the pulse against the offer
that the clear had just dropped, while Verilator took the sampled clear and
skipped it. A small testbench of the three assertion forms with one waiting
offer and one clear pulse, run under both simulators and not kept in the
repository, showed exactly this. The old alr_cabac form failed at the edge of
the pulse in both, the old alr_lf_wb form one edge later in the event
simulator only, and the new form in neither, while all three failed on an
offer dropped without a clear. Both units now pass the clear to the handshake
macro, which checks the rule of the Internal interfaces document
(Handshakes). With that change random_348 passes the event simulator with the
reset at the same cycle (116,698).

On the design of the commit that added soft_reset_bin_cmd_p010_64x48, the
test still fires ``bin_cmd_hold`` under Verilator at cycle 23,334, and with
only the new assertions put in it passes, with stream, trace and decode
equal to the model. On the current design, whose mode decision has changed
since, it passes with the old assertions too, so its reset no longer meets a
waiting bin command. Fifteen more runs of its configuration under Verilator
with the old assertions fired nothing: eight with delays of 9,818 to 9,850
in steps of 4, all inside a NAL unit, and seven with 90% stream backpressure
and delays of 3,001 to 13,001, two of them inside a NAL unit. A delay of
15,001 with that backpressure comes after picture 1 has ended, so that run
did not test the reset.

Features not built yet
----------------------

- S2 overlaps two CUs only in part. An inter or merge CU hands its last
  transforms and its reconstruction to the tail block, and the next CU runs
  its lists, skip check and refinement steps meanwhile (Mode decision
  document, Two CUs in flight). The rest of the plan is not built: the final
  pass's predictions and job issue still run before the next CU starts, so
  there is no arbitration at alr_fme's command port, alr_tq's job port or
  the store's write port, and the next CU's intra candidates, predictions
  and residual passes wait for the tail to end. Skip CUs, inter-allowed CUs
  that end intra, CUs that start a quantization group (every 8×8 CU with
  ``qg_depth`` 2), the first CU of a CTU's bottom half and every intra-only
  CU still run one after another, so an I CTU gains nothing. The luma
  reconstruction of an N×N CU is not released at its luma keep (design
  review RS-5), and a 4×4 PU still takes its candidates and the winner's
  transform one after the other (Loop4 of 49 cycles). The cycle guard
  therefore still codes the last seven CUs of an I CTU of sixteen N×N CUs
  as 2N×2N (design review RR-3 is not met). Its charges are unchanged, so
  the guard drops exactly what it dropped before, and most 8×8 CUs of a
  dense P CTU still run at level 6 (the level histograms are under Targets
  and budgets).
- The charges of the cycle guard are still the largest cycles measured per
  CU kind with a margin (Mode decision document, Cycle guard), not a
  derivation from the engines' worst-case latency and occupancy stage by
  stage, and they were not lowered for the overlap. The overlap hides a CU's
  tail only under the next CU's lists, skip check and refinement, and only
  when the CU before hands over, so a charge that depends on the CU alone,
  as the guard's rule requires, cannot take credit for it. Lowering the
  table needs a rule that credits a CU with the tail of the CU before, in
  the document, the RTL and the model alike, and that was not written. The
  model takes the same table as before.
- The speculative 4×4 intra loop (the three candidates of a 4×4 PU through
  alr_tq's short path back to back while their SATDs are compared, keep
  decided per TU, design review RR-1 and RR-3) is not built. It needs the
  same per-TU keep order as the overlap above.
- In P pictures, intra is evaluated as 2N×2N only.
- A CTU that passes the frame-bit guard's start check but then forces every
  CU from its first on keeps S1's split (Rate control, Frame-bit guard), so
  it can cost more than its forced form. The start check has found room for
  that split, so the bound still holds.
- An inter-allowed CU that the frame-bit guard forces at its decision has
  already run its whole evaluation (searches, intra check), and only its
  coding changes.
- Not every unit passes ``make pnr`` yet (see Layout and gate-level runs
  below).

Targets and budgets
-------------------

- Motion target: ``make test-motion`` runs seventeen pans and prints, for
  each, the inter PUs that carry the true vector in the RTL and in the
  model. A PU counts only when its block at the true vector, with the taps
  that the luma filter reads along a fractional component, lies inside the
  picture (Verification, Checks). The figures below are from the model, run
  on each test's source, and the RTL traces of these tests equal the
  model's.

  .. list-table::
     :header-rows: 1

     * - Test
       - Counted inter PUs with the true vector
       - Target
     * - pan_whole_128x64
       - 9 of 9 (100%)
       - met
     * - pan_cells_whole_192x96, QP 27
       - 20 of 20 (100%)
       - met
     * - pan_cells_whole_qp22_192x96, pan_cells_whole_qp30_192x96
       - 20 of 20 (100%) each
       - met
     * - pan_cells_quarter_192x96, QP 27
       - 10 of 10 (100%)
       - met
     * - pan_cells_quarter_qp22_192x96, pan_cells_quarter_qp30_192x96
       - 12 of 12 and 10 of 10 (100%)
       - met
     * - pan_edge_whole_qp22_192x96, pan_edge_whole_qp26_192x96,
         pan_edge_whole_qp30_192x96
       - 42 of 42, 28 of 28 and 29 of 29 (100%)
       - met
     * - pan_edge_quarter_qp22_192x96, pan_edge_quarter_qp26_192x96,
         pan_edge_quarter_qp30_192x96
       - 34 of 34, 16 of 16 and 18 of 18 (100%)
       - met
     * - pan_hevc_quarter_256x128
       - 84 of 84 (100%)
       - met
     * - pan_quarter_256x128
       - 47 of 84 (56.0%)
       - missed
     * - pan_quarter_128x64, pan_hevc_quarter_128x64
       - 0 of 0
       - not measured

  At 128×64 every P picture is coded in 32×32 CUs, and the true reference
  block of each, with the taps of the fractional vector (5, −3), reaches
  past a picture edge, so no PU is counted and both tests fail their
  ``true_vector`` check.

  ``pan_cells`` is a texture with detail at every scale from one sample to
  32, moved with HEVC's filters. The ``pan_edge`` tests cut it from a
  texture 128 samples larger than the picture, so the pan brings new
  content in at the edges. ``make motion-sweep`` runs the model alone on
  pans of that kind in 192×96 over three pictures, 16 whole-sample and 16
  quarter-sample pans at a QP from 22 to 30 for each of the seeds 1 to 8.
  The whole-sample pans give 4,707 of 4,809 counted PUs with the true vector
  (97.9%) and 116 of their 128 runs at 95% or more, the quarter-sample pans
  3,141 of 3,199 (98.2%) and 110 of 128. The target asks for every run, so
  it is missed in 30 of the 256. On the eighteen pans of this kind at the
  QPs that first showed the misses, at seeds 41 to 45, 75 of the 90 runs
  meet it (2,357 of 2,425 PUs, 97.2%).

  Of the 159 remaining misses, 149 are in picture 1, whose reference is the
  IDR picture, and 150 have their true block within 16 samples of a picture
  edge. Against a reference coded at QP 22 to 30 the SATDs of points a
  quarter sample apart differ less than the quantization noise in them, so
  the refinement follows the rate. In the interior the neighbours' vectors
  make the true point the cheapest, but the PUs beside the new content take
  their predictors from PUs of that content, whose vectors fit noise, and
  in CTU (0, 0) of picture 1 no PU has a spatial or temporal neighbour with
  the pan's vector. 23 of the 30 failing runs start in that CTU, with a PU a
  quarter sample off that the next CUs then merge or skip with, because
  merging it costs fewer bits at an equally flat SATD. The other misses are
  CUs at cycle guard levels 4 to 6 with no merge candidate near their
  integer vector, and a few 32×8 and 16×16 PUs of picture 2. The integer
  search also misses the true point by a whole sample on some small PUs
  at the top edge, whose sampled SAD reads only 4 of every 16 samples, and
  the refinement reaches only three quarter samples from its start.

  Tried in the model and left out: doubling the integer search's vector
  cost (six more of the 160 runs of an earlier sweep met the target, but
  testsrc2 content cost up to 8.8% more bits), a bias towards the integer
  vector in both refinement steps (one more run), and costing level-6 CUs
  by SATD against the skip candidate (fewer runs than the merge entry rule
  at more cycles).

  The quarter-sample ``pan`` source of pan_quarter_256x128 builds each
  picture at four times the size from a texture that is constant over
  aligned cells of four by four of its samples, and box-filters it down, so
  a fractional move is bilinear interpolation between the samples of the
  first picture, which HEVC's 8-tap filter does not reproduce. The true
  point still has the lowest SATD against the previous source picture in
  nearly every quarter step, but against the coded reference the coding
  noise decides between it and its neighbours. The refinement's threefold
  rate weight then follows the neighbours' vectors, which on this source
  are often off the true point, so the pan fell from 57 to 47 of 84 true
  vectors when the weight came in. In ``pan_hevc`` every picture is HEVC's
  prediction of the one before at the true vector, and the same encoder
  meets the target on the larger pan.
- A whole window reload in P010 stays within the 2,400-cycle S0 budget only
  when the read channel delivers one beat per cycle (1,935 at most in
  ``make test-unit-fetch``, 2,045 in ``make
  test-top-rows_down_nv12_256x96``). At the memory model's limit of 0.6
  beats per cycle it takes up to 3,033 cycles and the slot 3,034 (``make
  test-top-reload_jump_p010_192x96``), and below that limit a whole reload
  can exceed the 3,200-cycle slot. The memory model of
  refresh_pan_p010_200x96 delivers about 0.57 beats per cycle, and there 23
  of 189 CTUs take more than 2,400 cycles in S0, up to 2,742, with a
  longest slot of 2,743 (``make test-top-refresh_pan_p010_200x96``), against
  3,118 and 3,119 before windows reused rows. Windows that
  reuse groups, and now rows, read few beats but one burst per row, so at
  read latency 150 the 16 outstanding bursts bound them to about 1,750
  cycles. The write queues of ring B hold 16 entries since alr_fme's reads
  held up the fill. Synthesized alone after that change and after the rows
  became circular (``make synth SYN_TOP=alr_fetch``), alr_fetch had 28,978
  registers and 58 macros and met the clock by 30 ps. With the reads outside
  the window masked it has 29,010 registers and the same macros and meets
  the clock by 34 ps. The whole-design figures and the register figure of
  alr_fetch in the Architecture document predate these changes.
- With the charges of the Mode decision document (Cycle guard), S2 stayed
  within its charge on every CTU and every CU of the top-level tests below,
  each run under Verilator and the event simulator with every assertion on
  (``make test-top-NAME`` with ``TOP_SIM=both``). With the tail overlap of
  the Mode decision document (Two CUs in flight) the same holds in every
  test of ``make test-top`` under Verilator, and under both simulators in
  s2_inter_8x8_64x64, s2_intra_nxn_64x64, s2_intra_nxn_ctu_32x32,
  s2_intra_nxn_p010_qpmin_64x64 and s2_amp_128x64, whose cycles were the
  same in both. ``seq_cu_within_charge`` checks
  each CU, from the end of the CU before it to its own end, and
  ``seq_cycles_within_charge`` each CTU. Most charges are
  still the largest cycles measured per CU kind with a margin. The register
  on alr_tq's inverse beats, the split cost sum and the one-read skip check
  are added to them exactly, but the allowance for the one-read prediction
  of the searched vectors (InterRes) is measured, and at 16×16 and 32×32 it
  is an estimate that no test has checked at levels 1 to 5. The closest
  margins measured with the overlap are 3 cycles (a 16×16 nL×2N CU at level
  6, 228 against 231) and 4 cycles (8×8 2N×2N CUs at level 6, 147 against
  151, and 8×8 two-PU CUs, 154 against 158), over every test of ``make
  test``. Without
  the overlap they were 2 and 3 cycles. A CU kind or engine path that no
  test has measured could still take more than its charge, which the per-CU
  assertion would then report.
- Before the charges were raised, ``seq_cu_within_charge`` failed in
  ``make test-top-s2_inter_8x8_64x64`` on this design, and had been reported
  failing in main_nv12_64x64, aq_p010_64x64, sao_nv12_40x1080,
  wide_noise_1024x64 and pan_quarter_128x64, while stream, trace and decode
  equalled the model. The charges had been
  measured before the register on alr_tq's inverse beats, the split cost sum
  and the one-read refinement were combined, and 8×8 CUs at levels 5 and 6
  took up to 10 and 1 cycles more than their charges
  (``make test-top-s2_inter_8x8_64x64``).
- ``decide_inter_settled`` failed in tall_32x1088_p010, because it required
  the carry of the split inter distortion sum to be clear in every cycle of
  the cost states. The carry of the last add can still be pending in the
  first cost cycle, which is harmless because the cost unit takes the sum
  two cycles later. The assertion now states the rule of the Mode decision
  document (Engine order), and the RTL is unchanged.
- The cycle guard still drops most of the work of dense CTUs, because its
  charges did not change with the overlap. The guard levels of the CUs in
  those runs (level: CUs) are as below, the same with and without the
  overlap. The longest S2 of s2_inter_8x8_64x64 is now that of its I
  picture, 2,437 cycles, and its longest P CTU takes 2,294 with the
  refinement charge of the step's own cycles (2,606 before the overlap,
  ``make test-top-s2_inter_8x8_64x64``). Over the 72 tests of
  ``make test-top`` the levels 0 to 6 hold 16,304, 644, 1,404, 180, 33, 24
  and 2,796 CUs, as before the overlap.

  .. list-table::
     :header-rows: 1

     * - Test
       - CUs
       - 0
       - 1
       - 2
       - 3
       - 4
       - 5
       - 6
       - Longest S2
     * - s2_inter_8x8_64x64
       - 180
       - 50
       - 3
       - 20
       - 4
       - 0
       - 1
       - 102
       - 2,437
     * - tall_32x1088_p010
       - 194
       - 187
       - 1
       - 6
       - 0
       - 0
       - 0
       - 0
       - not reported
     * - pan_quarter_128x64
       - 161
       - 116
       - 19
       - 23
       - 1
       - 0
       - 0
       - 2
       - not reported
     * - main_nv12_64x64
       - 103
       - 81
       - 3
       - 13
       - 0
       - 1
       - 1
       - 4
       - not reported
     * - aq_p010_64x64
       - 189
       - 50
       - 4
       - 13
       - 6
       - 4
       - 7
       - 105
       - not reported
     * - s2_intra_nxn_ctu_32x32
       - 32
       - 18
       - 2
       - 12
       - 0
       - 0
       - 0
       - 0
       - 2,437
     * - s2_intra_nxn_p010_qpmin_64x64
       - 128
       - 75
       - 10
       - 43
       - 0
       - 0
       - 0
       - 0
       - 2,437
     * - bins_noise_p010_64x64
       - 128
       - 38
       - 2
       - 24
       - 4
       - 0
       - 0
       - 60
       - 2,637
     * - roi_nv12_96x64
       - 180
       - 74
       - 0
       - 12
       - 4
       - 0
       - 0
       - 90
       - not reported
     * - s2_amp_128x64
       - 174
       - 134
       - 20
       - 13
       - 0
       - 1
       - 0
       - 6
       - 2,437
     * - s2_intra_nxn_64x64
       - 128
       - 78
       - 12
       - 38
       - 0
       - 0
       - 0
       - 0
       - 2,437
     * - sao_nv12_40x1080
       - 474
       - 465
       - 1
       - 6
       - 0
       - 0
       - 0
       - 2
       - not reported
     * - wide_noise_1024x64
       - 3,072
       - 599
       - 71
       - 354
       - 128
       - 0
       - 0
       - 1,920
       - not reported
     * - refresh_pan_nv12_256x64
       - 867
       - 798
       - 37
       - 32
       - 0
       - 0
       - 0
       - 0
       - not reported

  In every run the trace, and with it each CU's level, equals the model's.
  The longest S2 is reported by the tests with ``report_s2`` set.
  ``pan_hevc_quarter_128x64`` was not run, because it is not on this branch.
- With the one-read refinement a command with one vector (the skip check,
  the predictions) takes a few cycles longer from its acceptance to its
  result, because it spends two cycles being decoded before its first read
  and its first band needs four row groups, and the chain of such commands
  in each CU adds up. In ``make test-top-s2_inter_8x8_64x64``, measured with a
  state trace added for the purpose and not kept, an 8×8 2N×2N CU at level
  6 spends 44 cycles in the skip check, 20 predicting the
  searched vectors, 20 predicting the final pass and 52 in its transform and
  reconstruction. The refinement steps, which got much faster, rarely run
  in dense CTUs, because the guard's levels 4 to 6 drop both steps. A
  shorter decode was not tried.
- S4 stays within 2,850 cycles in every run measured (at most 1,628 in
  ``make test-top-bins_noise_p010_64x64``, 2,550 in ``make test-unit-cabac``
  under Verilator). The bin guard charges 93 cycles per CU in P pictures and
  38 in I pictures, and a per-block bound on commands and idle cycles. It is
  still far from tight: on testsrc2 64×64 at QP 32 the model keeps 77 of the
  102 luma TUs that carry levels. The idle table of the Entropy coding
  document is looser than its states by 3 cycles per CTU with SAO, 1 per
  intra CU and 2 per PU with an MVD, and the rows for transform units and
  coded blocks were not recounted. The budget holds only while both outputs
  keep up.
- The rough intra search takes at most 1,981 cycles per CTU against the
  2,300 of S1 (``make test-unit-intra_rough``), with one engine that takes
  the PU sizes in turn. The integer search does not run in I pictures, so
  there S1 lasts as long as the rough search, and a slot in which no other
  stage is longer (the first slots of a picture) takes about 1,981 cycles.
- alr_cabac's NAL path takes an event every cycle only while the coder
  releases no run of eight or more FF bytes at once. Such a run holds the
  coder for up to ceil((R − 1) / 3) − 2 cycles (R FF bytes), which the bin
  guard does not count (Entropy coding, S4 cycle bound). No test measures
  that wait. The Reserve's margin of 16 covers it only for runs of fewer
  than 56 bytes.
- The bin pressure offset adds to the QP targets after the clamps of the
  Rate control page, so under sustained dense content QpY can pass
  ``max_qp`` in every mode, and ``init_qp`` in fixed-QP mode, by up to 12.
- The whole design meets 2,500 ps at the slow corner with 71 ps to spare,
  by synthesis's own layout estimate (``make synth``, README), on its third
  attempt. The first ended 47 ps late from alr_tq's inverse transform into
  alr_md's working store, which alr_md now registers at its input, and the
  second 132 ps late inside alr_fme's filter, whose taps are now loaded into
  registers a stage ahead of the products as radix-4 digits (Interpolation
  and SATD, Filters) with every cycle of alr_fme as it was. The units alone
  meet the clock by a few tens of picoseconds (README), and synthesis spends
  what a path has to spare on area, so a unit's slack alone says little of
  its margin. The estimate of one path moved by more than a hundred
  picoseconds between a unit alone and the whole design before, so only
  the layouts (Layout and gate-level runs) tell whether each unit holds the
  clock.
- Registers: 306,397 in the whole design against the aim of fewer than half
  of the 458,000 before the area work, 229,000 (``make synth``). This is
  the fourth attempt at the figure (326,086 in the run before). The largest
  holders are alr_md (79,232), alr_tq (52,894), alr_fme (42,551), alr_intra
  (35,531), alr_ime (32,541), alr_fetch (28,894) and alr_lf (23,164, down
  from 43,063 with its work store in register files).
- Full-size runs. Both full-size runs pass every check on the design as it
  stands (``make test-long LONG_BUILD=1``). ``make
  test-top-long_throughput_1080p`` (two 1920×1080 pictures of noise at QP 4,
  every row ready) ran 9,633,134 cycles in 31 minutes. Its stream of
  1,295,791 bytes and its 72,960 trace lines equal the model, ffmpeg's decode
  equals the reconstruction in memory, and the longest slot is 2,438 cycles.
  ``make test-top-long_latency_1080p`` (rows paced as a 60 frame/s camera,
  read latency 150, 20% output backpressure) ran 13,590,509 cycles in 43
  minutes. Every row of both pictures left within 137,573 cycles of its
  row-ready pulse against the bound of (60 + 8) × 3,200 = 217,600, the
  first picture's rows within 121,636 to 126,833 and the second's within
  137,183 to 137,573, with a longest slot of 2,419. Both ran beside a
  ``make test`` run and a layout.
- Simulation speed. A profile of the suite's build on the full-size
  throughput run (``perf`` on the running testbench, 45 s) put 46% of the
  samples in the design's clocked blocks, 22% in its combinational blocks,
  9% in Verilator's helper for wide-word inserts, 10% in its signed divide
  and modulo helpers and 4% in its assertion control, and only a few percent
  in the testbench. The divides are divisions and remainders by constants
  of loop variables and function arguments, which synthesis folds but
  Verilator evaluates on every pass. By the names in the generated C++ they
  sit in the butterfly function of alr_fme_satd (the SATD engines of alr_md
  and alr_fme) and in the lane and row loops of alr_lf_sao_stat and
  alr_lf_work. They cost only simulation time and were left as they are.
- Full-width drift. An earlier throughput run found the design's
  reconstruction drifting from its own stream in the P picture, from about
  CTU 16 of row 0 (luma x 518, y 31 in ffmpeg's decode). The full-size runs
  above no longer drift. The cause was not proved, because the failing
  design was not run again and much of the design has changed since. The
  fault found since that could explain it is alr_mrg's write past the end of
  an array, which under Verilator overwrote state that follows the array
  (Weaknesses). wide_noise_1024x64 and pan_rows_p010_1024x64 (32 CTU
  columns) keep the full width in CI.
- ``make ci`` took 32 minutes 22 seconds in a fresh clone on 8 cores with
  an empty compiler cache (``.ci/run`` with an empty HOME), against the
  half-hour aim. Two full-size simulations used two of the cores during the
  run. The 122 jobs took 185 minutes of CPU time in all, so on 8 free cores
  the run cannot be much shorter than 24 minutes. The longest jobs were
  alr_ime's unit testbench build (13 minutes), mutant M19 (12 minutes, its
  loop bound changes a variable of the model, so its whole testbench is
  compiled again) and the top-level build (10.5 minutes). The run failed on two tests that
  were not yet listed, random_6 and roi_nv12_96x64, both resolved since. Its
  results against the final list give 132 passed, 0 failed and 11 skipped.
- ``make ci`` took 60.5 minutes in the latest ``.ci/run`` in a fresh clone
  with an empty HOME, against the half-hour aim, while two full-size
  simulations, a synthesis of alr_md and equivalence checks ran beside it.
  Its 155 jobs took 139 minutes of CPU time, so on 8 free cores it could
  not take much less than 18 minutes. The longest jobs were
  wide_noise_1024x64 and pan_rows_p010_1024x64 (15 minutes each, of which
  4 of CPU time), alr_fetch's unit build and mutant M22 (12 minutes each)
  and the top-level build (11 minutes).
- ``make ci`` now also runs the formal proofs, the coverage report and the
  Verilator builds with coverage. One ``.ci/run`` in a fresh clone with an
  empty HOME took about 50 minutes on 8 cores, against the half-hour aim,
  while a whole-design synthesis on four threads and a full-size simulation
  ran beside it for most of that time. It was stopped at 49 minutes with
  every job done but mutant M18, whose copy of alr_intra_rough's unit
  testbench had just started to build. The jobs took 258 minutes of CPU
  time, so on 8 free cores the run cannot take much less than 33 minutes.
  The longest job was alr_intra_rough's unit build, 31 minutes of wall
  clock and 32 of CPU time, because Verilator turns its stimulus into 179
  MB of C++ (the way alr_ime's was before its stimulus went into tables),
  and mutant M18 builds it a second time. Then came the top-level build (24
  minutes, 17 of CPU time) and the unit builds of alr_lf (21 minutes),
  alr_fetch (19) and alr_cabac (17), whose stimulus is compiled as code
  too. alr_ime's unit build takes 2 minutes of CPU time with its stimulus
  in tables.
- Unit testbench builds since that run. With its steps in a table read at
  run time and its model's outer loops kept rolled, alr_intra_rough's unit
  testbench is 13 MB of C++ instead of 188 MB and builds in 1.6 minutes of
  CPU time (``make test-unit-intra_rough``). A build of the testbench as it
  was, started for comparison on the loaded machine, had compiled 16 of its
  67 C++ files after 90 minutes and was stopped, so the figure before is the
  32 minutes of the ``make ci`` run above. alr_lf's unit build went from 48
  to 22 MB of C++ and from 8.4 to 3.6 minutes of CPU time with its pictures
  in a table (``make test-unit-lf``), and most of what is left is the unit
  itself. alr_cabac's C++ went from 70 to 20 MB with the loops of its cycle
  bounds kept rolled, a build of 3.5 minutes of CPU time
  against 6.4 before (``make test-unit-cabac``). alr_fetch's unit testbench was not changed. Its C++
  is 29 MB with no function over 9,000 lines, so its build time does not
  come from a copied model, and where it goes was not traced.
  ``make ci`` has not been run again, so its length with these changes is
  not known.
- The last full run, before these changes, took 50 minutes 16 seconds on 8
  cores in a fresh clone with an empty compiler cache. By the file times in
  its build folder, the tests ended after 22 minutes and the mutants took the
  other 28. Seven top-level mutants recompiled the whole model, four of them
  because of the locale key in the compiler cache. The other three (M22,
  M30, M33) started after the cache held the locale-keyed objects, so by
  their build times they change a variable of the model. M24 took 9 minutes 38
  seconds, most of it recompiling half of alr_ime's unit testbench. In that
  run edge_72x40, latency_64x256 and refresh_pan_nv12_256x64 failed on a
  corrupted SAO record in the testbench and were not yet listed, so the run
  failed. The cause was an out-of-range write in alr_mrg (see Weaknesses),
  and with its fix they pass (``make test-top-NAME``).

Area
----

- alr_md's working store keeps its reconstruction (20,480 bits) and a luma
  copy of the source for the intra candidates (10,240 bits) in flops, for
  the reasons in the Architecture document. Only the source copy that the
  transform passes read is in RAMs. A register-file design of the
  reconstruction with 4-sample words and one RAM set per reader would need
  the write mask of the fakeregfile macros through alr_ram_1r1w.
- alr_md's strip queue (alr_md_coef, 8,256 bits), candidate strips
  (alr_md_icand, 5,120 bits) and search results (alr_md_sres, 9,558 bits)
  are flop arrays over 4,096 bits, for the reasons in the Architecture
  document. The syntax banks and the level FIFO are in register files.
- alr_lf's SAO statistics (alr_lf_sao_stat, 4,752 bits) are its only flop
  array over 4,096 bits, for the reason in the Architecture document. Its
  work store is in register files.

Layout and gate-level runs
--------------------------

- Every unit has been laid out again on the RTL as it stands (``make
  pnr-layout-NAME``) with every net routed, no router DRC violation, no
  slew or capacitance violation, and positive setup and hold slack at both
  corners (README, Place and route). alr_md was laid out once more after
  its refinement came to weigh the rate three times, and meets setup at the
  slow corner by 51.3 ps and hold by 5.9 ps, the least hold margin of the
  eleven units with alr_intra's.
- The routed netlists of alr_ctl, alr_mrg, alr_rc, alr_cabac, alr_ime,
  alr_fetch, alr_lf and alr_md are proved equal to their RTL (``make
  pnr-equiv-NAME``), so these eight units pass ``make pnr``. alr_md's check
  passes with the RTL's unknown values taken as any value, as for
  alr_fetch, alr_lf and alr_intra below (5 minutes on its latest layout),
  and had no answer in 45 minutes on an earlier layout with them matched
  in full. alr_intra, alr_fme and alr_tq fail
  ``make pnr`` on the check alone. alr_intra's and alr_fme's checks, with
  the RTL's unknown values as any value, had no answer in 30 minutes, and
  alr_tq's was not run on this layout, because it had no answer in an hour
  at 14.3 GB on the previous one and the machine's memory was taken by the
  other checks.
- Every equivalence check runs with eqcheck's control rule off. Each unit
  releases its reset through a two-stage synchronizer of its own, and under
  the rule the synchronizer's last register found no partner of its own in
  the reference, in every unit, with the two stages as one vector or as two
  registers, with the synchronizers' registers kept and with plain controls
  asked for. With the rule off the function is proved, but a glitch on a
  clock or a reset net of the netlist is not judged. Why the rule finds no
  partner was not traced.
- Every unit but alr_ctl and alr_mrg is proved equal to its RTL only in
  one direction: every power-up state of the routed netlist behaves as some
  power-up state of the RTL, with registers that no reset sets chosen after
  the reset. The check in both directions from the reset cannot pass where
  synthesis has merged two unreset registers that always take the same
  value once written, because the RTL can power such a pair up unequal.
- The checks of alr_fetch, alr_lf, alr_intra and alr_md take an unknown value of the
  RTL as any value that serves. The RTL reads past the end of an array in
  alr_fetch_pmv's flop RAM, in alr_lf_sao_decide, alr_lf_sao_stat and
  alr_lf_sao_apply, and in alr_intra_pred_prep and alr_intra_pred_gen,
  where simulation gives x and the netlist any value. In alr_md the
  reference's unknown values come from an index past an array, an x
  constant and the outputs of the search result store, which were not
  traced to their lines. So these proofs say
  nothing of what the netlist does where the RTL reads past an array.
  Whether those reads can happen was not analysed.
- ``flow/equiv_dsec.py`` compares a netlist with its RTL through Yosys and
  ABC's ``dsec`` from the state that the reset leaves, where eqcheck has no
  answer. It has been run on alr_mrg's synthesized netlist only.
- alr_intra is repaired for hold with a margin of 25 ps and alr_md with
  40 ps, for the reasons in the layout configuration; alr_intra keeps 5.9 ps
  of hold slack at the slow corner.
- The layout constraints count the port delays from the clock's arrival at
  one register of the unit. This assumes that the clock tree of a
  whole-design layout reaches every unit with the same insertion delay, which
  must be checked when the units are put together. The reset needs no such
  check, because each unit synchronizes its own release.
- The intermediate databases of the eleven layouts take about 65 GB of disk,
  and a full disk stops the flow, the equivalence checker and the
  simulations with no verdict.
- ``make gate-reset`` and ``make gate-top`` pass on the whole-design netlist
  of the design as it stands (2,097,643 cells, ``make synth``, then each
  target). Started from unknown values, the netlist leaves reset with every
  checked control output known, and it codes main_nv12_32x32 (an IDR and a
  P picture of one CTU each) to the model's stream, byte for byte, with
  ffmpeg's decode equal to the reconstruction in memory.
- The gate-level top-level run compares no decision trace and makes no
  slot measurement of its own. The testbench's trace probe and slot monitor
  read nets inside the top level that synthesis does not keep under their
  RTL names, so the gate-level build ties the probe off and leaves the
  monitor out. MAX_SLOT is still read from the netlist's register.
- ``make gate-top`` codes two CTUs of one small NV12 test (15,421 cycles in
  392 s). Main 10, pictures of several CTUs, rate control, the soft reset and
  the error paths were not run at gate level.

- alr_fme keeps its two prediction band registers (5,120 bits) in flops,
  for the reason on the Interpolation and SATD page, and its copy of the
  source CTU's luma (10,240 bits) as eight row banks of 1,280 bits, each
  under the RAM wrapper's threshold, so also in flops. A register-file
  layout of the source copy was not tried.

Weaknesses found by probes or by reasoning
------------------------------------------

- The units leave reset at the same edge in every simulation, because they
  all see the same release of ``rst_ni``. That a unit leaving reset one edge
  after another sees no transfer in that edge (Internal interfaces) is by
  reasoning only. The constraint change of the units' reset (each unit's
  own synchronizer, the port off timing) has no top-level test, because no
  simulation shows a timing constraint; the layouts of every unit with it
  are its check (Layout and gate-level runs).
- The top-level tests change ``TMVP_EN``, ``DBK_EN``, ``SAO_EN``,
  ``AMP_EN`` and ``QG_DEPTH`` between pictures. A change of ``PIC_SIZE``,
  ``FORMAT`` or ``CONF_WIN`` between pictures needs per-picture source
  geometry in the testbench and a decode check across a size change, and was
  not run at the top level. alr_ctl's unit testbench checks that a
  ``CONF_WIN`` change, and a size that clamps to the current one, give the
  IDR decision of the Interface specification.
- The ring restart was run at the top level with an empty ring and a new
  ``RING_SIZE`` only. A new ``RING_LO`` or ``RING_HI``, a restart with bytes
  left in the ring, and a ``RING_RDPTR`` write at the edge at which a
  restarting picture starts were not (the last is a directed case of
  alr_ctl's unit testbench). ``RING_WRPTR`` reads 0 in the cycle after that
  edge, which no testbench reads. The ring writer is idle at every picture
  start by the drain rule of the Picture sequence, which an assertion
  checks rather than the writer enforcing it.
- S2's cycle checks and its ``md_cycles`` log line leave out the cycles in
  which the end of a CTU waits only for the write port (Mode decision), so
  ``s2_reported`` gives less than the S2 time when writes stall.
- alr_lf's horizontal edge counters now return to zero with the clear. A
  soft reset inside the horizontal edge phase would have started the next
  CTU's count from the cut values. This was found by reading the RTL, and no
  test reproduces the old fault.
- alr_fetch's unit testbench fails at seed 8 ("client 1: 0 responses for 1
  writes", about 35,000 cycles after its soft reset) on the RTL before and
  after the blank beat of the clear cycle, while the suite's seed passes.
  The cause was not found.
- The memory model's soft-reset check takes the reset's edge from the
  register port and relies on every NAL unit that the reset cuts being
  closed with a final beat. In soft_reset_wready_rec_64x64, 6 of the 24
  resets found no reconstruction burst still open at the reset's edge.
- Most unit testbenches time out only their waits for results and have no
  overall cycle watchdog (those of alr_cabac, alr_ctl, alr_lf, alr_fme and
  the frame-bit guard have one). A mutant that hangs a handshake outside
  those waits runs on to the wall-clock limit, which is no kill, as M35
  did in alr_fme's unit test before its watchdog was added (Verification,
  Mutants).
- In one run of read_decerr_ref_y_64x64 the ``ERROR`` interrupt was set
  while ``ERR_STATUS`` read 0. It fits the order of the write-one-to-clear
  accesses of that test, but it was not followed up.
- alr_tq, alr_tq_inv and alr_fme_issue check their command and data
  channels with the soft reset in ``disable iff`` (through the reset
  argument of ``ALR_ASSERT_HANDSHAKE``). By the reasoning behind random_348
  (Random seeds), an event simulator checks the edge after the clear pulse
  there too and fails if a command was waiting at the pulse. No run has
  shown it, and these units were not changed. Passing the clear as the
  macro's own argument would follow the Internal interfaces document.
- A CU started under the tail of the CU before and running intra
  candidates (an inter-allowed CU at level 0 or 1) starts them six cycles
  after that CU retires, because the tail holds the store for five more
  cycles, until the frame-bit guard's rooms have settled. Without the
  overlap they would have started two cycles sooner, so such a CU counts up
  to three cycles more against its charge than before, while the CU before
  it counts fewer. Only the decision needs the settled rooms, so the
  candidates could start at the retire. The margins of these CUs are about 100 cycles
  in ``make test-top-s2_inter_8x8_64x64``, and the change was not made.
- ``make test-unit-md`` gives 2,296 cycles for its worst I CTU against the
  2,283 recorded in the Mode decision document (Cycle budget) on an earlier
  state of the design. Nothing overlaps in I pictures, and the top-level I
  CTUs take 2,437 cycles with and without the overlap, but the unit test
  was not run on the design without the overlap to find the cause.
- ``bin_amp`` of alr_cabac_bin waits for ``part_mode`` bin index 3 in its own
  step. ``make test-top-s2_amp_128x64`` codes 14 AMP CUs (2N×nU, nL×2N and
  nR×2N at 16×16, 2N×nU and nR×2N at 32×32) and does not hit it. The Entropy
  coding document carries the AMP position bin, the only bin with index 3,
  in the command of the third bin, so the point cannot be hit and is now
  excluded from the cover point figure with that reason (Verification,
  Coverage). This is by reasoning from the documents and the coverage data
  only. The point itself was left in the RTL.
- At cycle guard level 6 an inter-allowed CU is coded inter with its
  searched vectors whenever they are in the window, even when the skip check
  of step 1 found a usable merge candidate, which the CU then never compares
  with them. Since levels 4 to 6 take a merge candidate within three quarter
  samples of the integer vector, such a CU codes a neighbour's refined
  vector where one is near, but it does not compare costs.
- The bin guard drops the luma residual of the last CUs of busy IDR CTUs,
  which leaves those areas of the reference picture far from the source.
  In pan_hevc_quarter_128x64 the bottom right 16×16 of CTU 0 of the IDR
  picture has no luma residual, and the true vector of a PU below it lost
  on SATD to a vector that reads no row of that area.

- By the rules of the Frame-bit guard section of the Rate control document,
  with a regular bin at 6 bits, the forced form of a P CTU inside the
  picture is bounded at 53 + 24 + 1 = 78 bits with SAO on, and a CTU of the
  last row of a 1080-line picture (24 lines) at 318 + 24 + 1 = 343. At
  4 Mbit/s for 1920×1080 at 60 frames/s, ``C`` is 32 bits per CTU, well
  under either. Summed over the 2,040 CTUs of a P picture, with the row
  ends and the slice segment headers, the forced forms come to 177,738 bits
  (128,778 with SAO off) against a cap of 83,333, so ``bit_allow`` is 0
  from CTU 0 on and every CTU of every P picture after the first is forced
  whole. Those pictures are all skip or DC intra. The reserve fits under
  the cap of 1.25 ``F`` only from ``F`` = 142,191 on, that is about
  8.5 Mbit/s at 1080p60 with SAO on (6.2 Mbit/s with SAO off). Counting
  every CTU at 78 bits, as if the last row were full, would put the floor
  near 7.6 Mbit/s, but the last row's edge split adds about 16,000 bits.
  These figures were computed from the document's rules and agree with the
  model's forced-form terms (``guard_forced_ctu``), and no 1080p run was
  made. The model shows the same forcing in every P picture of the CBR
  tests at the 4 Mbit/s per-CTU rate (rc_cbr_mosaic_cut_4m: 16 of 16 CTUs
  in each of pictures 1 to 5), and the RTL's streams and traces equal the
  model's in those tests (``make test-rate``).
- Under the frame-bit guard as specified before it became a bound,
  ``make test-top-rc_cbr_error_idr_4m`` coded picture 2, an IDR picture
  forced by a read error in picture 1, in 2,432 bits against a cap of 660
  (376% of 1.25 times the budget, the buffer at 361% of a frame), with the
  RTL's stream and trace equal to the model's. The guard then held
  intra-only CUs to estimates, not bounds.
- The line and branch coverage of alr_fme in the Verification document was
  measured before each reference area was read once. The new walker, area
  loader and band registers were run by ``make test-unit-fme`` and the
  top-level tests main_nv12_64x64, pan_quarter_128x64, pan_whole_128x64,
  s2_amp_128x64, s2_inter_8x8_64x64, s2_intra_nxn_64x64, tmvp_halves_96x64
  and random_14, but their coverage was not measured, and the other
  top-level tests were not run on them.

- Verilator writes an element select of a packed array whose index lies past
  the end of the array outside the variable, over whatever variable follows
  it in its C++ model, where the language ignores such a write. alr_mrg's
  merge list was written this way before its first request, with a count
  that starts at a random value, and that overwrote the testbench's copy of
  the SAO record in nine top-level tests until the index was range checked.
  The RTL has since been searched for such writes (Verification, Array
  indexes). The search matched text line by line, so a write whose left side
  does not start its line, other than after a case label, was not seen. The
  wrong token positions that the trace once read in the first picture may
  have had the same cause in another build, which was not checked.
- Verilator was seen to zero-extend a size cast of a signed element select of
  a signed packed array inside a packed struct, where the event simulator
  sign-extends. alr_lf and the testbenches extend SAO offsets by hand. No
  lint rule catches the case elsewhere.
- Synthesis still warns that reads in alr_md_cguard, alr_md_pu,
  alr_md_store and alr_md_sres can pass the end of their arrays. Their
  indexes are in range by construction, and assertions cover all but the
  store's, which a compare beside it bounds (Verification, Array indexes),
  but the netlist gives any value past the end and an equivalence proof
  against it may fail there. The same warning on reads in alr_intra_pred,
  alr_mrg, alr_lf_sao_stat, alr_lf_sao_decide, alr_lf_sao_apply and the
  flop RAM was not analysed.
- The four-entry buffer for intra beats at alr_md's store port relies on the
  sequencer not overlapping FME and intra work. An assertion checks it.
- At cycle guard level 6 the choice is made without costs, and the sequencer
  still passes one cycle through its cost states so that the frame-bit guard
  has registered the rate of the choice before the decision reads it.
- The SAO statistics of a CTU leave out its last five luma columns and rows
  (three chroma), except at the right and bottom picture edges, because
  those samples are not final while the CTU is in S3.
- alr_cabac's arithmetic coder drops the low update of up to two commands
  that follow the terminating bin. The binarizer always sends the segment
  start next, and an assertion checks this order in simulation.
- The bound counts the bits that alr_cabac reports, which leave out
  emulation prevention bytes, while the rate target measures stream bytes.
  In the worst case emulation prevention adds one byte for every two, so
  the bound does not cover the stream in theory. The parameter sets of
  every IDR picture hold such bytes, because ``profile_tier_level`` has 44
  reserved zero bits.
- The luma residual of an inter-allowed CU is counted twice by the frame-bit
  guard, once in the rate of the decision and once in its TU bound, because
  the decision's rate is not split into syntax and ``R_coef``.
- The frame-bit guard's TU bound is counted from ``num_nz`` and
  ``abs_sum`` alone (Rate control, Frame-bit guard), so it is as loose as
  the bin guard's charge was before it was counted from the levels, and it
  can force residual out of a capped picture that would have fitted.
- At 4 Mbit/s the mosaic and the noise need more than the cap even at QP
  51, so after those cuts nearly every CU stays forced to skip and the
  pictures keep the content of the scene before the cut.
- The first picture after a reset is left free of the allowance by rule, so
  its size is not bounded.
- Scene cuts are detected only from a change of luma activity against the
  co-located CTU of the previous picture, so a cut between scenes of similar
  texture is missed. The AQ offsets use fixed activity thresholds.
- Intra refresh holds only when ``GOP.REFRESH_WIDTH`` changes together with
  an IDR picture (Search window, Intra refresh), and nothing in the hardware
  checks the rule. No assertion compares the vectors that alr_md codes in a
  refreshed CTU with the refresh limit.
- In CTU column ``refresh_col − 1`` the margin and the interpolation columns
  leave only vectors of −12 samples or less across, and alr_ime leaves out
  whole columns of points, even for PUs that could reach further.
- In a band-edge CTU, the rough search's split uses the SAD of the first kept
  candidate of a corner PU, which is only a lower bound of the allowed
  modes' SADs.
- Only refresh_tmvp_nv12_192x64 exercises the blocked temporal entries. The
  refresh recovery check decodes from one refresh start and against a
  decoder that made up the missing reference picture.
- ``wide_noise_1024x64`` once failed under the event simulator with unknown
  values in alr_fme's prediction from the first P picture on. alr_fme reads
  ring B in whole segments, so a segment at the window's bottom edge also
  covers luma window row 72 or chroma row 36. Since the rings became circular
  in rows, those map to the spare rows of the circle (luma ring rows 72 to
  95 and chroma rows 36 to 47 of a window that starts at ring row 0), which
  no write fills until a window moves down. The IDR picture fetches no
  window and every window of the first P picture before the first move
  starts at ring row 0, so the first such read came at cycle 171,983, in CTU
  (2, 0) of picture 1 (window at (28, −20)), a chroma segment of rows 33 to
  36. alr_fme's vertical filter multiplies chroma row 36 only by zero taps
  and leaves the last luma row unused, and four-state arithmetic carried the
  unknown values through the zero taps into kept outputs. A probe run of the
  test's first two pictures under the event simulator, with the zero taps
  skipped in alr_fme's filter and every ring entry tagged with the window
  row it holds, had no unknown value and equalled the model and ffmpeg's
  decode. The reads it found of entries without the requested sample all
  lay outside the window, the first ones in unfilled rows below it, and none
  was inside the window in either ring. So no such sample reached a decision
  or the reconstruction.
  The ring now reads rows and column groups outside the window as zero
  without enabling their RAMs (Search window, Samples and padding), and
  ``read_current_window`` checks every RAM read of both rings in simulation,
  except reads of windows that never got a write (those of IDR pictures,
  whose reads are undefined). The check is not part of the ring proofs. ``make
  test-top-wide_noise_1024x64`` now passes under both simulators, with the
  event simulator's stream, trace and reconstruction equal to Verilator's.
- The ring proofs assume the allocation rule of the Search window document
  (a new run is shorter than the free slots, so one slot always stays free).
  That alr_fetch_seq keeps this rule is checked by the ring's ``alloc_fits``
  assertion in simulation only, not by a proof.
- The ring proofs use 6 slots in 2 slot banks and windows of up to 2 slots.
  They prove that writes land in the newest window's slots and rows, that
  only windows of its chain share its slots, and that those lie within the
  spare rows of the circle. That a shared ring row then holds the same
  picture row is argued in the Formal proofs document, because the version
  that compared picture rows at every write did not finish. Under a load
  average of about 55, evict_b took 201 and 205 of its 300 seconds in two
  runs. After the reads outside the window were masked, the four ring proofs
  passed again (``make formal-ring-evict_b`` and the others, one at a time),
  and evict_b took 292 seconds at a load average of about 40, close to the
  limit.
  Other engines (smtbmc with yices or boolector, bitwuzla with other
  options, abc pdr) were tried only on the earlier, larger proofs, and none
  was seen to be faster there.
- The unit testbenches of alr_md, alr_cabac, alr_lf and alr_rc use reference
  models written by the designer of the same unit. The top-level comparison
  against the independent C model covers them as far as the top-level tests
  pass.
- A stream-ring write error is tested only with the stream port on as well
  (random_69), so the stream software would read from the ring alone is not
  decoded by itself.
- The vector checks (``model_vectors``, ``rtl_vectors``) hold every coded
  vector to the picture padding, the bound of all windows, because the trace
  does not carry each CTU's window origin. A vector outside its own CTU's
  window but inside the padding passes them and is caught only where the
  model's trace differs. Their refresh limit check is exact. A probe that
  moved one refreshed PU of ``refresh_pan_p010_200x96``'s model trace right
  by one sample, and one that moved a PU of ``pan_96x64`` 200 samples up,
  both failed the check.
- ``bins_noise_p010_64x64`` reached a carried run of 17 outstanding bits
  against the 16 that ``carry_run`` requires, until the raised cycle guard
  charges changed its decisions and shortened the run to 11 (see Failing
  tests). Most noise seeds give 11 to 15 bits, so a seed chosen for its run
  breaks with the next change in the decisions.
- ``refresh_motion`` counts CUs whose true pan vector would cross the
  refresh limit, which shows that the content asks for motion from the
  unrefreshed area. It does not show which vector the encoder chose for
  them, which ``rtl_vectors`` and the comparison with the model cover.
- The testbench follows every reset with a register read at once, a
  reset-value read after ``rst_ni`` and a ``CTRL`` read after the soft
  reset, but its next doorbell comes only after ``STATUS`` shows the
  pipeline clear and the camera has opened the next source frame. A
  doorbell in the first cycle after either reset, which the Interface
  specification has held by the handshake after ``rst_ni`` and pending
  while ``CLEARING`` after the soft reset, is therefore not tested. The
  test file format has no key for it.
- The Simultaneous requests table of the Interface specification does not
  say what happens when the soft reset takes effect at the edge at which a
  picture drains, and the testbench fails a run that sees ``FRAME_DONE``
  after a soft reset. No test aims at that edge.
- The ``rate`` check takes each picture's size from the bytes on the stream
  port. With the ring as the only output it sees none, so only the buffer
  half of the check is made (random seed 212).
- The random draw reaches conditions outside those the targets assume:
  budgets of a few hundred bits, below the parameter sets of an IDR
  picture, row pulses faster than a row of CTUs is coded, the ring as the
  only output with row pacing, and random gaps of up to 8 cycles between
  read beats, which give about 0.5 beats per cycle against the 0.6 of the
  Search window document. The checks still apply there, so about a quarter
  of the drawn seeds from 155 on fail for the checks' own reasons (Random
  seeds). A design failure in such a seed shows only as one more failed
  check, as in random seeds 211 and 219, which fail both ``rate`` and
  ``trace``.
