# Firth-J2K

Firth-J2K is an eight-channel JPEG 2000 Part 1 encoder block in SystemVerilog.
It reads planar frames from DRAM and writes rate-controlled codestreams into
per-channel output rings, with reversible 5/3 and irreversible 9/7 wavelets to
five levels, six pass-parallel block coders and per-channel byte budgets. It
has one 575 MHz clock, a 32-bit AXI4-Lite register slave, one 128-bit AXI4
master and one interrupt per channel.

```
 AXI4-Lite --> fj_csr --> irq[7:0]
                 | frame contexts, events, completions
   fj_sched  (admission, slots, dispatch, scratch reservations)
      |
 fj_ingest -> fj_dwt -> fj_cbuild spill -------> coefficient scratch
                        fj_cbuild read-back <--- coefficient scratch
                              |  fj_rdest (statistics, pass decision)
                         24 block slots
                              |
                     fj_t1 + fj_mq  x6 ------> coded scratch, block records
                                                |
                     fj_rate -> fj_t2 -> fj_out --> output rings
 Every DRAM access goes through fj_mem to the one AXI4 master.
```

## Status

All eleven units are built and connected in fj_top. A frame goes from its
descriptor to a committed codestream in the channel's output ring, with its
completion entry and interrupt, on up to eight channels at once. Both paths
run end to end: the reversible 5/3 with RCT, and the irreversible 9/7 with
ICT, the dead-zone quantizer with per-subband steps and the subband weights in
pass selection and rate control. The block writes all five progression
orders, 4:2:2, up to four layers, precincts down to one sample and tile-parts.
Rate control fills the bytes that whole passes leave with a second cut bin at
exact block costs, and a slot is given back at its block's last coefficient
fetch, with blocks named by tags. In the top-level tests every codestream
matches the reference model byte for byte, ffmpeg decodes lossless frames
back to the input exactly and 9/7 frames to within 0.1 dB PSNR of the
model's reconstruction, and no codestream exceeds its budget.

The rate and quality targets are met on the means in the model, which the
RTL matches. The throughput target is missed with two frames per channel
(1.654 samples per cycle, limited by the front end), and the fairness target
is missed at the top level although the scheduler's own test meets it.
Synthesis of the whole design meets 575 MHz by 47 ps with the units kept as
modules. All twelve layout units route clean, meet setup and hold at both
corners under the port budgets and are proved equal to their RTL. The whole
block's synthesized netlist passes the short top-level case at gate level.
[doc/known_issues.rst](doc/known_issues.rst) lists every missing feature,
failing test and missed target, and which long runs were made on which
build.

| Unit | Built | Own test |
| --- | --- | --- |
| fj_csr | complete | `csr_unit` |
| fj_mem | complete, write clients hold a whole burst before its address | `mem_unit` |
| fj_sched | complete, slots freed at the last fetch, 30 block tags, precinct geometry | `sched_unit`, `sched_walker`, `sched_fairness`, `make formal` |
| fj_ingest | every format, RCT and fixed-point ICT | `ingest_unit`, `ingest_throughput` |
| fj_dwt | 5/3 and 9/7, zero to five levels, CLIP on 9/7 saturation, tile-end flush overlapped | `dwt_unit`, `dwt_rate` |
| fj_cbuild | reversible and dead-zone quantizers, spill, read-back, slots, blocks clipped to precincts | `cbuild_unit`, `frontend_chain` |
| fj_rdest | complete, subband weights | `rdest_unit` |
| fj_t1, fj_mq | complete, next job taken while the last one drains, last-fetch report | `coder_unit`, `engine_unit`, `coder_small_buffer`, `coder_throughput`, `coder_gap` |
| fj_rate | complete, second cut bin with exact block costs, subband weights, tile-parts, CLIP | `rate_unit` |
| fj_t2 | five orders, four layers, small precincts, tile-parts | `t2_unit` |
| fj_out | complete, tile-parts | `out_unit` |

The top-level tests (`top_short`, `top_lossless`, `top_corners`, `top_trim`,
`top_lossy*`, the `multi_*` and the `perf_*` tests) program the block
through its registers only. CI runs their short cases, and the long ones run
with `make test-full`.

## Measured results

