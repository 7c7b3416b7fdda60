# Alrescha-VENC

Alrescha-VENC is an HEVC encoder IP for one 1920×1080 camera stream at
60 frames/s. It codes NV12 sources as Main and P010 sources as Main 10, in
low-delay P pictures with one reference, 32×32 CTUs and one slice segment per
CTU row, so each row's bits can leave about one row after its pixels arrive.
The RTL is hand-written SystemVerilog for one 400 MHz clock and the ASAP7
reference flow.

```
                 AXI4-Lite                        AXI4-Stream (64-bit)
                     |                                    ^
                 +---v----+                               |
 frame/row  ---->| alr_ctl|--- tokens, slot start --+     |
 pulses          +--------+                         |     |
                                                    v     |
 +-----------+   +-----------+   +-------------+   +--------+   +-----------+
 | S0        |   | S1        |   | S2          |   | S3     |   | S4        |
 | alr_fetch |-->| alr_ime   |-->| alr_md      |-->| alr_lf |-->| alr_cabac |
 |           |   | alr_intra |   |  alr_mrg    |   |        |   |           |
 |           |   | alr_rc    |   |  alr_fme    |   |        |   |           |
 |           |   |           |   |  alr_tq     |   |        |   |           |
 |           |   |           |   |  alr_intra  |   |        |   |           |
 +-----^-----+   +-----------+   +------+------+   +---+----+   +-----+-----+
       |   source, windows, motion      | motion field | reconstruction | stream ring
       +--------------------------------+--------------+----------------+
                         AXI4 master (128-bit), owned by alr_fetch
```

## Features

What the RTL does today:

- AXI4-Lite register file with shadow registers, interrupts, row credits per
  source frame, soft reset and the CTU slot scheduler (alr_ctl).
- AXI4 master with 16 reads outstanding and a port stage that survives the
  soft reset; source CTU and line above in NV12 and P010; two sliding search
  rings with on-the-fly padding; co-located motion and ROI reads; write
  arbitration (alr_fetch).
- Full integer search over ±32×±16 around the median predictor, one point per
  cycle, 145 PU costs, CU split and PartMode with AMP (alr_ime).
- Rough intra search over all 35 modes with three candidates per PU, and the
  intra prediction engine for all modes and sizes (alr_intra).
- Rate control in fixed QP, CBR and capped VBR from a virtual buffer with a
  four-CTU lag, with an IDR rule, scene-cut detection, adaptive quantization
  per quantization group, ROI offsets and the frame-bit allowance (alr_rc).
- Forward and inverse transforms 4×4 to 32×32 with the 4×4 DST, flat
  quantization, distortion and PZB statistics, banked transpose buffers and a
  release handshake for the inverse path (alr_tq).
- 8-tap luma and 4-tap chroma interpolation, the 8×8 SATD engine and the
  nine-point refinement command (alr_fme); merge and AMVP lists with the
  temporal candidate and the skip check (alr_mrg); the S2 sequencer with
  half- and quarter-sample refinement, RD choice, chroma residual of split
  inter CUs, reconstruction, QpY derivation, the S2 cycle guard and the S4
  bin guard (alr_md).
- Deblocking, SAO statistics, choice and application, and write-back of the
  reconstruction (alr_lf).
- CABAC with all syntax the encoder produces, parameter sets, dependent slice
  segments, NAL packing, the AXI4-Stream output and the stream ring with its
  write-error rule (alr_cabac).

The encoder runs end to end with SAO, fractional refinement and every
rate-control mode. The C reference model is written from the same
specification, including the S2 cycle guard and the S4 bin guard, and the
top-level tests compare the stream byte for byte, the decision trace and
ffmpeg's decode of the stream against the reconstruction in memory. Which
tests pass today, and what is not built yet (one regular plus four bypass
bins per cycle in alr_cabac, the speculative 4×4 intra loop, alr_md's side
of the frame-bit guard, column intra refresh), is in the Known issues
document.

