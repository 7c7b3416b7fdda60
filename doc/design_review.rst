Design review
=============

The plan was given, with the requirements, to reviewers who had no part in
it. They worked concrete cases through it and reported only faults they could
show. A second reading of the plan and the requirements later added three
cases (R-1 to R-3). The bin guard's charge from the levels, its Reserve by the
CTU's place, the bin pressure offset and the refinement charge of the cycle
guard were reviewed in the same way, against their Mode decision, Entropy
coding, Rate control and Transform sections, with a model of HEVC's
``residual_coding`` run against the charge on about 335,000 blocks, which
the charge never fell below (RB-1 to RB-5). The refinement's threefold rate
weight, the merge entry that unrefined PUs take and its Snap charge were
reviewed the same way against the Mode decision, Integer search, Search
window and Merge pages (RB-6 to RB-9). Every case below either changed the plan or the
specification, or is still open as stated. The last column names the test or
run that covers it, or says that it is still to be written.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - DR-1
     - The search result had two banks while it lives from S0 to S2, so fetch
       wrote the co-located motion of CTU n+2 into the bank that S2 still
       read for CTU n, and temporal candidates drifted from the decoder's.
     - high
     - Three banks, with the co-located motion kept per bank in alr_fetch.
     - Top-level test pan_96x64 (TMVP on a moving source, stream and trace
       equal to the model) and the proof sched-banks (``make formal``).
   * - DR-2
     - Three-bank buffers indexed by the low bits of a binary count fold
       code 3 onto bank 0, so S2 overwrote the syntax of a CTU resting in S3.
     - high
     - Every buffer has one bank per slot it spans, indexed by its own
       modulo-k counter in the token.
     - alr_ctl testbench (bank sequence over more than 12 CTUs), the proof
       sched-banks, and top-level tests of 68 CTUs (tall_64x1080).
   * - DR-3
     - For an N×2N CU, AMVP candidate A1 of the second PU lies in the first
       PU. Lists built before the first PU's refinement used its integer
       vector while the decoder uses the final one.
     - high
     - PUs are finished in order and the second PU's lists are built after
       the first PU's vector and merge choice are final.
     - To be written: directed N×2N, 2N×N and AMP test on a sub-sample pan,
       once fractional refinement exists.
   * - DR-4
     - A quantization group whose CUs are all skipped codes no delta, so the
       decoder uses the predicted QP while S1's target went into deblocking.
     - high
     - S1 QPs are targets only. alr_md derives QpY in decoding order and
       uses it for quantization, deblocking, line buffers and syntax.
     - To be written: AQ test with small quantization groups and many skips.
   * - DR-5
     - An ROI offset of −40 at QP 30 in Main gives QP −10, and a neighbour
       at +0 then needs a delta outside the legal range. ROI bytes read with
       an error response are arbitrary.
     - high
     - The QP sum is clamped to −QpBdOffsetY..51 and to the reachable delta
       range, and every value read from memory that reaches syntax is
       clamped.
     - To be written: ROI test with extreme offsets and an error response on
       the ROI read.
   * - DR-6
     - Stripping only later CUs cannot bound S4: one 32×32 CU of noise at
       QP 22 needs about 4,800 S4 cycles.
     - high
     - Each CU is checked after quantization against an upper bound of its
       bins plus the residual-free syntax of the remaining CUs and a reserve,
       and loses its residual if it does not fit.
     - To be written: noise source at the lowest QP in Main and Main 10,
       longest slot read from MAX_SLOT.
   * - DR-7
     - One pulse per 32 lines gives 33 pulses for 34 rows of a 1080-line
       picture, and stray pulses after a reset become stale credits.
     - high
     - ``src_frame_start_i`` opens a source frame, one pulse per CTU row
       including the partial last one, credits per source frame, pulses
       before the first frame start ignored, overrun on a third start.
     - alr_ctl testbench (partial last row, early next-frame rows, dropped
       frame, pulses around each reset).
   * - DR-8
     - The partial last row's pulse comes 24 line times after the previous
       row's, which still needs a row of slots, so its latency exceeds the
       bound at 3,200-cycle slots.
     - high
     - S2 and the S4 bin guard are sized for 2,850 cycles.
     - latency_64x256 measures row latency with read latency 150 and 20%
       backpressure. The 1080-line run at camera pacing (``make
       test-top-long_latency_1080p``, outside CI) keeps every row within
       137,535 cycles of its pulse against 217,600.
   * - DR-9
     - A 32×32 CU crossing the bottom edge of a 1080-line picture was coded
       while the decoder infers a split.
     - high
     - Every CU crossing the right or bottom edge is split with no flag in
       every unit, and outside samples are excluded from costs.
     - Top-level tests tall_64x1080 and tall_32x1088_p010 (equal to the
       model, decoded exactly) and edge_72x40 (decoded exactly, one decision
       differs from the model).
   * - DR-10
     - A reset in mid-frame with a write burst half sent and reads
       outstanding left the memory system waiting, and stale read beats
       became the next frame's source.
     - high
     - The soft reset clears the pipeline while the AXI4 port stage finishes
       accepted bursts with WSTRB zero and absorbs outstanding responses.
     - alr_fetch testbench (soft reset in mid-burst) and the top-level tests
       soft_reset, soft_reset_stream and hard_reset.
   * - DR-11
     - The rough intra search needs source row y−1, which no bank holds, and
       its left column sits in a bank that S2 is reading.
     - medium
     - S0 also fetches the source line above, and alr_intra keeps the
       previous CTU's right column in flops.
     - Rough intra search testbench on rows 0 and 1 and column 0.
   * - DR-12
     - CTU n writes its bottom line into the row-above buffer and overwrites
       the above-left corner that CTU n+1 still needs.
     - medium
     - The owner holds the corner in a register before the write.
     - To be written: intra and merge test using modes 11 to 25 and
       candidate B2.
   * - R-1
     - The camera runs while software boots. Two source frames collect all
       their credits, the doorbell binds to the oldest, and fetch then reads
       rows of a frame that is not yet written, for every later frame too.
     - high
     - Source frame starts are numbered and the doorbell names the frame it
       encodes, as the Interface specification states under row credits.
     - alr_ctl testbench, late-doorbell case.
   * - R-2
     - A refreshed CTU takes a temporal candidate from unrefreshed motion in
       the reference picture, so an error a decoder holds there re-enters
       the refreshed area.
     - high
     - In refreshed CTUs every merge or AMVP entry whose value depends on
       co-located motion outside the refreshed area is blocked (Merge and
       AMVP document, Motion in refreshed CTUs).
     - ``refresh_tmvp_nv12_192x64`` with the refresh recovery check, and the
       blocked entries in alr_mrg's random check of the alr_md unit test.
   * - R-3
     - CBR has no hard bit limit: a black-and-white 8×8 mosaic at 4 Mbit/s
       needs about 196,000 bits per frame at QP 51 against a cap of 83,333.
     - high
     - A frame-bit allowance from alr_rc that alr_md enforces by forcing
       residual-free CUs (Rate control document).
     - ``rc_cbr_mosaic_cut_4m`` and ``rc_cbr_mosaic_cut_10m`` with the
       picture sizes of ``make test-rate``.
   * - RR-1
     - An I picture in Main 10 at QP −12 on noise with sixteen 8×8 N×N CUs.
       A bin guard deciding keep once per CU, after all four 4×4 TUs, would
       let TUs 1 to 3 predict from TU 0 reconstructed with a residual that
       the stream then drops, and the reconstruction would drift from the
       decoder's.
     - high
     - Keep is decided per TU before that TU's reconstruction is released,
       in the speculative 4×4 loop as well, and only the winning
       candidate's statistics reach the guard (Mode decision document,
       Intra refinement and Bin guard).
     - To be written: noise at the lowest QP in Main 10 with N×N CUs and the
       guard acting, against the model and ffmpeg. The speculative loop is
       not built yet.
   * - RR-2
     - A P CTU of sixteen 8×8 two-PU CUs on noise. With the refinement steps
       and intra candidates 2 and 3 dropped, the floor with the new boundary
       registers was estimated at 2,900 to 3,050 cycles, so a cycle guard
       would have nothing left to drop.
     - high
     - The cycle guard has seven levels. After the refinement steps it drops
       the intra check of inter-allowed CUs and then the merge residual with
       the residual pass of the searched vectors, so its floor is at most
       2,648 cycles for any CTU. The charges are the largest cycles measured
       per CU kind at the top level, with margin, raised by the cycles that
       later register stages and the one-read refinement added (Mode
       decision document, Cycle guard and Cycle budget). N×N of intra-only 8×8 CUs is the first
       drop.
     - ``make test-top-s2_inter_8x8_64x64``, ``s2_amp_128x64`` and
       ``bins_noise_p010_64x64`` report the longest S2 with the guard
       levels in the trace, and an assertion checks every CTU against its
       charge. With the tail overlap of S2 the longest is an I CTU of N×N
       CUs in each (2,437 cycles against 2,836), and the longest P CTUs take
       2,294, 2,284 and 2,301 cycles against 2,808, 2,848 and 2,833 (2,606
       and 2,637 in the first and last before the overlap). The charges
       rest on measurement, not on a derivation.
   * - RR-3
     - An I CTU of sixteen 8×8 N×N CUs charged per candidate is charged
       about 2,700 cycles for loops that take about 1,400, so every IDR
       picture would drop candidates it had time for.
     - medium
     - Each 4×4 PU loop is charged once (Loop4 of the charge table). The
       guard was meant never to act on this CTU, but that needs the
       speculative 4×4 loop, which is not built.
     - Not met. Loop4 is now 49, the loop as it runs today with the register
       on alr_tq's inverse beats, so the I CTU is charged 3,848 with nothing
       dropped and the guard codes its last seven CUs 2N×2N.
       ``make test-top-s2_intra_nxn_64x64`` measures 2,437 cycles against a
       final charge of 2,836.
   * - RR-4
     - One set of skewed transpose banks at 32 samples per cycle: the rows of
       block B are written onto entries of block A before A's last columns
       are read. With single-port macros a read and a write meet in one
       cycle and the transform runs at half rate.
     - medium
     - Each transpose buffer is a ping-pong pair of bank sets in
       register-file macros (one read and one write port), the two sets
       being the two halves of every macro. One set takes a block while the
       other is read, and a set is written again only once its last beat has
       been read. Each word holds a 2×2 tile, and the tiles are skewed over 16
       banks so that a row write and a column read touch every bank once
       (Transform document, Transpose buffers). Assertions check that no set
       is written while it holds an unread block, that a write never goes to
       the set being read, and that no macro word is read and written in one
       cycle.
     - alr_tq testbench: blocks of each size back to back at one beat per
       cycle in both directions, with the assertions.
   * - RR-5
     - AQ with 8×8 quantization groups, an 8×8 2N×N inter CU with all luma
       zero and Cb nonzero. A per-TU record would put Cb's cbf on TU 3, but
       HEVC gives 4×4 luma TUs their 8×8 parent's chroma cbf, so the
       decoder would read ``cu_qp_delta`` where the encoder wrote another
       flag.
     - high
     - The 4×4 luma TUs of an 8×8 CU share one chroma TU and one chroma cbf
       per component at the parent. Split 16×16 and 32×32 CUs carry one
       chroma cbf per TU, and the depth-0 cbf is their OR (Mode decision
       document, Transform units, and the Internal interfaces document).
     - To be written: directed tests for both cases with AQ on, decoded by
       ffmpeg.
   * - RS-2
     - A forced CTU in the refresh band coded as skip leaves its column
       unrefreshed. A forced CTU in column 19 that takes merge A1 = (+20, 0)
       from column 18 reaches x = 659, past a refresh limit of 631 and
       outside the window clamped to it, so S2 has no samples for its
       reconstruction.
     - high
     - A forced CU is skip with the lowest merge index whose candidate is
       usable (window and refresh checks), and DC intra in I pictures, in
       band CTUs and where no candidate is usable (Rate control document,
       Frame-bit guard, Forced form).
     - The alr_md_fguard unit test for the checks, and
       ``make test-top-rc_cbr_refresh_pan_4m``, a column refresh pan at
       4 Mbit/s whose P pictures are forced around the band, with the
       refresh recovery check and the stream against the model. It passes.
   * - RS-3
     - SAO is chosen in S3 after the guard passed the CTU, so up to about
       400 bits of Main 10 SAO syntax per CTU lie outside every term, and a
       forced CTU at the right or bottom edge is the inferred split (14
       regular bins for a 32×24 CTU), not one CU. A guard-filled picture can
       end thousands of bits over its cap.
     - high
     - The guard is an upper bound at 6 bits a regular bin and 1 a bypass
       bin. It holds the largest SAO syntax of the format for every CTU not
       yet reported, and reserves the forced form of every later CTU with
       its edge split. A CTU whose S1 split no longer fits fully forced is
       coded in that form (Rate control document, Frame-bit guard).
     - The alr_rc unit test (allowance and forced forms of every edge class),
       the alr_md_fguard unit test and two top-level tests. In
       ``make test-top-rc_cbr_sao_p010_cut_256x72`` (Main 10, SAO on, 72
       lines, a scene cut) the largest picture after the first takes 29% of
       1.25 times its budget and every check passes. In
       ``make test-top-rc_cbr_error_idr_4m`` the IDR picture forced by a
       read error takes 127%, because its parameter sets and slice header
       alone pass the cap (Known issues, Failing tests).
   * - RS-4
     - An I CTU with S2 working on two CUs at once. The 4×4 winner of CU 8
       waits at the keep handshake for a running total that includes the
       chroma levels of CU 7, which sit behind it in alr_tq's in-order path,
       so neither can move.
     - high
     - Keep decisions are made strictly in coding order, and CU i+1 issues
       no job that needs a keep until every keep of CU i is made. As built,
       CU i+1 starts while the transforms of an inter or merge CU i finish,
       but it offers alr_tq no job at all, evaluation or final, until CU i
       has retired, and the guards take its start only then (Mode decision
       document, Two CUs in flight). Intra-only CUs, as in this case, still
       start only after the CU before them has ended.
     - ``make test-top-s2_intra_nxn_p010_qpmin_64x64``, an I picture of N×N
       CUs at the lowest QP of Main 10 with the bin guard dropping blocks,
       under its cycle watchdog. In I pictures nothing overlaps, so the test
       shows that the rule holds there and not more. In P pictures the
       assertions ``tail_one_at_a_time`` and ``seq_qg_start_serial`` and the
       stream and trace of every top-level test against the model check
       the order.
   * - RS-5
     - An I CTU of sixteen 8×8 N×N CUs has no inter work to overlap, and the
       4×4 loop of CU i+1 needs the luma reconstruction of CU i, released
       only after its chroma. All sixteen CUs need about 3,400 cycles, so the
       guard still drops N×N on every textured IDR picture.
     - medium
     - Not built. The plan releases the luma reconstruction of CU i at its
       luma keep, charges its chroma to the bin guard at its worst case, and
       gives the I CTU its own row in the budget table. The overlap that is
       built covers only the tail of inter and merge final passes, so in an
       I CTU an N×N CU quantizes its chroma before its luma TUs and the next
       CU starts after the last luma TU, as before. The budget table's row
       for this CTU codes its last seven CUs 2N×2N (Mode decision document,
       Cycle budget).
     - Not covered as planned. ``make test-top-s2_intra_nxn_64x64`` and
       ``make test-top-s2_intra_nxn_ctu_32x32`` report the guard levels and
       the cycles measured and charged of the sequencer as built (Mode
       decision document, Cycle budget).
   * - RB-1
     - The bin pressure offset is added to the QP targets after the clamps
       of the Rate control page. With ``init_qp`` 30 in fixed-QP mode, one
       CTU with a drop targets the next at 31, and with ``max_qp`` 40 in CBR
       a drop takes QpY to 41, while that page said the clamps come last.
     - medium
     - Kept, because the S4 slot must hold in every mode, and stated on
       both pages (Mode decision, Bin guard, and Rate control, QP of a CTU)
       and in the Known issues document.
     - The cell pans at QP 22 and the other tests whose guard drops raise
       the offset, stream and trace equal to the model.
   * - RB-2
     - The offset eased only while ``bin_bound`` < 2,000. A P CTU of sixteen
       8×8 CUs is charged 1,488 for its CUs alone, so with one small luma and
       one chroma block per CU (charges 18 and 11) and a Reserve of 81 the
       bound is 2,033 without any drop, and an offset raised earlier never
       came down.
     - medium
     - The offset eases when the kept blocks took at most half the room
       that the CU charges and the Reserve left (Mode decision, Bin
       pressure).
     - ``make motion-sweep`` and the top-level tests against the model.
   * - RB-3
     - The Entropy coding document kept its idle table because alr_md
       decides with it, while the Reserve takes the recounted 17 idle
       cycles of a CTU with SAO rather than the table's 20.
     - low
     - The document now says which rows the guard takes from where.
     - None needed.
   * - RB-4
     - The unit test's largest 146 cycles beyond the CU and block charges
       exceed the 137 derived for a CTU inside a row, and the document did
       not say which CTU took them.
     - low
     - Both figures come from a first CTU of row 0 of a P picture in Main
       10 with SAO, whose Reserve is 295, and the document now says so.
     - ``make test-unit-cabac``, which fails any full-rate CTU above its
       bound.
   * - RB-5
     - The Reserve's margin of 16 covers the uncounted wait behind a long
       FF run only for runs of fewer than 56 bytes.
     - low
     - Listed in the Known issues document. No content that makes such a
       run was constructed.
     - Not covered.
   * - RB-6
     - The Cycle budget section gave the measured per-CU margins and CTU
       cycles of the charges before Snap (226 against 229, 152 against 156,
       a P CTU charged 2,850), which the new table contradicts (231, 158).
     - medium
     - Measured again with Snap (Mode decision, Cycle budget), over every
       test of ``make test``.
     - ``make test`` with ``seq_cu_within_charge`` and
       ``seq_cycles_within_charge`` on, and the md_cu lines of the S2 tests.
   * - RB-7
     - The text called the weight "three times" the usual bit cost, while
       (3·ime_lambda·R) >> 4 differs from 3·((ime_lambda·R) >> 4) by one
       unit, for example 22 against 21 for ime_lambda 40 and R 3, which can
       change a tie between two points.
     - low
     - The page says that the shift is applied once to the product.
     - The top-level tests against the model.
   * - RB-8
     - The level table said every PU takes a merge entry at level 4, and the
       example list left out entries that could hold the integer vector.
     - low
     - The row says a PU may take one, and the example gives the whole
       list.
     - None needed.
   * - RB-9
     - The window half of the claim that a snapped vector needs no window
       check was cited to the Integer search page, which proves only the
       refresh limit half, and one of its sentences read as if some search
       points could fall outside the window.
     - low
     - Both pages are cited, and the Integer search sentence says "left of
       the limit".
     - None needed.
