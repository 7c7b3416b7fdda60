Known issues
============

This is the one list of failing tests, missed targets, features not yet built
and weaknesses found by probes or by reasoning. Each line gives the reason.
Tests named here stay in the suite and are listed in ``dv/known_failures.txt``
so that the run reports them without failing.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - top-edge_72x40
     - The trace and the stream differ from the model at trace line 4 (CTU 0
       of the IDR picture, CU at (0,8) coded 2N×2N where the model chose N×N).
       The SADs agree, but the rough intra search applied an IME lambda of
       171 instead of alr_rc's 96 for the first CTUs. The cause is not found.
       ffmpeg decodes the stream to exactly the reconstruction in memory.
   * - top-latency_64x256
     - The trace differs from the model at line 21, an N×N intra PU of an
       early CTU coded with mode 10 where the model chose 11. It may share its
       cause with edge_72x40, since the rough search supplies the candidates.
       The stream decodes to exactly the reconstruction, the longest slot is
       2,618 cycles and the worst row latency 11,097 cycles against a bound
       of 32,000.
   * - mutant-M04, M13, M16, M17, M22, M23, M28
     - These alr_md mutants survive alr_md's unit test, which checks the
       structure of the records but not the motion field writes, the QP
       prediction or the values against the standard. No catching test has
       been written yet. The top-level tests would be the natural catching
       tests but are not yet used for mutants.
   * - mutant-M06, M20
     - A pipeline valid slice in alr_fme and a metadata slice in alr_tq
       widened past the register. Verilator builds them with a warning and
       the unit tests pass. They are to be shown equivalent or caught.
   * - mutant-M18, M30
     - The picture-edge row limit of the rough intra decision and the column
       loop of the SATD core survive their unit tests. No catching test yet.
   * - mutant-M27
     - Waived: the line belongs to a simulation-only byte checker of the NAL
       packer, so the mutant leaves the design unchanged.

Features not built yet
----------------------

- Half- and quarter-sample motion refinement in alr_fme. Every inter vector is
  whole-sample, so the motion target (95% of inter PUs with the true vector on
  quarter-sample pans) is not met, and the requirement that a fractional point
  matching a merge candidate is costed as merge is not exercised.
- SAO statistics, choice and application in alr_lf. SAO parameters are sent
  as off for every CTU.
- CBR, capped VBR and adaptive quantization in alr_rc. Only fixed QP (with ROI
  offsets) is built, and the frame-bit guard from the Rate control document is
  a written rule only.
- Column intra refresh. alr_fetch never sets the refresh limit, so refresh-band
  CTUs, the vector limit and the rule against temporal candidates from
  unrefreshed motion (Merge document) are not in effect.
- Chroma residual of 16×16 and 32×32 inter CUs that take the inferred TU split
  is never coded, because the CU record has one chroma cbf per CU. The stream
  stays legal, only quality is lost.
- In P pictures, intra is evaluated as 2N×2N only.
- alr_cabac codes one regular bin or up to four bypass bins per cycle, not one
  regular bin plus four bypass bins as the requirements ask.

Targets and budgets
-------------------

- Synthesis of the whole design at the slow corner (``make synth``) misses the
  2,500 ps clock by 137 ps by synthesis's own layout estimate. The worst path
  runs from alr_md's transform job register through the command interface
  into the first stage of alr_tq's 4×4 path, with no register at the unit
  boundary. The design has 3.76 million cells, 458,000 of them registers, and
  an area of 682,544 µm². No place and route, equivalence check or gate-level
  simulation has been run.
- S2 misses its 2,850-cycle budget. ``make test-unit-md`` measures up to
  3,187 cycles per CTU (Verilator) for I pictures of sixteen N×N CUs with
  alr_md's own engine models, and the top-level test ring_wrap measured 3,037
  with the real engines. Predicting chroma after the luma mode of an
  intra-only CU is chosen added about 20 cycles per CU. Every top-level test
  still closes every slot within 3,200 cycles (longest 3,038, MAX_SLOT read
  by ``make test``), but the budget that protects the latency of the partial
  last row of a 1080-line picture is not met, so that latency is at risk.
- The S4 bin guard in alr_md counts regular bins plus a quarter of the bypass
  bins and a fixed reserve, while alr_cabac's binarizer adds idle cycles that
  the Entropy coding document bounds exactly. Until the guard adds that bound,
  a worst-case CTU can exceed 2,850 cycles in S4.

Area
----

- alr_lf keeps its working CTU in about 19,000 flops, and alr_tq's four
  transpose buffers are 131,000 bits of flops, because no ASAP7 macro allows
  the column write with row read they need.
- alr_md_store holds about a quarter of the design's gates (source and
  reconstruction copies with wide gather multiplexers).
- The rough intra search runs four engines in parallel and finishes in 573
  cycles where S1 allows 2,300. One shared engine would save most of its
  393,000 cells.
- The RAM wrapper chooses a macro by depth alone, so alr_fetch uses 112
  macros, many of them partly filled.

Weaknesses found by probes or by reasoning
------------------------------------------

- alr_fetch reads the reference picture for IDR pictures too. The data is
  unused, so only bandwidth is lost.
- Base addresses and strides must be 16-byte aligned. Nothing checks this.
- alr_cabac does not report a write error on the stream ring itself (alr_fetch
  raises the error bit), and the ring write pointer moves past the failed line.
- The unit testbenches of alr_md and alr_cabac use reference models written by
  the designer of the same unit, so a shared misreading of the standard would
  not show there. The top-level comparison against the independent C model
  and the ffmpeg decode cover this only as far as the top-level tests pass.
- The handshake assertion macro fires when ``clear_i`` withdraws an offer,
  which a soft reset does by design.
- alr_fetch allocates a window that exactly fills a ring while the ring
  asserts that it is never full. At full size this cannot happen (two windows
  of 14 groups in 32, three in 48), but the two rules disagree.
- alr_cabac's arithmetic coder drops the low update of up to two commands that
  follow the terminating bin. This is safe because the binarizer always sends
  the segment start next, but no assertion checks that order.
- alr_md_seq is about 1,150 lines, above the 600-line split the house rules ask
  for.
- Line and branch coverage is measured per unit by hand only, not yet in CI.
- ``make ci`` took 18 minutes 41 seconds on 8 cores in a fresh clone, over the
  ten-minute aim. Most of it is Verilator building the unit testbenches, the
  top-level testbench and one copy per mutant.
- The long top-level tests (``make test-long``, a full 1920×1080 latency run
  and a 256×128 Main 10 pan) have not been run.
- The motion target has no test yet, and cannot be met until fractional
  refinement exists.
- alr_md relies on alr_tq's long path returning its first residual beat later
  than the bin guard's keep decision for blocks of 8×8 and up. This holds in
  every run (5 cycles against 15) but is not part of alr_tq's contract. An
  assertion in alr_md catches a violation.
- In alr_md, FME and intra prediction beats share one write port. They are
  never issued together today, and an assertion checks it.
- The proof of token order with the whole alr_ctl is bounded at 24 cycles;
  the unbounded proofs cover the scheduler alone (Formal proofs
  document).
