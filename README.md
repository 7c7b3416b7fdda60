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
  source frame, soft reset and the CTU slot scheduler; an IDR picture with
  new parameter sets whenever a field that they carry changes, and a ring
  restart when the ring moves (alr_ctl).
- A reset synchronizer in every unit, so no part of the reset net is left to
  be timed when the units are put together.
- AXI4 master with 16 reads outstanding and a port stage that survives the
  soft reset; source CTU and line above in NV12 and P010; two sliding search
  rings, circular in column groups and in rows, with on-the-fly padding; co-located motion and ROI reads; write
  arbitration (alr_fetch).
- Full integer search over ±32×±16 around the median predictor, one point per
  cycle, 145 PU costs, CU split and PartMode with AMP (alr_ime).
- Rough intra search over all 35 modes with three candidates per PU, and the
  intra prediction engine for all modes and sizes (alr_intra).
- Rate control in fixed QP, CBR and capped VBR from a virtual buffer with a
  four-CTU lag, with an IDR rule, scene-cut detection, adaptive quantization
  per quantization group, ROI offsets and the frame-bit allowance (alr_rc).
- Forward and inverse transforms 4×4 to 32×32 with the 4×4 DST, flat
  quantization, distortion and PZB statistics, transpose buffers in
  register-file macros and a release handshake for the inverse path (alr_tq).
- 8-tap luma and 4-tap chroma interpolation, the 8×8 SATD engine and the
  nine-point refinement command, which reads each reference area from ring B
  once and costs the points one 8×8 block per cycle (alr_fme); merge and AMVP lists with the
  temporal candidate and the skip check (alr_mrg); the S2 sequencer with
  half- and quarter-sample refinement, RD choice, chroma residual of split
  inter CUs, reconstruction, the next CU's lists, skip check and
  refinement run while an inter CU's last transforms finish, QpY
  derivation, the S2 cycle guard, the S4
  bin guard, which charges every block from its levels and raises the
  quantizer target of later CTUs after it has had to drop residual, and the frame-bit guard, an upper bound that forces CUs into
  skip or DC intra, or a whole CTU into its inferred split, before a
  picture can pass its cap (alr_md).
- Deblocking, SAO statistics, choice and application, and write-back of the
  reconstruction (alr_lf).
- CABAC with all syntax the encoder produces, one regular bin plus up to
  four bypass bins per cycle, parameter sets, dependent slice segments, NAL
  packing that takes the coder's three bytes a cycle with emulation
  prevention, the AXI4-Stream output and the stream ring with its write-error
  rule and status bit (alr_cabac).
- Column intra refresh: intra-only band CTUs, the refresh limit on every
  reference read with the predictor clamp and the search points left out,
  blocked temporal merge and AMVP entries in the last refreshed column, and
  the band-edge intra modes (alr_fetch, alr_ime, alr_mrg, alr_md and the
  rough intra search).

The encoder runs end to end with SAO, fractional refinement, every
rate-control mode, AQ, ROI maps and column intra refresh. The C reference
model is written from the same specification, including the S2 cycle guard,
the S4 bin guard, the frame-bit guard and column intra refresh, and the
top-level tests compare the stream byte for byte, the decision trace and
ffmpeg's decode of the stream against the reconstruction in memory. Which
tests fail today, and what is not built yet (most of the two-CU overlap in
S2, the speculative 4×4 intra loop and the layout of three units), is in the
Known issues document.

## Measured results

