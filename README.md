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
- Fixed-QP rate control with lambda tables and ROI offsets (alr_rc).
- Forward and inverse transforms 4×4 to 32×32 with the 4×4 DST, flat
  quantization, distortion and PZB statistics (alr_tq).
- 8-tap luma and 4-tap chroma interpolation and the 8×8 SATD engine
  (alr_fme); merge and AMVP lists with the temporal candidate and the skip
  check (alr_mrg); the S2 sequencer with RD choice, reconstruction, QpY
  derivation and the bin guard (alr_md).
- Deblocking with write-back of the reconstruction (alr_lf).
- CABAC with all syntax the encoder produces, parameter sets, dependent slice
  segments, NAL packing, the AXI4-Stream output and the stream ring
  (alr_cabac).

At fixed QP the encoder runs end to end. In ten of the twelve top-level tests
(NV12 and P010, widths that are not multiples of 32, 1080- and 1088-line
pictures, soft and hard reset in mid-frame, read errors, a wrapping stream
ring) the stream equals the C reference model's byte for byte with the same
decision trace, and ffmpeg decodes it to exactly the reconstruction in
memory. The two other tests decode exactly but differ from the model in a
few decisions. The open items, including the features not yet built
(fractional motion refinement, SAO, CBR and VBR, adaptive QP, intra refresh),
are in the Known issues document.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| S0 cycles per CTU, P010, full window reload, read latency 150 | 2,400 | 1,950 | `make test-unit-fetch` |
| S1 integer search cycles per CTU | 2,300 | 2,218 | `make test-unit-ime` |
| S1 rough intra search cycles per CTU | 2,300 | 573 | `make test-unit-intra_rough` |
| S3 deblocking and write-back cycles per CTU | 2,000 | 849 | `make test-unit-lf` |
| S2 cycles per CTU, worst top-level test | 2,850 | 3,037 (missed) | `make test` (ring_wrap) |
| Longest slot over the top-level tests (MAX_SLOT) | 3,200 | 3,038 | `make test` |
| Worst row latency, read latency 150, 20% output backpressure, 64×256 | 32,000 | 11,097 | `make test-top-latency_64x256` |
| Top-level tests equal to the model and to ffmpeg's decode | 12 | 10 | `make test` |
| Formal proofs passing | 14 | 14 | `make formal` |
| Mutants killed | 30 | 18 (one waived) | `make mutants` |
| Whole design at the slow corner, synthesis estimate | 2,500 ps | misses by 137 ps, 3.76 M cells | `make synth` |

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
`dv/known_failures.txt`. `.ci/run` installs ffmpeg if needed and calls it.

Other targets: `make test-unit-NAME`, `make test-top-NAME`, `make test-long`
(full-size runs, outside CI), `make model`, `make model-check`, `make formal`,
and `make synth SYN_TOP=NAME`.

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
