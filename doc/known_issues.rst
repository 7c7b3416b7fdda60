Known issues
============

This is the one list of failing tests, missed targets, features not yet built
and weaknesses found by probes or by reasoning. Each line gives the reason.
Tests named here stay in the suite and are listed in ``dv/known_failures.txt``
so that the run reports them without failing. The results below come from one
``make ci`` run in a fresh clone of the design as it stands.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - top-main_nv12_64x64, top-main10_p010_64x64,
       top-bins_noise_p010_64x64, top-ring_wrap
     - Stream and trace differ from the model, because the model does not
       yet apply the Bin guard rule of the Mode decision document for paired
       commands and per-picture CU charges, so it drops residual that the
       RTL keeps. The model version that applies the rule gives the RTL's
       stream, trace and reconstruction byte for byte in all four, and
       ffmpeg's decode equals the reconstruction (``make test-top-NAME``). With the
       previous guard rule the same RTL matched the model in all four, so
       pairing leaves the stream unchanged. bins_noise_p010_64x64 and
       ring_wrap also miss MAX_SLOT (3,788 and 3,401) for the S2 cause
       below. The other top-level tests were not run after the guard change,
       and each one in which the previous rule dropped residual will differ
       from the model in the same way until the model takes the rule.
   * - top-bins_noise_p010_64x64, top-s2_inter_8x8_64x64,
       top-s2_intra_nxn_64x64, top-s2_amp_128x64
     - MAX_SLOT 3,788, 3,732, 3,222 and 3,224 against 3,200. S2 takes up to
       3,787 cycles, because the charges of the S2 cycle guard (Mode decision
       document, Cycle guard) are not upper bounds of what the engines take.
       An I CTU of sixteen N×N CUs is charged 2,680 and takes 3,221, since
       the speculative 4×4 intra loop that the charge assumes is not built,
       and a P CTU of 8×8 two-PU CUs takes 3,731. Stream, trace and decode
       equal the model in the last three.
   * - top-ring_wrap, top-read_error, top-edge_72x40, top-sao_p010_40x1080,
       top-random_6, top-random_19, top-random_69
     - MAX_SLOT between 3,222 and 3,401 against 3,200, for the same S2 cause.
       These tests closed every slot within 3,200 before fractional
       refinement and the longer alr_tq paths. Stream, trace and decode
       equaled the model before the bin guard change (ring_wrap: see above).
   * - top-bins_noise_p010_64x64, top-edge_72x40, top-hard_reset,
       top-latency_64x256, top-main10_p010_64x64, top-main_nv12_64x64,
       top-random_6, top-random_19, top-random_69, top-read_error,
       top-ring_wrap, top-s2_amp_128x64, top-s2_inter_8x8_64x64,
       top-s2_intra_nxn_64x64, top-sao_no_dbk_64x64, top-sao_nv12_40x1080,
       top-sao_p010_40x1080, top-soft_reset, top-soft_reset_stream,
       top-tall_32x1088_p010
     - Stream and trace differ from the C model from the first CU whose
       cycle guard level or decision changed, because the model does not yet
       follow the seven-level cycle guard of the Mode decision document
       (Cycle guard). Against a model changed to that section (a change not
       in the repository), each of these tests passes with MAX_SLOT at most
       2,582 (``make test-top``), including the eleven that missed 3,200
       before.
       top-random_6, top-aq_p010_64x64, top-roi_read_error
     - MAX_SLOT between 3,222 and 3,748 against 3,200, for the same S2 cause.
       The first four closed every slot within 3,200 before fractional
       refinement and the longer alr_tq paths. Stream, trace and decode
       equal the model.
   * - top-aq_nv12_64x64, top-unaligned_64x64
     - The SAO record issue of dbk_no_sao_64x64 below. Stream and decode
       equal the model, and in unaligned_64x64 every base and stride
       register reads back with bits 3:0 clear.
   * - top-roi_nv12_96x64, top-roi_p010_96x64
     - The model does not read ROI maps yet (``roi_file``), so it stops and
       the stream and trace cannot be compared. Both also reach MAX_SLOT
       3,753 and 3,714 (S2), and the RTL stream decodes to its
       reconstruction.
   * - top-random_33, top-random_38
     - The model does not read ``reset_frames`` yet, which these drawn tests
       pass it because they combine CBR or capped VBR with a reset, so it
       stops. random_38 also reaches MAX_SLOT 3,222.
   * - top-pan_whole_128x64, top-pan_quarter_128x64
     - Motion target missed: 61.2% and 58.6% of the inter PUs carry the true
       vector against 95% (``make test-top``), down from 84.6%
       and 80.0%. A model with the seven-level cycle guard gives the same
       vectors. The guard now drops N×N or candidates 2 and 3 on 40 of the
       128 CUs of the I picture, and in P pictures a CU at level 5 keeps its
       unrefined IME vector while one at level 6 takes its searched vector
       without comparing it with skip or merge. How much of the drop each of
       these causes was not measured.
   * - top-rc_cbr_pan_10m, top-rc_cbr_noise_cut_4m,
       top-rc_cbr_mosaic_cut_4m, top-rc_cbr_mosaic_cut_10m
     - Rate target missed (``make test-top``): the largest picture after the
       first reaches 118%, 2,165%, 876% and 370% of 1.25 times its budget,
       because alr_md does not yet act on the frame-bit allowance, and the
       frame step of at most six QP per picture cannot follow a cut. The
       noise and mosaic tests also differ from the C model until it follows
       the seven-level cycle guard, and equal a model that does.
       top-rc_cbr_mosaic_cut_4m, top-rc_cbr_mosaic_cut_10m,
       top-rc_vbr_mosaic_cut_4m
     - The rate target is met (``make test-rate``: the largest picture after
       the first is 86%, 74%, 84% and 88% of 1.25 times its budget, the
       fullest buffer 8%, 0%, 5% and 14% of it, and the VBR test's largest
       picture 85% of its peak). Stream and trace differ from the model from
       the first CU that the frame-bit guard changes, because the model does
       not apply the guard's rules yet (Rate control document, Frame-bit
       guard and the forced frame step). The RTL's decode equals its
       reconstruction, and every slot closes within 3,200 cycles.
   * - top-dbk_no_sao_64x64, top-bottom_64x80, top-pan_96x64
     - The testbench trace prints wrong CTU positions for the CTUs of the
       first picture (for example x 56 where the model has 0), while every
       CU line, the stream and the decode equal the model. The position is
       taken from the S4 token through a hierarchical reference. The cause is
       not found.
   * - top-refresh_pan_nv12_256x64, top-refresh_pan_p010_200x96,
       top-refresh_tmvp_nv12_192x64, top-refresh_clip_nv12_200x64
     - Stream and trace differ from the C model of this tree, which does not
       apply column intra refresh yet. A model built from the refresh rules
       alone gives the same stream byte for byte for all four, and the same
       trace apart from the first ``ctu`` line of refresh_pan_nv12_256x64
       (the position print of the three tests above). Decoding and the
       refresh recovery check pass. refresh_pan_p010_200x96 also reaches
       MAX_SLOT 3,303, because its band CTUs are intra-only (S2 bound).
   * - mutant-M13, M16, M23, M30
     - Survive their catching tests. M13 (QP prediction) cannot show at fixed
       QP with an all-zero ROI map, so it needs an AQ or ROI top-level test.
   * - mutant-M31, M32, M33, M34
     - Drawn this round in place of M01, M03, M25 and M29, whose lines are
       gone. They survive the unit tests of alr_mrg (through alr_md's
       testbench), alr_lf, alr_rc and alr_md. No catching test yet.
     - The SAO record in ``sao_param`` that alr_cabac reads keeps random
       start values in some fields under Verilator, in every CTU of the run
       (for example Cb band 7 with offsets 30, 26, 25 and 9 where the stream
       codes band 19 with −2, 0, −4 and −4, and nonzero fields with SAO
       off), against the SAO record table of the Loop filter page. The
       stream, the decode and every CU line equal the model. The same binary
       with every flop started at 0 gives a trace equal to the model, and so
       does the simulator on bottom_64x80. The wrong CTU positions that these
       tests showed before came from the S4 token, which the testbench no
       longer reads.
   * - mutant-M16
     - Survives main_nv12_64x64, random_6 (248×24) and bottom_96x48 (16-line
       last CTU row) with every check as on the unchanged design, although
       its line would move a motion-field write address by two rows wherever
       it acts. Yosys elaborates original and mutant alr_md_mvw to different
       netlists, and a 4-step induction with Yosys left 382 of the 535
       equivalence points unproven (the request address among them), so it
       is neither caught nor shown equivalent.
   * - mutant-M18
     - Survives bottom_96x48, which was written for it (a last CTU row of 16
       lines, flat bars and IDR every other picture), with every check as
       on the unchanged design. bottom_64x80 fails on the unchanged design.
   * - mutant-M23
     - Survives main_nv12_64x64 and random_14 (static bars, DECERR on
       motion-field writes) with every check as on the unchanged design.
   * - mutant-M30
     - Survives main_nv12_64x64 under Verilator and under the event
       simulator, whose X values would show an out-of-range read. Yosys
       elaborates original and mutant alr_fme_satd to different netlists, and
       its equivalence proof did not finish in 15 minutes.
   * - mutant-M32
     - Survives main_nv12_64x64 and sao_no_dbk_64x64 (deblocking off) with
       every check as on the unchanged design.
   * - mutant-M33
     - Survives aq_p010_64x64 and aq_nv12_64x64 (AQ on 16×16 and 8×8 groups)
       with every check as on the unchanged design.
   * - mutant-M06, M20
     - Equivalent to the design: the widened select is cut back to the same
       bits on assignment, and Yosys elaborates the original and the mutant
       (alr_fme_filter, and alr_tq_stage for its four parameter sets) to
       identical netlists. eqy with SymbiYosys (depth 10 per partition) on
       M20's alr_tq_stage at its default parameters proved 757 of its 7,245
       partitions equal, found none different, and was stopped at its
       15-minute limit, so it gave no verdict. An earlier run of the
       equivalence checker did not finish either, and it was not run again.
   * - mutant-M27
     - Waived: the line is in a simulation-only byte checker of the NAL
       packer, so the mutant leaves the design unchanged.