| Figure | Value | Make target |
| --- | --- | --- |
| DRAM port, no backpressure | 1.000 beats per cycle each way | `make test TESTS=mem_unit` |
| DRAM port, one read client stopped | the others 1.000 read and 1.000 write beats per cycle | `make test TESTS=mem_unit` |
| Ingest, two 512x288 three-component tiles, latency up to 400 | 1.998 samples per cycle | `make test TESTS=ingest_throughput` |
| Front end into the wavelet transform, same tiles, spill included | 1.992 (5/3) and 1.986 (9/7 with ICT and quantizer) samples per cycle (target 1.9) | `make test TESTS=frontend_throughput` |
| Wavelet transform, 5/3, 512x288 three components, five levels | 1.989 samples per cycle | `make test TESTS=dwt_unit` |
| Wavelet transform, 128-wide mono tiles, five levels | 1.998 (5/3 and 9/7) samples per cycle | `make test TESTS=dwt_rate` |
| Wavelet transform, four 128x96 three-component tiles back to back | 2.000 (5/3) and 1.987 (9/7) samples per cycle | `make test TESTS=dwt_rate` |
| 9/7 coefficients against double-precision lifting, 8 to 12 bits, worst per level 0 to 5 | 0.000, 0.783, 1.011, 0.831, 0.804 and 0.716 LSB (target 2) | `make test TESTS=dwt_unit` (seed 1) |
| 9/7 coefficients at the top level, one frame of each kind | within 1 LSB (target 2) | `make test-full TESTS=top_lossy_targets` (seed 1) |
| Slot fill from DRAM at 400-cycle latency, one and two channels | 1.94 and 3.82 coefficients per cycle | `make test TESTS=cbuild_unit` |
| MQ engine with two or more busy passes | one decision every cycle | `make test TESTS=engine_unit` |
| Block coder, lossless 16-plane 64x64 blocks | 99.1% of the engines' bound | `make test TESTS=coder_throughput` |
| Block coder, top three planes and 10:1 pass mix | 95.5% and 98.5% of the bound | `make test TESTS=coder_throughput` |
| Start of a coder's next job after the last coefficient | 2.9 cycles on average, 10 at most (bound 16) | `make test TESTS=coder_gap` |
| Dispatch shares, weights 1:1:2:2:4:4:8:8, every 256-block window | worst 2.53% off (target 5%) | `make test TESTS=sched_fairness` |
| Coder engine cycles at the top level, same weights, every 256-block window | worst 8.63% off (target 5%) | `make test-full TESTS=perf_fairness` |
| Rate decision, three components, 400-cycle latency | 183 to 197 cycles per block over the three reads of a trimmed frame | `make test TESTS=rate_unit` |
| Packet builder | 11.9 to 12.0 bytes per cycle, 67 header cycles per 64x64 block | `make test TESTS=t2_unit` |
| Output stage | 16.0 bytes per cycle | `make test TESTS=out_unit` |
| ffmpeg against the model's reconstruction, 55 model codestreams of 9/7 frames | within 0.026 dB | `make test TESTS=top_lossy_model` |
| Whole block, four 9/7 channels, five levels, 10:1, common slot cap 2, each channel coding the two test frames perlin_128x96_rgb8 (8-bit) and flatdev_128x96_rgb12 (12-bit), first push to last completion | 1.654 input samples per cycle, target 1.75 | `make test-full TESTS=perf_lossy4` |
| Read-back waiting for a slot in the same run | 45.3% of the run | `make test-full TESTS=perf_lossy4` |
| Whole block, one 5/3 channel | 1.232 input samples per cycle | `make test-full TESTS=perf_lossless1` |
| Fill at 10:1 after the threshold settles, small test frames (model) | 97.09% on average (target 97%) | `make test TESTS=top_lossy_model RUN_ARGS=+figures=1` |
| Fill at 10:1, 352x288 and 512x288 test frames (model) | 98.81% on average | `make test TESTS=top_lossy_model RUN_ARGS=+figures=large` |
| Fill at 10:1, the 29 frames of the whole test set that have more to code than their budget (model) | 97.34% on average | `make test TESTS=top_lossy_model RUN_ARGS=+figures=all` |
| Fill at 10:1 after the threshold settles, the eight small test frames of the figures (RTL, byte-equal with the model) | 97.09% on average, 95.45 to 98.86% per frame | `make test-full TESTS=top_lossy_targets` |
| Noise tile beside a flat tile at 10:1, RTL byte-equal with the model | 98.57% fill | `make test-full TESTS=top_lossy_tiles` |
| PSNR below the post-compression optimum at 4:1, 10:1 and 20:1, large test frames | 0.07, 0.18 and 0.11 dB on average (target 0.5) | `make test TESTS=top_lossy_model RUN_ARGS=+figures=large` |
| Other channels' latency beside a pure-noise channel and a held-full ring, against the run in which that channel codes flat frames of the same size into a free ring | 5/3 frames +1.1% and -0.9%, 9/7 frames +1.9% and -0.3% (limit +10%) | `make test-full TESTS=multi_isolation` |
| Whole design at the slow corner, 575 MHz | +47 ps worst slack, 2,511,870 cells, 653,723 registers, 580,211 um² | `make synth` |

