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
   * - top-random_33
     - Rate target missed in its drawn CBR configuration: picture 2, an IDR
       picture forced by the read error in picture 1, takes 192% of 1.25
       times its budget and the buffer reaches 134% of a frame. The model
       codes the same stream, so the frame-bit guard as specified lets it
       through. The cause is not analysed.
   * - top-random_6
     - The assertion ``fme_place_settled`` of alr_fme's command issue fires
       at cycle 92,577: the CTU place that alr_fme registered (window origin,
       CTU position, refresh limit) differs from the current S2 token and
       search result while a command is offered or running, which the
       Interpolation document's rule forbids. The rule and the assertion came
       with the registered window offsets of alr_fme, made to shorten the
       sequencer-to-alr_fme path. Stream, trace and decode equal the model
       and MAX_SLOT is 2,484, so no wrong decision was seen, but the cause is
       not analysed and a command decoded against another CTU's window would
       be wrong.
   * - top-roi_nv12_96x64
     - The assertion ``icand_choice_registered`` of alr_md's intra candidate
       block fires at cycle 98,385: the best candidate changes while the
       block holds done, and the kept prediction follows the choice a cycle
       late since the working store rework. Stream, trace and decode equal
       the model, so the copied prediction was the chosen one in this run,
       but the cause (a cost input that moves after done, perhaps the QP of
       the next quantization group with AQ and ROI on) is not analysed.
   * - mutant-M16
     - Survives main_nv12_64x64, random_6, bottom_96x48 and
       tmvp_halves_96x64 (two motion-field rows per CTU that differ, run
       under the event simulator) with every check as on the unchanged
       design, including the check that a picture writes only the buffers
       it selects. The equivalence checker finds the mutated alr_md_mvw different from the
       unchanged RTL at its ports, also with the request and beat payloads
       counted only while valid, a start only while idle and no clear or
       error response, so it is not equivalent. Its counterexample answers
       writes that were never issued, so the difference may be out of reach
       from the top level, but no property rules that out.
   * - mutant-M23
     - Survives main_nv12_64x64 and random_14, and under the event simulator
       s2_inter_8x8_64x64 (8×8 CUs, most at cycle guard level 6, where the
       merge residual is not run) and pan_quarter_128x64, with every check
       as on the unchanged design. Reading the sequencer shows that every CU
       start clears the flag before any state reads it, yet the mutated
       sequencer synthesizes to a netlist other than the unchanged one, and
       the equivalence checker gave no verdict within an hour. It is neither caught nor
       shown equivalent.
   * - mutant-M30, M33
     - Equivalent to the design. The equivalence checker proves the mutated alr_rc_activity
       (M33, the one parameter set in use) equal to the unchanged RTL from
       reset. For alr_fme_satd (M30) the proof ran out of its hour with 208
       points undecided, but the mutant and the unchanged module synthesize
       to byte-identical netlists for both parameter sets in use, and the
       reference of the mutant has no read past the end of an array.
   * - mutant-M06, M20
     - Equivalent to the design: the widened select is cut back to the same
       bits on assignment. The mutant and the unchanged module synthesize to
       byte-identical netlists (alr_fme_filter, and alr_tq_stage for each of
       its four parameter sets). A run of the equivalence checker on the mutated alr_fme_filter
       against its RTL was stopped after 8 minutes for lack of memory on the
       shared machine and was not run again.
   * - mutant-M27
     - Waived: the line is in a simulation-only byte checker of the NAL
       packer, so the mutant leaves the design unchanged.

Random seeds
------------

Seeds 102, 117, 121, 127, 137, 138, 144, 146, 150, 153 and 154, chosen
because they draw intra refresh, an ROI map or a reset, were run one by one
through the top-level runner under the event simulator, with the testbench
whose first register read follows every reset at once. All eleven passed
every check they run (stream, trace and reconstruction equal to the model,
ffmpeg's decode, ``MAX_SLOT`` at most 2,526, and for seed 138 the refresh
recovery check), so no seed fails. ``make test-random`` was not used,
because it runs Verilator and the Verilator build of the top-level testbench
did not finish on the shared machine in the time available. So no seed, and
none of ``tmvp_halves_96x64``, ``random_138`` and ``random_153``, has run
under Verilator's random start state yet. Of the earlier tests,
``main_nv12_64x64``, ``hard_reset`` and ``soft_reset`` were run with this
testbench (event simulator), and every check passes.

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
- Not every unit has been through ``make pnr`` yet, and the gate-level runs
  are incomplete (see Layout and gate-level runs below).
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
- The rough intra search takes at most 1,981 cycles per CTU against the
  2,300 of S1 (``make test-unit-intra_rough``), with one engine that takes
  the PU sizes in turn. The integer search does not run in I pictures, so
  there S1 lasts as long as the rough search, and a slot in which no other
  stage is longer (the first slots of a picture) takes about 1,981 cycles.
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
- The whole design misses 2,500 ps at the slow corner by 150 ps by
  synthesis's own layout estimate (``make synth``, README). The latest path
  is inside alr_tq's distortion statistics, from the squared errors of a
  beat (``u_stats_long.square_q``) through the sum of eight 32-bit squares
  into ``group_q``, one pipeline stage. The block did not change, and the
  previous whole-design run met the clock with 10 ps to spare on a path from
  alr_md's sequencer into alr_fme. This was the second attempt at the clock
  with the area work in, and it is not mended. Splitting the eight-square sum
  over two stages adds a cycle to every transform job's statistics, which
  alr_md waits for, so the cycle guard's charges would have to be measured
  again. Synthesized alone, alr_md misses by 125 ps on the path from its
  working store's row multiplexer to ``tqf_in_o`` (``make synth
  SYN_TOP=alr_md``, with the unit's output delay taken as 500 ps). Whether
  that path also misses in the whole design is not known, because the
  whole-design run reports only its latest path. The units alone meet by
  small margins that synthesis leaves after its area recovery (alr_intra
  26 ps, alr_intra_rough 7 ps, alr_ime 17 ps, alr_fetch 1 ps, alr_lf 98 ps).