Features not built yet
----------------------

- The speculative 4×4 intra loop (three candidates through alr_tq's short
  path back to back) and the overlap of the next CU's skip check with the
  current CU's final pass. Without them a 4×4 PU takes its candidates and the
  winner's transform one after the other (Loop4 of 48 cycles), so the cycle
  guard codes the last seven CUs of an I CTU of sixteen N×N CUs 2N×2N, and
  most 8×8 CUs of a dense P CTU run at level 6 with no refinement, intra
  check or merge residual.
- alr_md's side of the frame-bit guard. alr_rc gives every CTU its allowance
  (``bit_allow``, Rate control document), but neither alr_md nor the model
  acts on it, so the 1.25 times cap of CBR and the peak of capped VBR are not
  guaranteed.
  current CU's final pass. Without them I CTUs take more than their cycle
  guard charge, so S2 passes 2,850 cycles.
- The frame-bit guard in the C model. alr_md and alr_rc follow the Rate
  control document, but the model computes ``bit_allow`` without acting on
  it, so every test in which the guard acts differs from the model.
  (``bit_allow``, Rate control document), but alr_md does not act on it, so
  the 1.25 times cap of CBR and the peak of capped VBR are not guaranteed.
- Column intra refresh. alr_fetch never sets the refresh limit, so
  refresh-band CTUs, the vector limit and the rule against temporal
  candidates from unrefreshed motion are not in effect.