The fill and quality figures come from the model, whose codestreams the RTL
matched in every top-level run. [doc/known_issues.rst](doc/known_issues.rst)
says which build each long run used.

### Area

Cells, registers and RAM macros per unit from `make synth`, with the units
kept as modules (cells include the macros).

| Unit | Cells | Registers | Macros | Macro bits |
| --- | --- | --- | --- | --- |
| fj_csr | 92,120 | 26,465 | 4 | 32,768 |
| fj_mem | 17,671 | 4,734 | 0 | 0 |
| fj_ingest | 24,566 | 6,285 | 12 | 98,304 |
| fj_dwt | 369,872 | 105,660 | 70 | 1,447,424 |
| fj_cbuild | 176,320 | 51,807 | 52 | 2,416,640 |
| fj_sched | 147,251 | 30,457 | 3 | 24,576 |
| fj_rdest | 72,312 | 23,804 | 0 | 0 |
| fj_t1 | 379,965 | 98,271 | 0 | 0 |
| fj_mq | 641,628 | 176,188 | 12 | 958,464 |
| fj_rate | 507,855 | 107,217 | 24 | 114,688 |
| fj_t2 | 56,418 | 14,792 | 60 | 464,640 |
| fj_out | 25,816 | 8,043 | 0 | 0 |
| top glue | 76 | 0 | 0 | 0 |
| total | 2,511,870 | 653,723 | 237 | 5,557,504 |

### Place and route

`make pnr` lays out each unit on ASAP7 at 575 MHz, at the slow (WC) and fast
(BC) corners, checks its reports and proves its routed netlist equal to the
RTL. fj_dwt and fj_rate are too large for one run of the flow, so the first
level of the wavelet cascade (`fj_dwt_level`) and one of the eight hull
engines of rate control (`fj_rate_hull`) stand for them. One coder of each of
fj_t1 and fj_mq stands for the six. Slacks are in ps, and each row comes from
`make pnr PNR_UNITS=<unit>`.

| Unit | RTL | Cells | Area (um²) | WC setup | WC hold | BC setup | BC hold | Equivalence | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| fj_mem | 24e958c | 28,841 | 3,547 | 109.4 | 49.8 | 175.0 | 4.8 | proved | pass |
| fj_out | aee1ebc | 43,041 | 5,675 | 52.2 | 42.2 | 189.1 | 4.1 | proved | pass |
| fj_ingest | aee1ebc | 44,220 | 8,866 | 60.6 | 50.3 | 144.7 | 0.9 | proved | pass |
| fj_rate_hull | 76a2fc7 | 71,840 | 9,420 | 149.1 | 55.4 | 379.2 | 5.5 | proved | pass |
| fj_t1_coder | 76a2fc7 | 92,746 | 12,153 | 262.1 | 41.3 | 557.9 | 3.8 | proved | pass |
| fj_t2 | 24e958c | 92,759 | 27,712 | 71.6 | 30.2 | 161.4 | 5.6 | proved | pass |
| fj_dwt_level | 24e958c | 109,722 | 53,078 | 42.6 | 16.7 | 208.5 | 0.6 | proved | pass |
| fj_rdest | 76a2fc7 | 126,571 | 17,010 | 120.5 | 35.6 | 169.5 | 2.9 | proved | pass |
| fj_csr | 76a2fc7 | 148,066 | 20,426 | 40.3 | 59.9 | 129.8 | 6.1 | proved | pass |
| fj_mq_coder | 76a2fc7 | 174,086 | 28,612 | 59.3 | 56.5 | 199.2 | 3.9 | proved | pass |
| fj_sched | aee1ebc | 206,835 | 27,280 | 29.6 | 54.3 | 112.4 | 4.7 | proved | pass |
| fj_cbuild | 76a2fc7 | 369,624 | 144,335 | 17.9 | 48.2 | 111.7 | 3.3 | proved | pass |