- Registers: 331,718 in the whole design against the aim of fewer than half
  of the 458,000 before the area work, 229,000 (``make synth``). This was the
  second attempt at the figure. The largest holders are alr_md (92,774),
  alr_tq (52,502), alr_fme (43,587), alr_lf (43,063), alr_intra (35,899) and
  alr_ime (32,541). The whole-design run predates the deeper write queues of
  ring B (8,928 more flops in alr_fetch). The three syntax banks of
  alr_md_syn (12,575 registers) stay in flops because each bank is just under
  the wrapper's 4,096 bits, although the three together would fill
  register-file macros.
- Full-size runs. Both ran outside CI on the design before the alr_mrg
  range check, the rough intra search's single engine, alr_md's working
  store in RAM and ring B's deeper write queues, and neither was run again
  after them. ``make test-top-long_latency_1080p`` (1920×1080, rows paced as
  a 60 frames/s camera, read latency up to 150 cycles, 20% output
  backpressure) finished its first picture with every one of the 34 rows
  within (60 + 8) × 3,200 = 217,600 cycles of its row-ready pulse: the worst
  was row 24 with 76,462 cycles, the partial last row took 53,090, and the
  longest slot was 2,358. Rows 0 to 17 of the second picture took up to
  137,427 cycles (longest slot 2,507), because that picture cannot start
  before the first has drained. The run was stopped there, so the test's own
  verdict is not available. ``make test-top-long_throughput_1080p`` (noise
  at QP 4, two pictures, every row ready) ran to its end with a longest slot
  of 2,554 against 3,200, but it fails three checks. The stream differs from
  the model from byte 3,325 of the first slice segment of the P picture
  (about CTU 16 of row 0), and ffmpeg's decode of the design's own stream
  differs from the reconstruction in memory in that picture in 700 bytes,
  the first at luma x 518, y 31, the bottom line of that CTU. The design's
  reconstruction therefore drifts from its stream there. Its trace also
  differs at its first SAO line, which is the testbench corruption that the
  alr_mrg range check has since removed. The cause of the drift is not
  found, and whether the changes since remove it is not known. No test under
  256 samples wide shows it.
- ``make ci`` took 32 minutes 22 seconds in a fresh clone on 8 cores with
  an empty compiler cache (``.ci/run`` with an empty HOME), against the
  half-hour aim. Two full-size simulations used two of the cores during the
  run. The 122 jobs took 185 minutes of CPU time in all, so on 8 free cores
  the run cannot be much shorter than 24 minutes. The longest jobs were
  alr_ime's unit testbench build (13 minutes), mutant M19 (12 minutes, its
  loop bound changes a variable of the model, so its whole testbench is
  compiled again) and the top-level build (10.5 minutes). The run failed on two tests that
  were not yet listed, random_6 and roi_nv12_96x64 (Failing tests). Its
  results against the final list give 132 passed, 0 failed and 11 skipped.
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

- alr_lf keeps its working CTU in 22,440 flops (a 38×38 luma and two 20×20
  chroma arrays), so its 14,440-bit luma array breaks the rule that arrays
  over 4,096 bits become macros. The edge filters read and write a segment
  every cycle in both directions, and the statistics and write-back read
  three whole rows. A layout that serves this from register files is worked
  out but not built. Luma would be stored as words of four samples of one
  row in 16 fakeregfile_32x46 banks, chosen by the row modulo 8 and by the
  parity of the four-column group, so that a vertical segment (four rows of
  two groups) and a horizontal one (eight rows of one group) each read one
  word from eight different banks and write the same words back whole.
  Columns would be addressed circularly (the physical group is the logical
  group plus 8 per CTU, modulo 10), so the six left columns are never
  moved. Every reader gets its data a cycle later, a 32-sample row takes
  four cycles to load instead of one, and the statistics and write-back
  would keep a window of three rows in flops and read one new row in five
  cycles. We estimate the stage at about 1,550 cycles against its budget of
  2,000, but this was not built or measured.
