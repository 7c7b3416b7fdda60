Known issues
============

This is the one list of failing tests, missed targets, features not yet built
and weaknesses found by probes or by reasoning. Each line gives the reason.
Tests named here stay in the suite and are listed in ``dv/known_failures.txt``
so that the run reports them without failing. Test results come from one
``make ci`` run in a fresh clone of the design as it stands, unless a make
target is named.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - top-pan_quarter_128x64
     - Motion target missed: 25 of 34 inter PUs (73.5%) carry the true
       quarter-sample vector (5, −3) against 95%. The model gives the same
       vectors (see Targets and budgets).
   * - top-dbk_no_sao_64x64, top-bottom_64x80, top-pan_96x64,
       top-aq_nv12_64x64, top-unaligned_64x64, top-edge_72x40,
       top-latency_64x256, top-refresh_pan_nv12_256x64, top-random_38
     - The SAO record that the testbench reads at its observation point (the
       bank that the S4 token names) differs from the model in some fields of
       the first CTUs under Verilator's random start state, while the stream,
       the decode and every CU line equal the model. With every flop started
       at 0, and in the event simulator, the trace equals the model.
       edge_72x40 and latency_64x256 passed in an earlier run of the same
       design built differently, so which of these tests fail depends on the
       build. In unaligned_64x64 every base and stride register reads back
       with bits 3:0 clear. The cause is not found (see Weaknesses).
   * - top-random_33
     - Rate target missed in its drawn CBR configuration: picture 2, an IDR
       picture forced by the read error in picture 1, takes 192% of 1.25
       times its budget and the buffer reaches 134% of a frame. The model
       codes the same stream, so the frame-bit guard as specified lets it
       through. The cause is not analysed.
   * - mutant-M16
     - Survives main_nv12_64x64, random_6 (248×24) and bottom_96x48 (16-line
       last CTU row) with every check as on the unchanged design, although
       its line would move a motion-field write address by two rows wherever
       it acts. A 4-step induction with Yosys left the request address
       unproven, so it is neither caught nor shown equivalent.
   * - mutant-M23
     - Survives main_nv12_64x64 and random_14 (static bars, DECERR on
       motion-field writes) with every check as on the unchanged design.
   * - mutant-M30
     - Survives main_nv12_64x64 under Verilator and under the event
       simulator. Yosys elaborates original and mutant alr_fme_satd to
       different netlists, and its equivalence proof did not finish in 15
       minutes.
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
       identical netlists. eqy on M20's alr_tq_stage proved 757 of its 7,245
       partitions equal, found none different, and stopped at its 15-minute
       limit without a verdict.
   * - mutant-M27
     - Waived: the line is in a simulation-only byte checker of the NAL
       packer, so the mutant leaves the design unchanged.

Features not built yet
----------------------

- The speculative 4×4 intra loop (three candidates through alr_tq's short
  path back to back) and the overlap of the next CU's skip check with the
  current CU's final pass. Without them a 4×4 PU takes its candidates and the
  winner's transform one after the other (Loop4 of 48 cycles), so the cycle
  guard codes the last seven CUs of an I CTU of sixteen N×N CUs as 2N×2N
  (design review RR-3 is not met), and most 8×8 CUs of a dense P CTU run at
  level 6 with no refinement, intra check or merge residual.
- alr_fme costs the nine points of a refinement step one after another, each
  with its own ring B reads and filter pass (180 cycles for a 32×32 PU, 36
  for 8×8, ``make test-unit-fme``). Reading the reference once and filtering
  it into the half- or quarter-sample grid is not built.
- In P pictures, intra is evaluated as 2N×2N only.
- A CTU whose CUs are all forced by the frame-bit guard is coded with the
  split that S1 chose, not as one 32×32 skip CU.
- ``make pnr`` (place and route at both corners, equivalence of the routed
  netlist, the gate-level test) is not written, so no corner has been timed
  after layout and hold is not checked.
- Line and branch coverage and ``make formal`` are not part of ``make ci``
  yet, because not every unit is feature complete.

Targets and budgets
-------------------

- Motion target: pan_quarter_128x64 gives 25 of 34 inter PUs (73.5%) the
  true vector against 95%, as the model does. Six misses are quarter-step
  near-ties against the coded reference (a neighbouring quarter point wins by
  0.4% to 3.4% in SATD and then spreads as a merge candidate), one comes
  from residual that the bin guard dropped in the I picture, and two from
  CUs at cycle guard levels 5 and 6. pan_whole_128x64 gives 24 of 24.