Figures from one `make ci` run in a fresh clone unless the make target says
otherwise. Misses are explained in the Known issues document.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| S0 cycles per CTU, P010, full window reload, read latency 150 | 2,400 | 1,935 | `make test-unit-fetch` |
| S0 cycles per CTU, windows stepping down 1 or 2 rows from CTU to CTU, NV12, read latency 150 without gaps | 2,400 | 2,045 (whole reloads at row starts), 1,750 with rows reused | `make test-top-rows_down_nv12_256x96` |
| S0 cycles per CTU, P010 whole reloads with the memory model at its limit (0.6 beats per cycle, read latency 150), against the slot | 3,200 | 3,033 in S0, MAX_SLOT 3,034 | `make test-top-reload_jump_p010_192x96` |
| S1 integer search cycles per CTU | 2,300 | 2,218 | `make test-unit-ime` |
| S1 rough intra search cycles per CTU | 2,300 | 1,981 | `make test-unit-intra_rough` |
| S2 cycles per CTU, worst of the directed S2 tests | 2,850 | 2,437, an I CTU of N×N CUs; the worst P CTU takes 2,294 | `make test-top-s2_inter_8x8_64x64` |
| S2 cycles per CTU, worst in the unit test (Verilator), against its charge of 2,836 | 2,850 | 2,347 | `make test-unit-md` |
| S3 deblocking, SAO and write-back cycles per CTU | 2,000 | 1,580 under Verilator, 1,542 in the simulator | `make test-unit-lf` |
| S4 cycles per CTU, longest in the unit test | 2,850 | 2,761 under Verilator, 2,477 in the simulator, and no full-rate CTU above the bin guard's bound (least margin 54 and 49 cycles) | `make test-unit-cabac` |
| S4 cycles per CTU, noise at QP −12 in Main 10 | 2,850 | 2,004 | `make test-top-bins_noise_p010_64x64` |
| Longest slot over the top-level tests (MAX_SLOT) | 3,200 | 3,034 in reload_jump_p010_192x96 (read channel at its limit), 3,012 in the next longest (slot_read_gaps_p010_152x96, whose memory leaves gaps between read beats). Five tests run outside the conditions of the target and exceed it: a memory below the read rate that the Search window document asks for (soft_reset_slow_reads_p010_64x64), write stalls of up to 4,000 cycles (write_stalls_64x64) and a full stream ring (ring_only_full_64x64, ring_full_backpressure_64x64, ring_wrap), listed in Known issues | `make test` |
| Worst row latency, read latency 150, 20% output backpressure, 64×256 | 32,000 | 10,595 | `make test-top-latency_64x256` |
| Worst row latency, 1920×1080 at camera pace, read latency 150, 20% backpressure, two pictures | 217,600 | 137,573 (121,636 to 126,833 in the first picture, 137,183 to 137,573 in the second), MAX_SLOT 2,419, every check passing | `make test-top-long_latency_1080p` |
| Longest slot, 1920×1080 noise at QP 4, two pictures | 3,200 | 2,438, every check passing (stream of 1,295,791 bytes and trace equal to the model, decode equal to the reconstruction) | `make test-top-long_throughput_1080p` |
| Top-level simulation speed on the full-size runs, cycles per second of wall clock | none | 5,201 over the throughput run (9,633,134 cycles in 31 minutes) and 5,211 over the latency run (13,590,509 cycles in 43 minutes), run together with `make test` and a layout | `make test-long` |
| CUs at each cycle guard level 0 to 6, over the 129 top-level tests | none above level 2 | 23,832, 1,411, 2,945, 204, 16, 32 and 3,263 (missed: 3,515 CUs above level 2, 10.3% at level 6) | `make test` |
| Inter PUs with the true vector, whole-sample pan (PUs whose true reference block lies inside the picture) | 95% | 100% in pan_whole_128x64 (9 of 9), in the cell texture pans pan_cells_whole_192x96, pan_cells_whole_qp22_192x96 and pan_cells_whole_qp30_192x96 (20 of 20 each) and in the pans that bring new content in at the edges, pan_edge_whole_qp22_192x96, pan_edge_whole_qp26_192x96 and pan_edge_whole_qp30_192x96 (42 of 42, 28 of 28, 29 of 29) | `make test-motion` |
| Inter PUs with the true vector, quarter-sample pan | 95% | 56.0% (47 of 84) in pan_quarter_256x128 (missed, the source moves by bilinear interpolation), none counted in pan_quarter_128x64 (see Known issues) | `make test-motion` |
| Inter PUs with the true vector in each of 256 cell texture pans that bring new content in at the edges, QP 22 to 30, seeds 1 to 8, model alone | 95% in every run | whole-sample 97.9% (4,707 of 4,809), 116 of 128 runs at 95% or more; quarter-sample 98.2% (3,141 of 3,199), 110 of 128 (missed in 30 runs, Known issues) | `make motion-sweep` |
| Inter PUs with the true vector, quarter-sample pan moved by HEVC's filters | 95% | 100% (84 of 84) in pan_hevc_quarter_256x128, in pan_cells_quarter_192x96, pan_cells_quarter_qp22_192x96 and pan_cells_quarter_qp30_192x96 (10 of 10, 12 of 12, 10 of 10) and in pan_edge_quarter_qp22_192x96, pan_edge_quarter_qp26_192x96 and pan_edge_quarter_qp30_192x96 (34 of 34, 16 of 16, 18 of 18), none counted in pan_hevc_quarter_128x64 | `make test-motion` |
| Largest CBR picture after the first, against 1.25 times its budget | 100% | up to 42%, but 127% in rc_cbr_error_idr_4m and 353% in rc_cbr_forced_idr_32x16 (missed), whose forced IDR pictures pass the cap on their parameter sets and slice header alone, and 727% in rc_cbr_reset_idr_64x32 (missed), whose picture after a soft reset the frame-bit guard leaves alone | `make test-rate` |
| Fullest CBR virtual buffer, against one frame | 100% | 0%, but 50% in rc_cbr_error_idr_4m, 308% in rc_cbr_forced_idr_32x16 and 801% in rc_cbr_reset_idr_64x32 (missed) | `make test-rate` |
| Largest capped-VBR picture after the first, against its peak | 100% | 33% | `make test-rate` |
| Top-level tests equal to the model and to ffmpeg's decode, within every target, with no assertion failing | all 129 | 111. Every one of the 129 has its stream, trace and decode equal to the model with no assertion failing. One pan misses the motion target and two pans count no PU, five tests miss the rate target, five the slot target outside its conditions and two the latency check outside its conditions, two noise tests their carry run and one SAO band test its band position (Known issues, Failing tests) | `make test` |
| Model self-checks (model stream decoded by ffmpeg to the model's reconstruction) | all 36 | 36 | `make test-model` |
| Formal proofs passing | all 16 | 16 | `make formal` |
| Mutants killed or shown equivalent, at most two waived | 30 | 28: 23 killed, M06, M20, M23, M30 and M33 shown equivalent (M23 by the equivalence checker under the sequencer's CU start rule); M16 and M27 waived | `make mutants` |
| Line coverage of rtl/, less the exclusions of the Verification document | 90% | 98.0% (11,050 of 11,270), every unit at 96.1% or more | `make coverage` |
| Branch coverage of rtl/, same exclusions | 90% | 98.0% (5,067 of 5,168), every unit at 96.8% or more | `make coverage` |
| Cover points of the test plan hit | all | 320 of 320, with `bin_amp` excluded as unreachable (Verification document, Coverage) | `make coverage` |
| Whole design at the slow corner, synthesis estimate | 2,500 ps | met with 63 ps to spare | `make synth` |
| Registers in the whole design, against half of the 458,000 before the area work | 229,000 | 309,975 (missed) | `make synth` |
| `make ci` in a fresh clone on 8 cores | 30 min | 18.8 min from a cold compiler cache on an otherwise idle machine; 145 min of CPU time in all (219 passed, 0 failed, 25 listed known failures) | `.ci/run` |
| CPU time of the unit testbench builds with coverage, alr_intra_rough, alr_lf and alr_cabac | none | 1.6, 3.6 and 3.5 min, against 32 (in the `make ci` run above), 8.4 and 6.4 before their stimulus went into tables or their model loops were kept rolled | `make test-unit-NAME` |

Both full-size runs were made on the design as it stands (`make test-long
LONG_BUILD=1`), together with long_pan_p010_256x128, and all three pass.

Synthesis of the whole design at the slow corner (`make synth`, ASAP7 RVT
cells with the RAM macros as library cells, each unit kept as a module)
gives the figures below for the design as it stands. Area is in µm² and
includes the macros. It meets the 2,500 ps clock with 63 ps to spare, by
synthesis's own layout estimate, and its latest path lies inside alr_fme's
filter (`u_fme/u_filter.vert_code_q` to `vpart_q`). Synthesis names 16
nets that drive many register pins, such as the copies of the store's bank
rows, and leaves their buffers to layout.

| Unit | Cells | Registers | Macros | Area | Previous run: cells, registers |
|---|---|---|---|---|---|
| alr_ctl | 8,044 | 1,851 | 0 | 1,285 | 8,045, 1,851 |
| alr_fetch | 132,213 | 28,896 | 58 | 91,995 | 132,267, 28,896 |
| alr_ime | 125,594 | 32,543 | 0 | 19,800 | 125,468, 32,543 |
| alr_intra | 317,048 | 35,673 | 5 | 44,630 | 316,678, 35,673 |
| alr_rc | 21,028 | 3,420 | 1 | 6,304 | 20,855, 3,419 |
| alr_fme | 334,942 | 42,577 | 30 | 54,720 | 336,453, 42,577 |
| alr_mrg | 3,141 | 532 | 0 | 418 | 3,038, 532 |
| alr_tq | 538,080 | 52,896 | 128 | 87,069 | 538,951, 52,896 |
| alr_md | 437,674 | 82,563 | 43 | 84,323 | 437,754, 82,518 |
| alr_lf | 147,255 | 23,166 | 28 | 33,863 | 148,531, 23,166 |
| alr_cabac | 31,828 | 5,858 | 0 | 4,517 | 31,750, 5,858 |
| Top level | 796 | 0 | 0 | 113 | 675, 0 |
| Whole design | 2,097,643 | 309,975 | 293 | 429,037 | 2,100,465, 309,929 |

The previous run was made before alr_md weighed the refinement's rate three
times and gave unrefined PUs a merge entry near their integer vector. The other units' RTL did not change between the
two runs, and their small differences come from synthesis itself.

Each unit is also synthesized alone at the start of its layout (`make
pnr-layout-NAME`, as `make synth SYN_TOP=NAME` does), with its input and
output delays at 500 ps. The figures below are from those runs on the RTL
as it stands, with the margin that synthesis leaves after its area recovery.

| Unit alone | Cells | Registers | Macros | Area | Slack |
|---|---|---|---|---|---|
| alr_md | 438,263 | 83,325 | 43 | 84,456 | 66 ps |
| alr_tq | 550,856 | 53,977 | 128 | 88,651 | 50 ps |
| alr_fme | 340,772 | 42,616 | 30 | 55,728 | 18 ps |
| alr_intra | 343,733 | 36,040 | 5 | 47,751 | 8 ps |
| alr_ime | 125,734 | 33,258 | 0 | 20,194 | 22 ps |
| alr_lf | 142,231 | 23,201 | 28 | 33,370 | 73 ps |
| alr_rc | 21,269 | 3,482 | 1 | 6,326 | 2 ps |
| alr_mrg | 2,649 | 532 | 0 | 381 | 85 ps |
| alr_fetch | 133,613 | 29,014 | 58 | 92,122 | 11 ps |
| alr_cabac | 30,780 | 5,879 | 0 | 4,429 | 21 ps |
| alr_ctl | 7,872 | 1,919 | 0 | 1,286 | 39 ps |

## Building and testing

The test command is

```
make ci
```

which runs `lint` (Verilator `-Wall` and slang), `elab` (the whole design read
by synthesis with no latch, loop, undriven or multiply driven net), every unit
and top-level test under Verilator and the simulator, the model's own decode
check, every formal proof, the line, branch and cover point report of the
Verilator runs, and the mutants of the units whose tests pass, all in one
`make -j`. Every job prints its wall-clock and CPU time as it ends. The run
ends with the ten longest jobs and a line `N passed, N failed, N skipped`,
where skipped counts the listed known failures of `dv/known_failures.txt`
that failed exactly the checks their lines name (Verification document,
Known failures). `.ci/run`
installs the distribution's packages it needs, stops when a simulator, proof
tool or solver is missing, and calls it. The Verification document's section
on continuous integration describes the order in which the jobs start.

Other targets: `make test-unit-NAME` (or `make test-unit-NAME-verilator` and
`make test-unit-NAME-sim` for one simulator), `make test-top-NAME`, `make test-long`
(full-size runs, outside CI, with `LONG_BUILD=1` on a testbench build without coverage), `make test-random SEEDS="..."` (more seeds of the
random top-level test, under both simulators), `make test-motion` and `make test-rate` (the motion and
rate targets), `make motion-sweep` (the model alone over 256 cell texture pans), `make mutants` (with `MUTANT_IDS="M13 M16"` for chosen rows),
`make model`, `make model-check`, `make formal` (or `make formal-NAME` for one
proof), `make coverage` (the Verilator tests and the coverage report),
`make synth SYN_TOP=NAME`, and the layout and gate-level targets of the next
section.

The simulator, synthesis, router and equivalence checker are named only in `tools/`, whose README gives their
versions and the step each one runs.

## Place and route

The whole design is more than two million cells, far more than one layout
run takes, so `make pnr` lays out each of the eleven units as its own block,
with its RAM macros, on ASAP7. It runs outside CI, one unit after another on
three cores (`PNR_CORES`). For each unit it synthesizes the unit alone (as
`make synth SYN_TOP=NAME` does), runs the OpenROAD flow on that netlist from
`flow/config.mk` with the constraints of `syn/alr_layout.sdc`, proves the
routed netlist equal to the unit's RTL, and reads the reports with
`flow/check_layout.py`. `make pnr-NAME` does the same for one unit, and
`PNR_UNITS` chooses the units of `make pnr`. Every unit laid out so far was
laid out whole, with the parameters it has in the encoder, and none has
needed a reduced size.

A unit passes when every net is routed, the router reports no DRC violation,
no slew or capacitance limit is broken, setup and hold slack are zero or
more at the slow corner (WC: SS, 0.63 V, 100 °C) and at the fast corner (BC:
FF, 0.77 V, 25 °C), and the equivalence check proves the routed netlist
equal to the RTL. A missing report, a line the script does not know or a
missing figure fails the unit as well.

The equivalence check of alr_ctl and alr_mrg, whose registers all have a
reset, proves that the routed netlist and the RTL give the same outputs from
the reset on. The other units keep datapath registers without a reset, and
synthesis merges two of them where they always take the same value once
written. The RTL can power such a pair up unequal and the netlist cannot,
so these units are proved to the weaker claim that every power-up state of
the routed netlist behaves as some power-up state of the RTL. The stricter
check found a difference on alr_ime's `res_o` while `res_valid_o` was low
and had no answer on alr_rc and alr_cabac. The checks of alr_fetch, alr_lf
and alr_intra also take an unknown value of the RTL, such as a read past
the end of an array, as any value that serves, because without that they
had no answer. alr_intra's check had none with it either, nor had
alr_tq's or alr_fme's (Known issues). The settings and verdicts are in the
tools notes. Where the checker has no answer, `flow/equiv_dsec.py` compares
a netlist with its RTL through Yosys and ABC's `dsec`, from the state that
the reset leaves. It has been run on alr_mrg's synthesized netlist only.

The constraints have one 2,500 ps clock on `clk_i` with 50 ps of
uncertainty for setup and 20 ps for hold. Hold compares two registers on the
same clock edge, which the period jitter does not move, so its uncertainty
covers only on-chip variation and the skew that routing adds to the tree.
Every input but the clock and the reset has a maximum delay of 500 ps and a
minimum of 50 ps, and every output the same. Each unit synchronizes the
release of `rst_ni` itself, in two stages of its own, and `rst_ni` reaches
nothing else in the unit, so the constraints take the port off timing
(`set_false_path`), the one timing exception. The unit's reset tree starts
at the synchronizer's last stage and its release is timed in the unit's own
layout, so no part of the reset net is left to be timed when the units are
put together. The ports face registers of other units that sit on the same
balanced clock tree, so their delays count from the clock's arrival at one
register of the unit (`-reference_pin`), not from the ideal edge at the
clock port. The core is square at 40%
utilization, except for alr_rc, whose 2048x39 RAM is 167 µm tall and gets a
190 µm die.

The flow repairs hold with a margin of 10 ps, which costs alr_ime 1,904 hold
buffers, where a hold uncertainty of 50 ps had cost it 28,310. alr_intra is
repaired with 25 ps. Its RAM macros hang on short branches of the clock
tree, about 290 ps ahead of the registers that take their read data at the
slow corner, and with 10 ps one such path missed hold there by 5.4 ps after
detailed routing. On the same netlist the wider margin took the hold
buffers from 2,014 to 7,218, and the layout of alr_intra as it stands takes
6,893. alr_md is repaired with 40 ps, because with 10 ps the read data of
alr_md_line's RAM missed hold by 20 ps at the slow corner after detailed
routing.

The table gives each unit's figures from its own `make pnr-layout-NAME` and
`make pnr-equiv-NAME` runs on the RTL as it stands, with the layout
constraints and flow settings described above. Cells count every standard
cell but fillers and taps, so they include the flow's buffers, hold buffers
and clock tree. Area is that of those cells and the macros in µm². Slack is
in ps. DRC counts the router's violations after the last iteration. Every
equivalence check runs with eqcheck's control rule off, because the
register at the end of each unit's reset synchronizer finds no partner of
its own in the reference under that rule. The function is proved, but a
glitch on a clock or a reset is not judged (Known issues).

| Unit | Cells | Macros | Area | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Routed netlist equal to RTL | Result |
|---|---|---|---|---|---|---|---|---|---|---|
| alr_ctl | 9,691 | 0 | 1,420 | 228.2 | 17.2 | 1,097.7 | 17.2 | 0 | yes | pass |
| alr_mrg | 3,515 | 0 | 449 | 142.6 | 47.1 | 1,076.5 | 10.9 | 0 | yes | pass |
| alr_rc | 23,350 | 1 | 6,539 | 110.7 | 24.1 | 1,041.8 | 13.5 | 0 | yes, from any power-up of the netlist | pass |
| alr_cabac | 33,798 | 0 | 4,682 | 286.2 | 14.4 | 1,169.0 | 13.8 | 0 | yes, from any power-up of the netlist | pass |
| alr_ime | 136,792 | 0 | 21,139 | 571.1 | 24.5 | 1,300.9 | 8.3 | 0 | yes, from any power-up of the netlist | pass |
| alr_fetch | 165,753 | 58 | 96,605 | 231.9 | 19.7 | 997.6 | 10.0 | 0 | yes, from any power-up of the netlist, with the RTL's x as any value | pass |
| alr_lf | 161,608 | 28 | 35,571 | 183.0 | 26.8 | 951.5 | 8.3 | 0 | yes, from any power-up of the netlist, with the RTL's x as any value | pass |
| alr_intra | 409,564 | 5 | 53,111 | 340.3 | 5.9 | 1,373.6 | 19.3 | 0 | no answer in 30 minutes, from any power-up of the netlist, with the RTL's x as any value | fails on the equivalence check |
| alr_fme | 420,391 | 30 | 62,106 | 257.7 | 22.8 | 964.6 | 9.3 | 0 | no answer in 30 minutes, from any power-up of the netlist, with the RTL's x as any value | fails on the equivalence check |
| alr_tq | 611,591 | 128 | 95,554 | 153.5 | 41.6 | 1,066.4 | 9.0 | 0 | not run on this layout (no answer in its hour at 14.3 GB on the previous one) | fails on the equivalence check |
| alr_md | 598,202 | 43 | 98,847 | 51.3 | 5.9 | 899.1 | 35.4 | 0 | yes, from any power-up of the netlist, with the RTL's x as any value | pass |

Every layout ran to the end at the first try, two or three at a time on
three cores each (two for alr_ctl, alr_cabac, alr_fetch and alr_lf) beside
the simulations of the same day. alr_md was laid out again on three cores
after its refinement came to weigh the rate three times and its unrefined
PUs to take a merge entry near their integer vector, and took 13 minutes
from the netlist to GDS at a peak of 7.6 GB, and its equivalence check 11
minutes. The other units' figures are from their layouts of the design
before that change, which left their RTL as it was. In the earlier run, alr_tq took 16 minutes and 8.1 GB, alr_intra 12
minutes and 6.7 GB, alr_fme 11 minutes and 6.5 GB, alr_fetch 6 minutes,
alr_lf 5 and the others 2 or less. The intermediate databases of the eleven
layouts take about 65 GB of disk until they are removed.

Two gate-level targets run the netlist of the whole design from `make synth`
in the event simulator. `make gate-reset` starts it from unknown values with
idle inputs, releases the reset and checks that every handshake output and
the interrupt are known in the 64 cycles after the synchronizers let go.
`make gate-top` runs one top-level test (`GATE_TEST`, by default
main_nv12_32x32, an IDR and a P picture of one CTU each) on the same netlist
under the top-level testbench. The stream is compared byte for byte with the
model's, and ffmpeg's decode of it with the reconstruction in memory. The
decision trace is not compared at gate level. The testbench's trace probe
reads nets inside the top level that the netlist does not keep under their
RTL names, so the gate-level build (`ALR_GATE_LEVEL`) ties the probe off and
leaves out the slot monitor beside it.

Both targets pass on the netlist of the design as it stands (2,097,643
cells, 309,975 registers). `make gate-top` simulated the 15,421 cycles of
main_nv12_32x32 in 71 s in all.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | The design, one folder per unit, with `alr_venc.f` as the file list |
| `dv/` | Testbenches, the C reference model, top-level tests and mutants |
| `doc/` | Specification in reStructuredText, starting with the Interface specification |
| `syn/` | Timing constraints of synthesis and layout |
| `flow/` | Layout configuration, its sign-off hook and the script that reads the reports |
| `formal/` | Proof harnesses |
| `sw/` | Register header |
| `tools/` | Tool-specific make include and notes |
