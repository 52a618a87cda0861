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
completion entry and interrupt. The lossless path (5/3, RCT or one component,
8 to 12 bits, one layer, LRCP) runs end to end: in the top-level tests every
codestream matches the reference model byte for byte, ffmpeg decodes it back
to the input exactly, and a budget is met by trimming whole passes in slope
order. The packet builder also writes the other four progression orders and
up to four layers, which its unit test checks against the model but the
top-level tests do not run yet. The top-level tests run one channel.

The irreversible path is not complete. fj_dwt has the 9/7 wavelet, but the
dead-zone quantizer and the subband weights are not built, so a 9/7 frame
does not yet give a correct codestream. Precincts smaller than the default are
refused with CONFIG. [doc/known_issues.rst](doc/known_issues.rst) lists every
missing feature, failing test and missed target.

| Unit | Built | Own test |
| --- | --- | --- |
| fj_csr | complete | `csr_unit` |
| fj_mem | complete | `mem_unit` |
| fj_sched | complete | `sched_unit`, `sched_fairness`, `make formal` |
| fj_ingest | every format, RCT and fixed-point ICT | `ingest_unit`, `ingest_throughput` |
| fj_dwt | 5/3 and 9/7, zero to five levels | `dwt_unit` |
| fj_cbuild | reversible quantizer, spill, read-back, slots | `cbuild_unit`, `frontend_chain` |
| fj_rdest | complete for the reversible path | `rdest_unit` |
| fj_t1, fj_mq | complete | `coder_unit`, `engine_unit`, `coder_small_buffer`, `coder_throughput`, `coder_gap` (failing) |
| fj_rate | complete | `rate_unit` |
| fj_t2 | five orders, four layers, default precincts | `t2_unit` |
| fj_out | complete, one tile-part per tile | `out_unit` |

The top-level tests `top_short`, `top_lossless`, `top_corners` and
`top_trim` program the block through its registers only and check every
codestream against the model and ffmpeg. The long ones run outside CI, and
not every seed of them has been run, see the known issues.

## Measured results

| Figure | Value | Make target |
| --- | --- | --- |
| DRAM port, no backpressure | 1.000 beats per cycle each way | `make test TESTS=mem_unit` |
| DRAM port, one read client stopped | the others 1.000 read and 1.000 write beats per cycle | `make test TESTS=mem_unit` |
| Ingest, two 512x288 three-component tiles, latency up to 400 | 1.998 samples per cycle | `make test TESTS=ingest_throughput` |
| Front end into the wavelet transform, same tiles, spill included | 1.973 samples per cycle (target 1.9) | `make test TESTS=frontend_throughput` |
| Wavelet transform, 5/3, 512x288 three components, five levels | 1.989 samples per cycle | `make test TESTS=dwt_unit` |
| Wavelet transform, 9/7, 1024-wide tile | 1.974 samples per cycle | `make test TESTS=dwt_unit` |
| 9/7 coefficients against double-precision lifting, every level, 8 to 12 bits | within 1.01 LSB (target 2) | `make test TESTS=dwt_unit` |
| Slot fill from DRAM at 400-cycle latency, one and two channels | 1.94 and 3.82 coefficients per cycle | `make test TESTS=cbuild_unit` |
| MQ engine with two or more busy passes | one decision every cycle | `make test TESTS=engine_unit` |
| Block coder, lossless 16-plane 64x64 blocks | 0.338 coefficients per cycle, 99.3% of the engines' bound | `make test TESTS=coder_throughput` |
| Block coder, top three planes | 0.650 coefficients per cycle, 94.8% of the bound | `make test TESTS=coder_throughput` |
| Block coder, 10:1 pass mix | 0.534 coefficients per cycle, 98.2% of the bound | `make test TESTS=coder_throughput` |
| Dispatch shares, weights 1:1:2:2:4:4:8:8, every 256-block window | worst 3.06% off (target 5%) | `make test TESTS=sched_fairness` |
| Rate decision, three components, 400-cycle latency | 92 to 99 cycles per block | `make test TESTS=rate_unit` |
| Output stage | 16.0 bytes per cycle | `make test TESTS=out_unit` |
| Whole block, lossless frames on one channel, from first descriptor to last completion | 0.43 to 0.55 input samples per cycle | `make test TESTS=top_lossless` (seeds 2, 4, 5) |

The end-to-end throughput, rate, quality and fairness targets of the
requirements need the irreversible path and several channels at the top
level, and are not measured yet.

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

`.ci/run` prints the wall time of each step. One run from a clean clone on
this 8-core machine, while other work loaded it (load about 10), took 39
minutes: lint 1 minute, test 16, elab 4 seconds and mutants 22, with 167
CPU minutes in all. `make mutants` alone, rerun from a clean clone after a
fix to its short-case watchdog, took 12.5 minutes. A run on two cores has not
been measured.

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