- alr_md's working store keeps its reconstruction (20,480 bits) and a luma
  copy of the source for the intra candidates (10,240 bits) in flops, for
  the reasons in the Architecture document. Only the source copy that the
  transform passes read is in RAMs. A register-file design of the
  reconstruction with 4-sample words and one RAM set per reader would need
  the write mask of the fakeregfile macros through alr_ram_1r1w.
- alr_md's level FIFO (alr_md_tu), strip queue (alr_md_coef), candidate
  strips (alr_md_icand) and search results (alr_md_sres) are flop arrays
  over 4,096 bits, each read in the cycle it is needed.

Layout and gate-level runs
--------------------------

- ``make pnr`` has run on alr_ctl, alr_mrg, alr_rc and alr_cabac, whose
  layouts meet every check of ``flow/check_layout.py`` (README, Place and
  route), apart from the equivalence check below. alr_ime meets every check
  but its equivalence check, which had not finished when this was written.
  alr_intra, alr_fetch, alr_lf, alr_fme, alr_tq and alr_md have not been
  laid out. The shared machine ran at a load of about 60 on 8 cores during
  these runs, and the first layout of alr_ime took about 15 minutes after its
  synthesis, the third about 45.
- The routed netlists of alr_rc and alr_cabac are not yet proved equal to
  their RTL, so neither unit passes ``make pnr``. Both checks used their
  whole budget of an hour and ended with no answer. For both the checker
  reports that it found no relation between the registers and that the
  proof may hold if registers that the reset leaves unset are allowed to
  power up as any value chosen after the reset, which the job does not
  allow. The proofs of alr_ctl and alr_mrg passed within a minute each.
- alr_ime needs 28,310 hold buffers, the most the flow's hold repair adds,
  and its layout meets hold by only 5.9 ps at the fast corner
  (``make pnr-alr_ime``). With the port delays counted from the clock at a
  register of the unit, 25,825 endpoints were still under the 10 ps hold
  margin at the clock tree step (worst −37 ps, most within a few ps), so most
  of them are paths from register to register, not from ports. Which
  registers these are was not analysed. The first of three attempts, with
  the port delays counted from the ideal clock edge, missed hold by 4.2 ps
  at the fast corner after 34,056 hold buffers.
- The layout constraints count the port delays from the clock's arrival at
  one register of the unit. This assumes that the clock tree of a
  whole-design layout reaches every unit with the same insertion delay, which
  must be checked when the units are put together.
- ``make gate-top`` has not been run. It takes the whole-design netlist of
  ``make synth``, and that synthesis, started beside the layouts on the
  loaded machine, took 2 hours 20 minutes (the README gives 14 to 30 minutes
  on a quieter machine), which left time only for ``make gate-reset``, which
  passes.
- ``make gate-top`` runs the netlists of the eleven units under the RTL of
  the top level, because the testbench's trace probe reads nets of the top
  level that the netlist does not keep. The top level's own 463 cells (the
  reset synchronizer and the glue between units) are therefore run as RTL
  there, and only ``make gate-reset`` runs them as gates.

Weaknesses found by probes or by reasoning
------------------------------------------

- The register-file macros (fakeregfile) take a write mask, which the
  wrapper ties to all ones. The PDK's Liberty does not say which level of a
  mask bit writes, and our simulation models take one as write. If the macro
  writes on zero, every write to alr_tq's transpose buffers would be lost.
  This must be checked against the macro's own documentation before layout
  (Architecture, RAM macros).
- Verilator writes an element select of a packed array whose index lies past
  the end of the array outside the variable, over whatever variable follows
  it in its C++ model, where the language ignores such a write. alr_mrg's
  merge list was written this way before its first request, with a count
  that starts at a random value, and that overwrote the testbench's copy of
  the SAO record in nine top-level tests until the index was range checked.
  The design was not searched for other writes whose index can leave its
  array. The wrong token positions that the trace once read in the first
  picture may have had the same cause in another build, which was not
  checked.
- Verilator was seen to zero-extend a size cast of a signed element select of
  a signed packed array inside a packed struct, where the event simulator
  sign-extends. alr_lf and the testbenches extend SAO offsets by hand. No
  lint rule catches the case elsewhere.
- Synthesis warns that reads in alr_md_refine, alr_md_cguard, alr_md_cmd,
  alr_md_record, alr_md_pu, alr_md_store and alr_md_sres can pass the end
  of their arrays. Their indices are in range by construction but not
  provably.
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
- A stream-ring write error is tested only with the stream port on as well
  (random_69), so the stream software would read from the ring alone is not
  decoded by itself.
