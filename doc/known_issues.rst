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
   * - top-bins_noise_p010_64x64, top-s2_inter_8x8_64x64,
       top-s2_intra_nxn_64x64, top-s2_amp_128x64
     - MAX_SLOT 3,771, 3,732, 3,222 and 3,224 against 3,200. S2 takes up to
       3,770 cycles, because the charges of the S2 cycle guard (Mode decision
       document, Cycle guard) are not upper bounds of what the engines take.
       An I CTU of sixteen N×N CUs is charged 2,680 and takes 3,221, since
       the speculative 4×4 intra loop that the charge assumes is not built,
       and a P CTU of 8×8 two-PU CUs takes 3,731. Stream, trace and decode
       equal the model in all four.
   * - top-ring_wrap, top-read_error, top-edge_72x40, top-sao_p010_40x1080,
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
     - Motion target missed: 84.6% and 80.0% of the inter PUs carry the true
       vector against 95% (``make test-motion``). The model gives the same
       vectors. pan_whole_128x64 also reaches MAX_SLOT 3,285.
   * - top-rc_cbr_pan_10m, top-rc_cbr_noise_cut_4m,
       top-rc_cbr_mosaic_cut_4m, top-rc_cbr_mosaic_cut_10m
     - Rate target missed (``make test-rate``): the largest picture after the
       first reaches 118%, 2,165%, 850% and 350% of 1.25 times its budget,
       because alr_md does not yet act on the frame-bit allowance, and the
       frame step of at most six QP per picture cannot follow a cut. The two
       mosaic tests also reach MAX_SLOT 3,448 and 3,607. Stream, trace and
       decode equal the model.
   * - top-dbk_no_sao_64x64, top-bottom_64x80, top-pan_96x64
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

- alr_cabac codes one regular bin or up to four bypass bins per cycle, not
  one regular bin plus four bypass bins. Building it needs the binarizer to
  emit a regular bin and the first bypass group in one cycle, and a coder
  output path wider than one byte per cycle.
- The speculative 4×4 intra loop (three candidates through alr_tq's short
  path back to back) and the overlap of the next CU's skip check with the
  current CU's final pass. Without them I CTUs take more than their cycle
  guard charge, so S2 passes 2,850 cycles.
- alr_md's side of the frame-bit guard. alr_rc gives every CTU its allowance
  (``bit_allow``, Rate control document), but neither alr_md nor the model
  acts on it, so the 1.25 times cap of CBR and the peak of capped VBR are not
  guaranteed.
- Column intra refresh. alr_fetch never sets the refresh limit, so
  refresh-band CTUs, the vector limit and the rule against temporal
  candidates from unrefreshed motion are not in effect.
- alr_fme costs the nine points of a refinement step one after another, each
  with its own ring B reads and filter pass (180 cycles for a 32×32 PU, 36
  for 8×8, ``make test-unit-fme``). Reading the reference once and filtering
  it into the half- or quarter-sample grid is not built.
- In P pictures, intra is evaluated as 2N×2N only.
- A stream-ring write error has no ERR_STATUS bit of its own. alr_cabac's
  ``ring_err`` output is not used by alr_ctl, so the error shows only as
  AXI_WRITE.

Targets and budgets
-------------------

- S2 misses its 2,850-cycle budget and, through it, the 3,200-cycle slot on
  the tests above. ``make test-unit-md`` measures 3,204 cycles for an I CTU
  of sixteen N×N CUs against a charge of 2,680, and the top-level tests up to
  3,770. P CTUs of the md unit test stay within their charge (2,802 against
  2,848), but the top-level test s2_inter_8x8_64x64 does not.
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
  by 16 ps, alr_lf by 71 ps, alr_rc by 68 ps, alr_cabac by 18 ps and
  alr_md_guard by 53 ps. The synthesis of alr_tq with its registered inputs
  did not finish, so the 137 ps miss on the path from alr_md's transform job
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
  without write masks do not serve at that rate.
- alr_tq's transpose buffers are 256 single-port banks of 32 entries by 16
  bits behind the RAM wrapper. The wrapper builds arrays of up to 4,096 bits
  from flops, so they are still about 131,000 bits of flops.
- alr_md_store holds the source and reconstruction copies in flops with wide
  gather multiplexers.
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
- The cycle guard's charges are upper bounds only for P CTUs in the md unit
  test, and no assertion compares measured and charged cycles.
- alr_md_seq is 1,246 lines, above the 600-line split.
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
  headers and tail is measured (at most 138 cycles beyond the charges in
  ``make test-unit-cabac``), not derived from the RTL.
- alr_cabac's arithmetic coder drops the low update of up to two commands
  that follow the terminating bin. The binarizer always sends the segment
  start next, and an assertion checks this order in simulation.
- The allowance of alr_rc reserves 8 bits for each later CTU and 80 bits for
  each later row header. These are typical costs, not bounds.
- Scene cuts are detected only from a change of luma activity against the
  co-located CTU of the previous picture, so a cut between scenes of similar
  texture is missed. The AQ offsets use fixed activity thresholds, not the
  picture's mean.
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