- alr_fme costs the nine points of a refinement step one after another, each
  with its own ring B reads and filter pass (180 cycles for a 32×32 PU, 36
  for 8×8, ``make test-unit-fme``). Reading the reference once and filtering
  it into the half- or quarter-sample grid is not built.
- In P pictures, intra is evaluated as 2N×2N only.

Targets and budgets
-------------------

- S2 misses its 2,850-cycle budget and, through it, the 3,200-cycle slot on
  the tests above. ``make test-unit-md`` measures 3,204 cycles for an I CTU
  of sixteen N×N CUs against a charge of 2,680, and the top-level tests up to
  3,770. P CTUs of the md unit test stay within their charge (2,802 against
  2,848), but the top-level test s2_inter_8x8_64x64 does not.
- S4 stays within its 2,850-cycle budget in every run measured: at most
  1,734 cycles in ``make test-top-bins_noise_p010_64x64`` (noise at QP −12
  with the guard acting) and at most 2,628 in ``make test-unit-cabac``
  (Verilator, every CTU, some with slowed outputs; 1,978 in the simulator).
  These are measurements, and the budget is held by the bin guard only while
  both outputs keep up.
- The S4 bin guard charges 93 cycles per CU in P pictures, 38 in I
  pictures, and a per-block bound on commands and idle cycles (Mode decision
  document, Bin guard). It is still far from tight. Noise CTUs thinned by it
  took at most 1,653 of 2,850 cycles (``make test-unit-cabac``, Verilator),
  and it drops residual on ordinary content: on testsrc2 64×64 at QP 32 (one
  I picture, the model's i64_nv12 self-check case) the model with the new
  rule keeps 77 of the 102 luma TUs that carry levels without the guard (35
  under the previous rule). Most of the charge is the 16
  significance flags and two idle cycles charged for every sub-block that
  may be coded, because the guard sees only ``num_nz`` and ``abs_sum``, and
  the per-CU charge of P pictures, because the guard does not know the kind
  of the CUs. The idle table of the Entropy coding document was not
  tightened after pairing. The 2,850-cycle budget holds only while both
  outputs keep up.
- S2 stays within its cycle guard charge, and so within 2,850 cycles, on
  every CTU of ``make test-top`` (MAX_SLOT at most 2,582, in
  main10_p010_64x64) and ``make test-unit-md`` (2,286). The charges are the
  largest cycles measured per CU kind with margin, not a derivation, and
  ``seq_cycles_within_charge`` checks each CTU in simulation. The long
  tests were not run.
- The S4 bin guard charges 97 cycles per CU and a per-block bound on
  commands and idle cycles (Mode decision document, Bin guard). It is far
  from tight. Noise CTUs thinned by it took at most 1,091 of 2,850 cycles
  (``make test-unit-cabac``), and it drops residual on ordinary content: in
  the model's i64_nv12 self-check case (testsrc2, QP 32) 4 of 39 coded luma
  TUs lose their residual. The guard sees only that a CU starts, not its
  kind. The 2,850-cycle budget holds only while both outputs keep up.
- Synthesis of the whole design was not run on this state. Unit by unit at
  the slow corner (``make synth SYN_TOP=NAME``, synthesis's own layout
  estimate): alr_fme meets 2,500 ps by 17 ps (322,657 cells, 43,538
  registers), alr_fetch by 0 ps (100,862 cells, 64 macros), alr_intra_rough
  by 16 ps, alr_lf by 71 ps, alr_rc by 46 ps (19,992 cells, with the
  frame-bit allowance and frame step), alr_cabac by 18 ps, alr_md_guard by
  53 ps and alr_md_fguard by 6 ps (its TU verdict, with the 500 ps output
  delay of the constraints on it). The synthesis of alr_tq with its
  registered inputs did not finish, so the 137 ps miss on the path from
  alr_md's transform job register into alr_tq's 4×4 first stage is not
  re-measured.
  by 16 ps, alr_lf by 71 ps, alr_rc by 68 ps, alr_cabac by 18 ps and
  alr_md_guard by 53 ps. The synthesis of alr_tq with its registered inputs
  did not finish, so the 137 ps miss on the path from alr_md's transform job
  register into alr_tq's 4×4 first stage is not re-measured. With column
  intra refresh in, alr_mrg meets 2,500 ps by 18 ps, alr_intra_rough_decide
  by 371 ps, alr_fetch_pmv by 437 ps and alr_ime_best by 724 ps, each
  synthesized alone (``make synth SYN_TOP=NAME``); alr_fetch, alr_ime and alr_intra_rough as a whole were
  not synthesized again.
- The whole design meets 2,500 ps at the slow corner with only 10 ps to
  spare by synthesis's own layout estimate (``make synth``), which the
  layout can move by a few percent. The worst path runs from alr_md's
  sequencer state into alr_fme's issue decode register. The previous miss on
  the path from alr_md's transform job register into alr_tq's 4×4 first
  stage is gone now that alr_tq registers its inputs. The figures per unit
  are in the README. alr_tq alone (``make synth SYN_TOP=alr_tq``) now
  finishes in under three minutes, with 548,520 cells, 53,538 registers,
  128 macros and 41 ps to spare. Place and route (``make pnr``) is not written yet, so
  no corner has been timed after layout and hold is not checked.
- Full-size runs (``make test-long``) were made on the design before
  fractional refinement, SAO and rate control were merged.
  long_latency_1080p finished its first picture with a worst row latency of
  127,073 cycles against (60 + 8) × 3,200 = 217,600, the partial last row
  included, and a longest slot of 2,723. long_throughput_1080p (noise at QP
  4) closed its first picture in 6,183,619 cycles with a longest slot of
  3,143, and then reached 3,284 in its second picture, over 3,200. Neither
  ran to its end, and neither has been run on the current design.
  register into alr_tq's 4×4 first stage is not re-measured.
- ``make test-top-long_latency_1080p`` (1920×1080, rows paced as a 60
  frames/s camera, read latency up to 150 cycles, 20% output backpressure)
  ran on this design through its first picture: every one of the 34 rows
  left within (60 + 8) × 3,200 = 217,600 cycles of its row-ready pulse. The
  worst row was row 24 with 77,500 cycles, and the partial last row took
  53,068. The longest slot seen at the slot pulses was 2,790 cycles. The
  run was stopped in its second picture (a P picture) after rows 0 to 17,
  which took up to 137,905 cycles (row 0) with a longest slot of 2,900, so
  the test's own verdict and its ``MAX_SLOT`` read are not available.
- long_throughput_1080p (noise at QP 4, every row ready) was not run on this
  design. Its last figures come from the design before fractional
  refinement, SAO and rate control: a longest slot of 3,143 in its first
  picture and 3,284, over 3,200, in its second.
- ``make ci`` took 37 minutes on 8 cores in a fresh clone, against the
  half-hour aim, with ccache empty. Most of it was the Verilator build of the
  top-level testbench for each mutant caught at the top level, because
  Verilator's output groups made the mutant builds miss the compiler cache.
  The top-level build now has no output groups and smaller files, and
  ``make mutants MUTANT_IDS=M13`` took 1 minute 48 seconds with its clean
  run, where one top-level build takes 7 to 11 minutes. ``make ci`` has not
  been run again, so whether it now meets half an hour is not measured.
- alr_ime's unit testbench still checked alr_rc's fixed-QP record in that
  run, so it failed, and M24 had no verdict. The testbench now checks only
  the early lambdas, with the crossed QP window of the Rate control page, and
  M24 run alone against it is caught.

Area
----

- alr_lf keeps its working CTU in 22,440 flops (a 38×38 luma and two 20×20
  chroma arrays, grown for the SAO window). ``make synth SYN_TOP=alr_lf``
  gives 43,087 registers and 256,958 cells, against 24,354 and 104,751
  before SAO. The edge filters read and write a segment every cycle and the
  statistics and write-back read three whole rows, which single-port macros
  without write masks do not serve at that rate. The register-file macros do
  have a write mask, and eight row banks (row mod 8) of whole 38-sample rows
  would serve every access of the filters, the statistics, the write-back and
  the load with one access per bank, but not the move of the six right
  columns to the left at the start of a CTU, which touches every row. Such
  banks would also use 5 of the 32 entries of each macro, so they would save
  multiplexers rather than area, and every reader of the array would see its
  data one cycle later. This has not been built.
- alr_md_store holds the source and reconstruction copies in flops with wide
  gather multiplexers. alr_md is 1,717,099 of the 3,634,510 cells and
  102,468 of the 361,917 registers of the whole design (``make synth``).
- The rough intra search runs four engines and finishes in 573 cycles where
  S1 allows 2,300. One engine is estimated at about 2,105 cycles, which has
  not been measured.

Weaknesses found by probes or by reasoning
------------------------------------------

- Verilator was seen to zero-extend a size cast of a signed element select of
  a signed packed array inside a packed struct, where the event simulator
  sign-extends. alr_lf and the testbenches now extend SAO offsets by hand.
  Other units use the same idiom on plain packed arrays, where both
  simulators agree in every test run, but no lint rule catches the case.
- With some Verilator random start states, alr_rc's record was random for
  the first CTUs of a run. alr_rc now keeps its record in whole registers
  with a reset, and edge_72x40 and latency_64x256 decide as the model does,
  but the three trace-position failures above show that some value seen by
  the testbench in the first picture still depends on the start state.
- The cycle guard's charges come from measurement. A CU kind that no test
  measured with ``+md_cycles`` (for example 16×16 and 32×32 CUs at levels 1
  to 5) or a slower engine path could take more than its charge. The
  assertion checks whole CTUs only, so an overrun of one CU can hide behind
  the margin of others. The closest margins seen are 7 cycles (8×8 two-PU
  CUs at level 5) and 9 cycles (8×8 2N×2N at level 6).
- alr_md_seq is 1,340 lines, above the 600-line split.
- The cycle guard's charges are upper bounds only for P CTUs in the md unit
  test, and no assertion compares measured and charged cycles.
- alr_md_seq is 1,246 lines, above the 600-line split.
- The register-file macros (fakeregfile) take a write mask, which the
  wrapper ties to all ones. The PDK's Liberty does not say which level of a
  mask bit writes, and our simulation models take one as write. If the macro
  writes on zero, every write to alr_tq's transpose buffers would be lost.
  This must be checked against the macro's own documentation before layout.
- Synthesis warns that reads in alr_md_refine, alr_md_cguard, alr_md_cmd,
  alr_md_record, alr_md_seq, alr_md_store and alr_md_sres can pass the end
  of their arrays. Their indices are in range by construction but not
  provably.
- The four-entry buffer for intra beats at alr_md's store port relies on the
  sequencer not overlapping FME and intra work. An assertion checks it.
- The SAO statistics of a CTU leave out its last five luma columns and rows
  (three chroma), except at the right and bottom picture edges, because
  those samples are not final while the CTU is in S3.
- The bin guard's CTU reserve of 400 cycles covers SAO, split flags, the
  segment end, context initialization, headers and the tail. The share of
  headers and tail is measured (at most 181 cycles beyond the charges in
  ``make test-unit-cabac`` under Verilator, 138 in the simulator), not
  derived from the RTL.
- alr_cabac's coder takes out up to two bytes a cycle, but the NAL path
  after its four-entry event FIFO takes one. Commands that average more
  than eight bits each for a while, or a long FF run released at once,
  therefore fill the FIFO and stall the coder, and the bin guard does not
  count such stalls. Bits per command stayed far below eight in the tests
  (3,426 bits in 1,642 cycles for the densest CTU of
  ``make test-top-bins_noise_p010_64x64``), but no bound is derived.
- alr_cabac_bin and alr_cabac_resid are above the 600-line split.
- alr_cabac's arithmetic coder drops the low update of up to two commands
  that follow the terminating bin. The binarizer always sends the segment
  start next, and an assertion checks this order in simulation.
- The frame-bit guard keeps a picture within its cap only as far as its
  estimate holds, and the estimate is not a bound. It counts a TU as
  5 + 2·num_nz + abs_sum plus 8 bits for each sub-block that can hold a
  level. Without the sub-block term the model's self-check cases coded up to
  2.5 times the estimate in 32×32 luma TUs, and cbr_aq_p010 spent 113% of
  its cap in picture 4. The term covers the per-size averages of those
  cases, but single TUs and the syntax of inter CUs can still cost more.
  Those self-check cases have not been run with the term. A CTU whose CUs
  are all forced is estimated at 2 bits per CU, so one that S1 split into
  sixteen 8×8 CUs needs
  32 bits or more against the 8 bits that the allowance reserves for it, and
  the slice header of row 0 can take more than the 80 bits reserved for a
  row. SAO is turned off only in CTUs where the guard acted, so a CTU where
  it did not can still spend about 100 bits on SAO offsets. Coding a fully
  forced CTU as one 32×32 skip CU would make the CTU reserve hold, and is not
  built. The six rate tests stay within their caps by 12% or more.
- At 4 Mbit/s the mosaic and the noise need more than the cap even at QP 51,
  so after those cuts nearly every CU stays forced to skip
  (rc_cbr_mosaic_cut_4m forces 98 of 103, 107 of 115 and 79 of 82 CUs in
  pictures 3 to 5, at QP 50 and 51). The cap holds, but the pictures keep the
  content of the scene before the cut.
- The first picture after a reset is left free of the allowance by rule, so
  its size is not bounded (9,584 bits, 18 times F, in the 4 Mbit/s tests).
- alr_md_seq forms the rate of its RD choice for the frame-bit guard with a
  copy of the conditions of that choice, so the two must change together.
- Scene cuts are detected only from a change of luma activity against the
  co-located CTU of the previous picture, so a cut between scenes of similar
  texture is missed. The AQ offsets use fixed activity thresholds, not the
  picture's mean.
- Intra refresh holds only when ``GOP.REFRESH_WIDTH`` changes together with
  an IDR picture (Search window, Intra refresh). The band position register
  carries on from pictures coded with another width or without refresh, and
  nothing in the hardware checks the rule.
- In CTU column ``refresh_col − 1`` the 8-column margin and the four
  interpolation columns leave only vectors of −12 samples or less across, and
  alr_ime leaves out whole columns of points, even for PUs on the left of the
  CTU that could reach further. Such CTUs code more intra or poorer vectors.
- In a band-edge CTU, the rough search's split uses the SAD of the first kept
  candidate of a corner PU, or the SAD of its third candidate when none was
  kept, which is only a lower bound of the allowed modes' SADs.
- The refresh tests decode from one refresh start each, and
  refresh_recovery compares against a decoder that made up the missing
  reference picture, so lost slices inside a picture are not covered. A copy
  of the model with the blocked merge and AMVP entries switched off changes
  the stream of refresh_tmvp_nv12_192x64 alone among the refresh tests, and
  that stream fails the recovery check in frame 8. In the pans to the right
  the temporal vectors point past the limit, so the blocked entries are never
  chosen there.
- No assertion compares the vectors that alr_md codes in a refreshed CTU
  with the refresh limit. alr_fme's window check keeps them inside, and the
  refresh recovery check shows the result from the decoder's side only.
- The ring proof's environment and alr_fetch's allocation both leave one
  ring slot free, so the exact-fill case is neither allowed nor proved.
- The unit testbenches of alr_md, alr_cabac, alr_lf and alr_rc use reference
  models written by the designer of the same unit. The top-level comparison
  against the independent C model covers them as far as the top-level tests
  pass.
- The random top-level test keeps intra refresh off, because it is not on
  this branch, and draws ROI maps only as all zero, because the model does
  not read other maps yet.
- The testbench no longer reads the position fields of the S4 token. Before,
  it saw them wrong throughout the first picture under Verilator's random
  start state (for example x 56 where the picture starts at 0), while the
  stream was right. Whether the token itself depends on the start state is
  not checked by any test now.
- A stream-ring write error is tested only with the stream port on as well
  (random_69), so the stream that software would read from the ring alone is
  compared with the stream port and not decoded by itself.
- ``make formal`` was not run on this state. The ring allocation rule and
  the assertion macros changed since its last run.
- Line and branch coverage is not yet measured in CI.