- S0 takes up to 3,118 cycles against its budget of 2,400 in
  ``make test-top-refresh_pan_p010_200x96`` (``+fetch_cycles``, see the
  alr_fetch page), and that test's MAX_SLOT is 3,119 against 3,200. Its slow
  slots are whole window reloads in CTU rows 1 and 2, where the window moves
  vertically from one CTU to the next and no group is reused. The test's
  memory model leaves a gap of 0 to 6 cycles after 25% of the read beats, so
  the 1,717 beats of such a CTU alone take about 3,000 cycles. The 2,400-cycle
  budget holds only for a read channel without gaps (1,951 at most in
  ``make test-unit-fetch``). A window that moves by a few rows is fetched
  whole, because reuse keeps column groups only. With 4-entry write queues in
  ring B, alr_fme's reads had added up to 323 cycles to these slots and
  MAX_SLOT was 3,354. The queues now hold 16 entries, which adds 12 entries of
  93 bits to each of ring B's 8 slot banks (8,928 flops). The margin left in
  this test is 81 cycles, so a test with more read gaps or more whole reloads
  can still exceed 3,200. Synthesis of alr_fetch was not run again after
  this change, so the register figure of alr_fetch in the Architecture
  document predates it.
- S2 stays within its cycle guard charge on every CTU of the top-level
  tests and of ``make test-unit-md`` (2,286 against a charge of 2,832), and
  ``seq_cycles_within_charge`` checks each CTU in simulation. The charges are
  the largest cycles measured per CU kind at the top level with a margin,
  not a derivation from the RTL, and the closest margins seen are 7 cycles
  (8×8 two-PU CUs at level 5) and 9 cycles (8×8 2N×2N at level 6). CU kinds
  that no test measured with ``+md_cycles`` (16×16 and 32×32 CUs at levels 1
  to 5) or a slower engine path could take more than their charge, and the
  assertion checks whole CTUs, so an overrun of one CU can hide behind the
  margin of others.
- S4 stays within 2,850 cycles in every run measured (at most 1,734 in
  ``make test-top-bins_noise_p010_64x64``, 2,628 in ``make test-unit-cabac``
  under Verilator). The bin guard charges 93 cycles per CU in P pictures and
  38 in I pictures, and a per-block bound on commands and idle cycles. It is
  still far from tight: on testsrc2 64×64 at QP 32 the model keeps 77 of the
  102 luma TUs that carry levels. The idle table of the Entropy coding
  document was not tightened after the pairing of bypass bins. The budget
  holds only while both outputs keep up.
- The bin guard's CTU reserve of 400 cycles covers SAO, split flags, the
  segment end, context initialization, headers and the tail. The share of
  headers and tail is measured (at most 181 cycles beyond the charges in
  ``make test-unit-cabac``), not derived from the RTL.
- alr_cabac's coder takes out up to two bytes a cycle, but the NAL path
  after its four-entry event FIFO takes one. Commands that average more
  than eight bits each for a while would fill the FIFO and stall the coder,
  which the bin guard does not count. The densest CTU of
  ``make test-top-bins_noise_p010_64x64`` coded 3,426 bits in 1,642 cycles,
  but no bound is derived.
- The whole design meets 2,500 ps at the slow corner with 10 ps to spare by
  synthesis's own layout estimate (``make synth``), on the design before
  this round's alr_md, alr_cabac, alr_rc and refresh changes (README). The
  whole design was not synthesized again after they were merged. Synthesized
  alone, alr_intra_rough_decide meets by 371 ps, alr_fetch_pmv by 437 ps and
  alr_ime_best by 724 ps with refresh in.
- Registers: 361,917 in the whole design against the aim of fewer than half
  of the 458,000 before the area work (``make synth``). alr_md alone is
  1,717,099 of the 3,634,510 cells and 102,468 of the registers.
- Full-size runs. ``make test-top-long_latency_1080p`` (1920×1080, rows paced
  as a 60 frames/s camera, read latency up to 150 cycles, 20% output
  backpressure) ran on the design at the start of this round (before the
  seven-level cycle guard and the other changes above were merged) through
  its first picture. Every one of the 34 rows left within (60 + 8) × 3,200 =
  217,600 cycles of its row-ready pulse, the worst was row 24 with 77,500
  cycles, the partial last row took 53,068, and the longest slot seen was
  2,790. The run was stopped in its second picture after rows 0 to 17 (up
  to 137,905 cycles, longest slot 2,900), so the test's own verdict is not
  available. long_throughput_1080p was not run on this design. Its last
  figures, from the design before fractional refinement, SAO and rate
  control, are a longest slot of 3,143 in its first picture and 3,284, over
  3,200, in its second.