## Measured results

Figures from one `make ci` run in a fresh clone unless the make target says
otherwise. Misses are explained in the Known issues document.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| S0 cycles per CTU, P010, full window reload, read latency 150 | 2,400 | 1,951 | `make test-unit-fetch` |
| S1 integer search cycles per CTU | 2,300 | 2,218 | `make test-unit-ime` |
| S1 rough intra search cycles per CTU | 2,300 | 573 | `make test-unit-intra_rough` |
| S2 cycles per CTU, worst top-level test | 2,850 | 3,770 (missed) | `make test-top-bins_noise_p010_64x64` |
| S3 deblocking, SAO and write-back cycles per CTU | 2,000 | 1,262 | `make test-unit-lf` |
| S4 cycles per CTU, longest in the unit test | 2,850 | 2,421 | `make test-unit-cabac` |
| Longest slot over the top-level tests (MAX_SLOT) | 3,200 | 3,771 (missed) | `make test` |
| Worst row latency, read latency 150, 20% output backpressure, 64×256 | 32,000 | 12,693 | `make test-top-latency_64x256` |
| Worst row latency, 1920×1080 at camera pace, read latency 150, 20% output backpressure, first picture (partial last row 53,068) | 217,600 | 77,500 in the first picture, 137,905 in rows 0 to 17 of the second (partial run) | `make test-top-long_latency_1080p` |
| Longest slot in that run, seen at the slot pulses | 3,200 | 2,900 (partial run) | `make test-top-long_latency_1080p` |
| Inter PUs with the true vector, whole-sample and quarter-sample pans | 95% | 84.6% and 80.0% (missed) | `make test-motion` |
| Largest CBR picture after the first, against 1.25 times its budget | 100% | up to 2,165% (missed) | `make test-rate` |
| Top-level tests equal to the model and to ffmpeg's decode, within every target | all 31 | 11 | `make test` |
| Formal proofs passing | 14 | not run on this state | `make formal` |
| Mutants killed (two shown equivalent, one waived) | 30 | 18 in the last full run, four of them read from its logs and M24 run alone; since then M13, M31 and M34 by new top-level catching tests, run alone | `make mutants` |
| Mutant build and run at the top level, M13 with its clean run | none | 1 min 48 s (a full top-level build takes 7 to 11 min) | `make mutants MUTANT_IDS=M13` |
| Whole design at the slow corner, synthesis estimate | 2,500 ps | not run on this state (last run: misses by 137 ps) | `make synth` |

## Building and testing

The test command is

```
make ci
```

which runs `lint` (Verilator `-Wall` and slang), `elab` (the whole design read
by synthesis with no latch, loop, undriven or multiply driven net), every unit
and top-level test under Verilator and the simulator, the model's own decode
check, and the mutants of the units whose tests pass. It ends with a line
`N passed, N failed, N skipped`, where skipped counts the tests listed in
`dv/known_failures.txt`. `.ci/run` installs ffmpeg and ccache if needed and
calls it.

Other targets: `make test-unit-NAME`, `make test-top-NAME`, `make test-long`
(full-size runs, outside CI), `make test-random SEEDS="..."` (more seeds of the
random top-level test), `make test-motion` and `make test-rate` (the motion and
rate targets), `make mutants` (with `MUTANT_IDS="M13 M16"` for chosen rows),
`make model`, `make model-check`, `make formal`, and `make synth SYN_TOP=NAME`.

The proprietary tools are named only in `tools/`, whose README gives their
versions and the step each one runs.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | The design, one folder per unit, with `alr_venc.f` as the file list |
| `dv/` | Testbenches, the C reference model, top-level tests and mutants |
| `doc/` | Specification in reStructuredText, starting with the Interface specification |
| `syn/` | Timing constraints |
| `formal/` | Proof harnesses |
| `sw/` | Register header |
| `tools/` | Tool-specific make include and notes |
