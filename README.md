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
In the top-level tests every codestream matches the reference model byte for
byte, ffmpeg decodes lossless frames back to the input exactly and 9/7 frames
to within 0.1 dB PSNR of the model's reconstruction, and no codestream exceeds
its budget.

The throughput target is met with four frames per channel and missed with
two, the fairness target is missed at the top level although the dispatch
shares meet it in the scheduler's own test, the rate target is missed on the
small test frames, and synthesis of the whole design misses 575 MHz by 79 to
155 ps. [doc/known_issues.rst](doc/known_issues.rst) lists every missing
feature, failing test and missed target, and which long runs were made on
which build.

| Unit | Built | Own test |
| --- | --- | --- |
| fj_csr | complete | `csr_unit` |
| fj_mem | complete | `mem_unit` |
| fj_sched | complete, two jobs per coder, precinct geometry | `sched_unit`, `sched_walker`, `sched_fairness`, `make formal` |
| fj_ingest | every format, RCT and fixed-point ICT | `ingest_unit`, `ingest_throughput` |
| fj_dwt | 5/3 and 9/7, zero to five levels, CLIP on 9/7 saturation, tile-end flush overlapped | `dwt_unit`, `dwt_rate` |
| fj_cbuild | reversible and dead-zone quantizers, spill, read-back, slots, blocks clipped to precincts | `cbuild_unit`, `frontend_chain` |
| fj_rdest | complete, subband weights | `rdest_unit` |
| fj_t1, fj_mq | complete, next job taken while the last one drains | `coder_unit`, `engine_unit`, `coder_small_buffer`, `coder_throughput`, `coder_gap` |
| fj_rate | complete, subband weights, tile-parts, CLIP | `rate_unit` |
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
| Front end into the wavelet transform, same tiles, spill included | 1.973 (5/3) and 1.954 (9/7 with ICT and quantizer) samples per cycle (target 1.9) | `make test TESTS=frontend_throughput` |
| Wavelet transform, 5/3, 512x288 three components, five levels | 1.989 samples per cycle | `make test TESTS=dwt_unit` |
| Wavelet transform, 128-wide mono tiles, five levels | 1.998 (5/3 and 9/7) samples per cycle | `make test TESTS=dwt_rate` |
| Wavelet transform, four 128x96 three-component tiles back to back | 2.000 (5/3) and 1.987 (9/7) samples per cycle | `make test TESTS=dwt_rate` |
| 9/7 coefficients against double-precision lifting, 8 to 12 bits, worst per level 0 to 5 | 0.000, 0.783, 1.011, 0.831, 0.804 and 0.716 LSB (target 2) | `make test TESTS=dwt_unit` (seed 1) |
| 9/7 coefficients at the top level, one frame of each kind | within 1 LSB (target 2) | `make test-full TESTS=top_lossy_targets` (seed 1) |
| Slot fill from DRAM at 400-cycle latency, one and two channels | 1.94 and 3.82 coefficients per cycle | `make test TESTS=cbuild_unit` |
| MQ engine with two or more busy passes | one decision every cycle | `make test TESTS=engine_unit` |
| Block coder, lossless 16-plane 64x64 blocks | 99.3% of the engines' bound | `make test TESTS=coder_throughput` |
| Block coder, top three planes and 10:1 pass mix | 95.1% and 98.3% of the bound | `make test TESTS=coder_throughput` |
| Start of a coder's next job after the last coefficient | 2.8 cycles on average, 5 at most (bound 16) | `make test TESTS=coder_gap` |
| Dispatch shares, weights 1:1:2:2:4:4:8:8, every 256-block window | worst 2.70% off (target 5%) | `make test TESTS=sched_fairness` |
| Coder engine cycles at the top level, same weights, every 256-block window | worst 8.94% off (target 5%) | `make test-full TESTS=perf_fairness` |
| Rate decision, three components, 400-cycle latency | 95.6 to 97.6 cycles per block before the last timing work, which added 24 to 25% to the test's cycles | `make test TESTS=rate_unit` |
| Packet builder | 11.9 to 12.0 bytes per cycle, 67 header cycles per 64x64 block | `make test TESTS=t2_unit` |
| Output stage | 16.0 bytes per cycle | `make test TESTS=out_unit` |
| ffmpeg against the model's reconstruction, 55 model codestreams of 9/7 frames | within 0.026 dB | `make test TESTS=top_lossy_model` |
| Whole block, four 9/7 channels, 128x96 frames, five levels, 10:1 | 1.586 input samples per cycle with two frames per channel and a common slot cap of 2, 1.775 with four frames and the reset cap of 8 (target 1.75) | `make test-full TESTS=perf_lossy4` |
| Whole block, one 5/3 channel | 1.231 input samples per cycle | `make test-full TESTS=perf_lossless1` |
| Fill at 10:1 after the threshold settles, 352x288 and 512x288 test frames (model, matched byte for byte by the RTL) | 98.40% on average (target 97%) | `make test TESTS=top_lossy_model RUN_ARGS=+figures=large` |
| PSNR below the post-compression optimum at 4:1, 10:1 and 20:1, same frames | 0.07, 0.11 and 0.11 dB on average (target 0.5) | `make test TESTS=top_lossy_model RUN_ARGS=+figures=large` |
| Other channels' latency beside a pure-noise channel and a held-full ring | -3.3% and +2.0% (limit +10%) | `make test-full TESTS=multi_isolation` |

