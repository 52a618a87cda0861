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
pass selection and rate control. In the top-level tests every codestream
matches the reference model byte for byte, ffmpeg decodes lossless frames
back to the input exactly and 9/7 frames to within 0.1 dB PSNR of the model's
reconstruction, and no codestream exceeds its budget. The packet builder
writes all five progression orders, up to four layers and tile-parts, but at
the top level RLCP and RPCL frames with tile-parts still differ from the
model.

Precincts smaller than the default are built in the packet builder but
refused with CONFIG by the block, because the block geometry of fj_cbuild and
fj_sched does not clip code-blocks to precincts yet. The throughput, rate and
quality targets are missed, and CLIP is not reported in the completion entry.
[doc/known_issues.rst](doc/known_issues.rst) lists every missing feature,
failing test and missed target, and which long runs were made on which build.

| Unit | Built | Own test |
| --- | --- | --- |
| fj_csr | complete | `csr_unit` |
| fj_mem | complete | `mem_unit` |
| fj_sched | complete | `sched_unit`, `sched_fairness`, `make formal` |
| fj_ingest | every format, RCT and fixed-point ICT | `ingest_unit`, `ingest_throughput` |
| fj_dwt | 5/3 and 9/7, zero to five levels, CLIP on 9/7 saturation | `dwt_unit`, `dwt_rate` |
| fj_cbuild | reversible and dead-zone quantizers, spill, read-back, slots | `cbuild_unit`, `frontend_chain` |
| fj_rdest | complete, subband weights | `rdest_unit` |
| fj_t1, fj_mq | complete, next job taken while the last one drains | `coder_unit`, `engine_unit`, `coder_small_buffer`, `coder_throughput`, `coder_gap` |
| fj_rate | complete, subband weights and tile-parts | `rate_unit` |
| fj_t2 | five orders, four layers, small precincts, tile-parts | `t2_unit` |
| fj_out | complete, tile-parts | `out_unit` |

The top-level tests (`top_short`, `top_lossless`, `top_corners`, `top_trim`,
`top_lossy`, `top_lossy_targets` and the `multi_*` tests) program the block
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
| Wavelet transform, 128-wide mono tiles, five levels | 1.921 (5/3) and 1.914 (9/7) samples per cycle | `make test TESTS=dwt_rate` |
| 9/7 coefficients against double-precision lifting, 8 to 12 bits, worst per level 0 to 5 | 0.000, 0.783, 1.011, 0.831, 0.804 and 0.716 LSB (target 2) | `make test TESTS=dwt_unit` (seed 1) |
| 9/7 coefficients at the top level, one frame of each kind | within 1 LSB (target 2) | `make test-full TESTS=top_lossy_targets` (seed 1) |
| Slot fill from DRAM at 400-cycle latency, one and two channels | 1.94 and 3.82 coefficients per cycle | `make test TESTS=cbuild_unit` |
| MQ engine with two or more busy passes | one decision every cycle | `make test TESTS=engine_unit` |
| Block coder, lossless 16-plane 64x64 blocks | 99.3% of the engines' bound | `make test TESTS=coder_throughput` |
| Block coder, top three planes and 10:1 pass mix | 95.1% and 98.3% of the bound | `make test TESTS=coder_throughput` |
| Start of a coder's next job after the last coefficient | 2.8 cycles on average, 5 at most (bound 16) | `make test TESTS=coder_gap` |
| Dispatch shares, weights 1:1:2:2:4:4:8:8, every 256-block window | worst 3.06% off (target 5%) | `make test TESTS=sched_fairness` |
| Rate decision, three components, 400-cycle latency | 95.6 to 97.6 cycles per block | `make test TESTS=rate_unit` |
| Packet builder | 11.9 to 12.0 bytes per cycle, 67 header cycles per 64x64 block | `make test TESTS=t2_unit` |
| Output stage | 16.0 bytes per cycle | `make test TESTS=out_unit` |
| ffmpeg against the model's reconstruction, 55 model codestreams of 9/7 frames | within 0.026 dB | `make test TESTS=top_lossy_model` |
| Whole block, four 9/7 channels, 128x96 frames, five levels, 10:1 | 1.450 input samples per cycle with two frames per channel, 1.676 with four frames and a common slot cap of 8 (target 1.75) | `make test-full TESTS=perf_lossy4` |
| Whole block, four 5/3 channels, same frames | 1.534 input samples per cycle | `make test-full TESTS=perf_lossless4` |
| Whole block, one 5/3 channel | 0.853 input samples per cycle | `make test-full TESTS=perf_lossless1` |

The throughput figures of the whole block come from runs whose every
codestream was checked against the model. Some of them, and the rate,
quality, isolation and fairness figures, were measured on builds from before
the last changes of this revision; [doc/known_issues.rst](doc/known_issues.rst)
says which. Synthesis of the whole design misses 575 MHz at the slow corner by
121 ps (`make synth`).

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make lint test elab mutants
```

`lint` runs Verilator `-Wall` and slang on the shipped file list
`rtl/fj_top.f`. `test` builds one Verilator model for each test bench and
runs every test on fixed seeds, each seed from its own random start state,
with every bound checker on, and runs one short case of each test bench in
the four-state simulator from an all-X start. It ends with one line
`N passed, N failed`. `elab` elaborates the whole design in synthesis and
refuses latches, combinational loops, undriven and multiply driven nets.
`mutants` applies the deliberate faults of `dv/mutants/mutants.tsv` to copies
of the RTL and runs their catching tests.

`.ci/run` prints the wall time and CPU minutes of each step. CI aims at ten
minutes on eight cores and must finish within an hour on two. One run from a
clean clone on two cores of a shared machine (load 9 to 13) took 66.5
minutes: lint 1 minute, test 45, elab 3 seconds and mutants 20, with 96 CPU
minutes in all, before the top-level tests of 9/7 frames and eight channels
joined. A run from a clean clone of the final revision on eight cores (load 5
to 11) took 15 minutes: lint 1 minute, test 11, elab 6 seconds and mutants
3.5, with 92 CPU minutes in all. Most of the CPU time goes into compiling the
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