- ``make ci`` took 50 minutes 16 seconds on 8 cores in a fresh clone with an empty compiler cache, against the half-hour aim. The tests took about 35 minutes and the mutants about 16, of which alr_ime's unit testbench build for M24 took about 9. In that run edge_72x40, latency_64x256 and refresh_pan_nv12_256x64 failed on the SAO observation issue and were not yet listed, so the run failed. They had passed in an earlier run of the same design, and this list names them since.

Area
----

- alr_lf keeps its working CTU in 22,440 flops (a 38×38 luma and two 20×20
  chroma arrays). The edge filters read and write a segment every cycle and
  the statistics and write-back read three whole rows, which single-port
  macros without write masks do not serve at that rate. Eight register-file
  row banks would serve every access but the move of the six right columns
  to the left at the start of a CTU, would fill 5 of the 32 entries of each
  macro, and would delay every reader by a cycle, so they were not built.
- alr_md_store holds the source and reconstruction copies in flops with wide
  gather multiplexers.
- The rough intra search runs four engines and finishes in 573 cycles where
  S1 allows 2,300. Its engines are specialised by PU size, so fewer engines
  would need a size chosen at run time. This is not built.

Weaknesses found by probes or by reasoning
------------------------------------------

- The register-file macros (fakeregfile) take a write mask, which the
  wrapper ties to all ones. The PDK's Liberty does not say which level of a
  mask bit writes, and our simulation models take one as write. If the macro
  writes on zero, every write to alr_tq's transpose buffers would be lost.
  This must be checked against the macro's own documentation before layout
  (Architecture, RAM macros).
- Under Verilator's random start state, the SAO record and, before the
  testbench stopped reading them, the position fields of the S4 token seen
  through the testbench's observation points were wrong in the first
  picture, while the stream was right. Reading alr_ctl_sched and alr_lf
  shows every token and SAO register reset, and the event simulator and a
  zero start state give the model's trace, so the cause may lie in how the
  testbench's hierarchical references are scheduled. It is not found.
- Verilator was seen to zero-extend a size cast of a signed element select of
  a signed packed array inside a packed struct, where the event simulator
  sign-extends. alr_lf and the testbenches extend SAO offsets by hand. No
  lint rule catches the case elsewhere.
- alr_md_seq (1,379 lines), alr_cabac_resid and alr_cabac_bin are above the
  600-line split.
- Synthesis warns that reads in alr_md_refine, alr_md_cguard, alr_md_cmd,
  alr_md_record, alr_md_seq, alr_md_store and alr_md_sres can pass the end
  of their arrays. Their indices are in range by construction but not
  provably.
- The four-entry buffer for intra beats at alr_md's store port relies on the
  sequencer not overlapping FME and intra work. An assertion checks it.
- alr_md_seq forms the rate of its RD choice for the frame-bit guard with a
  copy of the conditions of that choice, so the two must change together.
  At cycle guard level 6 the choice is made without costs, and the sequencer
  passes one cycle through its cost states so that the guard sees the
  choice's rate.
- The SAO statistics of a CTU leave out its last five luma columns and rows
  (three chroma), except at the right and bottom picture edges, because
  those samples are not final while the CTU is in S3.
- alr_cabac's arithmetic coder drops the low update of up to two commands
  that follow the terminating bin. The binarizer always sends the segment
  start next, and an assertion checks this order in simulation.
- The frame-bit guard keeps a picture within its cap only as far as its
  estimate holds, and the estimate is not a bound. A CTU whose CUs are all
  forced is estimated at 2 bits per CU, so one split into sixteen 8×8 CUs
  needs 32 bits or more against the 8 that the allowance reserves for it,
  and the slice header of row 0 can take more than the 80 bits reserved for
  a row. SAO is turned off only in CTUs where the guard acted. The six rate
  tests stay within their caps by 12% or more.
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
- The ring proofs assume the allocation rule of the Search window document
  (a new run is shorter than the free slots, so one slot always stays free).
  That alr_fetch_seq keeps this rule is checked by the ring's ``alloc_fits``
  assertion in simulation only, not by a proof.
- On a machine loaded by other jobs the ring proofs took 325 seconds
  (formal-ring-evict_a) and 468 seconds (formal-ring-evict_b), above the
  300-second limit of ``make formal``, so they fail on time there unless
  ``FORMAL_TIME_LIMIT`` is raised.
- The unit testbenches of alr_md, alr_cabac, alr_lf and alr_rc use reference
  models written by the designer of the same unit. The top-level comparison
  against the independent C model covers them as far as the top-level tests
  pass.
- The random top-level draw keeps intra refresh off and draws ROI maps only
  as all zero.
- A stream-ring write error is tested only with the stream port on as well
  (random_69), so the stream software would read from the ring alone is not
  decoded by itself.