The RTL column names the commit that each layout ran on, and the RTL of
every unit at that commit is the same as on this revision (24e958c added
the write stage of fj_t2's tag trees). fj_dwt_level meets hold at BC by
0.6 ps with a further hold repair of its own.
[doc/verification.rst](doc/verification.rst) gives each run and each miss.

Every port of a unit is timed against a budget on a virtual clock, and the
budgets of the two sides of each boundary add up to the cycle less the
uncertainty, so a path between units is met when both of its parts are.
When every unit passes, the block therefore meets its timing at both
corners, on three assumptions. The top must match the clock insertion delay
of every unit at both corners to within the uncertainty, and the units must
abut with their pins facing, because the budgets leave no time for a wire
between them. The parts that are not laid out (the rest of fj_dwt and
fj_rate, and fj_mq's write arbiter) must meet the same budgets, and only the
whole-design synthesis times them, at the slow corner.

`make pnr-gate` runs the whole block's synthesized netlist from X in the
four-state simulator. On this revision's netlist `reset_idle` passes with
every control output known after reset, and `top_short` runs its short case
(39,822 cycles, a refused frame, a 5/3 frame byte-equal with the model, a
reset with a frame in flight and the frame again) and passes.

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make lint test coverage-report cover-points elab formal mutants COVERAGE=1
```

`.ci/run` calls these targets one at a time, so that every step runs and is
timed even after a failure. `lint` checks that every RTL file is unchanged by
Verible's formatter, then runs Verilator `-Wall` and slang on the shipped file
list `rtl/fj_top.f`. `test` builds one Verilator model for each
test bench and runs every test on fixed seeds, each seed from its own random
start state, with every bound checker on, and runs one short case of each test
bench in the four-state simulator from an all-X start. It ends with one line
`N passed, N failed`. With `COVERAGE=1` the Verilator models also count lines,
branches and the test plan's cover points. `coverage-report` merges the counts
of every run and fails below 90% of the lines or branches of `rtl/`, and
`cover-points` fails on a cover point of the test plan never hit (`make
coverage` runs the tests and both checks). `elab` elaborates the whole design
in synthesis and refuses latches, combinational loops, undriven and multiply
driven nets. `formal` runs the SymbiYosys proofs of the scheduler. `mutants`
applies the deliberate faults of `dv/mutants/mutants.tsv` to copies of the RTL
and runs their catching tests, taking the unchanged runs' verdicts from
`test`. Every test, the mutants' included, ends a hang at its cycle watchdog,
which is set to about twice what its longest seed needs.

`.ci/run` prints the wall time and CPU minutes of each step and ends with one
line `N passed, N failed` over the steps. A step listed as `make:<step>` in
`dv/tests/expected_failures.txt` is a known failing check, shown as XFAIL when
every failure line it prints matches the entry's check.
CI aims at half an hour on eight cores and must finish within 100 minutes on
two. `.ci/run` from a clean clone with an empty HOME and a cold compiler cache
took 37.7 minutes and 74 CPU minutes on two cores (`taskset -c 0,1`, e34ae94,
with other work on the rest of the machine): lint 0.6 minutes, test 28.5
minutes and 57 CPU minutes (118 passed), coverage-report and cover-points
a few seconds each (99.0% of lines, 97.6% of branches, every plan cover point
hit), elab 2 seconds, formal 0.5 minutes and mutants 8.1 minutes and 16 CPU
minutes (39 killed, M011 and M033 waived as equivalent). Most of the CPU time
goes into compiling the Verilator models and into the Verilator runs, and
doc/verification.rst gives the budget a new CI test must keep to.

Outside CI, `make test-full` runs the long whole-block tests, `make test-long`
the four-state cases at full length and from a random start, `make formal` the
proofs, `make synth` synthesizes and times the whole design, `make pnr` lays
out and proves each unit, and `make pnr-gate` runs the synthesized netlist in
the four-state simulator. The tools,
their versions and which of them runs each step are listed in
[tools/README.rst](tools/README.rst).

## Layout

| Folder | Content |
| --- | --- |
| `rtl/` | the RTL, one folder per unit, with `.f` file lists and bound checkers in `sva/` |
| `dv/` | C++ harness, reference model, tests, test frames, mutant table |
| `doc/` | interface specification, architecture, design review, verification, known issues |
| `regs/` | the register map, which generates `sw/include/fj_regs.h`, `rtl/pkg/fj_regs_pkg.sv` and `doc/registers.rst` |
| `syn/` | timing constraints of synthesis |
| `pnr/` | layout flow settings, unit constraints and the report checker |
| `tools/` | commands and notes of the team's synthesis, simulation, layout and equivalence tools |