The throughput and fairness figures of the whole block come from runs whose
every codestream was checked against the model, on 656fac8. The isolation
figure was measured on an earlier working tree of this revision, and the fill
and quality figures come from the model, whose codestreams the RTL matched in
every top-level run; [doc/known_issues.rst](doc/known_issues.rst) says which
build each long run used. Synthesis of the whole design misses 575 MHz at the
slow corner by 79 ps at best (`make synth`).

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make lint test coverage-report cover-points elab formal mutants COVERAGE=1
```

`.ci/run` calls these targets one at a time, so that every step runs and is
timed even after a failure. `lint` runs Verilator `-Wall` and slang on the
shipped file list `rtl/fj_top.f`. `test` builds one Verilator model for each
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
and runs their catching tests.

`.ci/run` prints the wall time and CPU minutes of each step and ends with one
line `N passed, N failed` over the steps. A step listed as `make:<step>` in
`dv/tests/expected_failures.txt` is a known failing check, shown as XFAIL.
CI aims at half an hour on eight cores and must finish within an hour on two.
The last run of `.ci/run` from a clean clone (a4f92a8, eight cores, with a
second run of the flow on the same machine for its first 25 minutes) took 1
minute for lint, 19.6 minutes and 132 CPU minutes for test, 4 seconds each for
coverage-report and cover-points, 5 seconds for elab and 3.2 minutes for
formal, all passing. Its mutants step was stopped after 27 minutes, because
M039 ran into the wall-clock limit under t2_unit's cycle limit of 20,000,000;
with the limit at 3,000,000 (02a1c60) the watchdog kills M039, and every other
row was killed or is waived. On two cores the flow would take well over an
hour (see the known issues). Most of the CPU time goes into compiling the
Verilator models and into the Verilator runs.

Outside CI, `make test-full` runs the long whole-block tests, `make test-long`
the four-state cases at full length and from a random start, `make formal` the
proofs, and `make synth` synthesizes and times the whole design. The tools,
their versions and which of them runs each step are listed in
[tools/README.rst](tools/README.rst).

## Layout

| Folder | Content |
| --- | --- |
| `rtl/` | the RTL, one folder per unit, with `.f` file lists and bound checkers in `sva/` |
| `dv/` | C++ harness, reference model, tests, test frames, mutant table |
| `doc/` | interface specification, architecture, design review, verification, known issues |
| `regs/` | the register map, which generates `sw/include/fj_regs.h`, `rtl/pkg/fj_regs_pkg.sv` and `doc/registers.rst` |
| `syn/` | timing constraints |
| `tools/` | commands and notes of the team's synthesis, simulation, layout and equivalence tools |
