# Whole-block throughput and coder shares on fj_top with the activity monitor bound in: four
# equal-weight channels and one channel alone, 5/3 and 9/7 frames at 10:1, every codestream against
# the encoder model, and the fairness load. Each run prints the monitor's table of busy, starved
# and blocked cycles and of coder work per channel.
# Deferred, because dv/tests/top/test.mk, which sets TOP_BENCH_CPP, is read after this file
PERF_CPP = dv/tests/perf/perf.cpp dv/tests/perf/perf_jobs.cpp $(TOP_BENCH_CPP)
PERF_ARGS := +frames=dv/tests/cases/frames

# 5/3 frames with RCT on four channels
TESTS += perf_lossless4
perf_lossless4_TOP        := fj_top
perf_lossless4_F          := dv/tests/perf/tb.f
perf_lossless4_CPP        = $(PERF_CPP)
perf_lossless4_SEEDS      := 1
perf_lossless4_CYCLES     := 370000
perf_lossless4_ARGS       := $(PERF_ARGS)
perf_lossless4_SIMULATORS := verilator
perf_lossless4_OUTSIDE_CI := 1

# 5/3 frames on channel 0 alone
TESTS += perf_lossless1
perf_lossless1_TOP        := fj_top
perf_lossless1_F          := dv/tests/perf/tb.f
perf_lossless1_CPP        = $(PERF_CPP)
perf_lossless1_BUILD_AS   := perf_lossless4
perf_lossless1_SEEDS      := 1
perf_lossless1_CYCLES     := 180000
perf_lossless1_ARGS       := $(PERF_ARGS)
perf_lossless1_SIMULATORS := verilator
perf_lossless1_OUTSIDE_CI := 1

# 9/7 frames with ICT on four channels, held to the throughput target
TESTS += perf_lossy4
perf_lossy4_TOP        := fj_top
perf_lossy4_F          := dv/tests/perf/tb.f
perf_lossy4_CPP        = $(PERF_CPP)
perf_lossy4_BUILD_AS   := perf_lossless4
perf_lossy4_SEEDS      := 1
perf_lossy4_CYCLES     := 360000
perf_lossy4_ARGS       := $(PERF_ARGS)
perf_lossy4_SIMULATORS := verilator
perf_lossy4_OUTSIDE_CI := 1

# 9/7 frames on channel 0 alone
TESTS += perf_lossy1
perf_lossy1_TOP        := fj_top
perf_lossy1_F          := dv/tests/perf/tb.f
perf_lossy1_CPP        = $(PERF_CPP)
perf_lossy1_BUILD_AS   := perf_lossless4
perf_lossy1_SEEDS      := 1
perf_lossy1_CYCLES     := 190000
perf_lossy1_ARGS       := $(PERF_ARGS)
perf_lossy1_SIMULATORS := verilator
perf_lossy1_OUTSIDE_CI := 1

# Weights 1:1:2:2:4:4:8:8 on the load of multi_fairness; every channel's share of the coder engine
# cycles over every 256-block window while all are backlogged, held to 5% of its weight share
TESTS += perf_fairness
perf_fairness_TOP        := fj_top
perf_fairness_F          := dv/tests/perf/tb.f
perf_fairness_CPP        = dv/tests/perf/perf_fairness.cpp dv/tests/perf/perf_jobs.cpp $(TOP_BENCH_CPP)
perf_fairness_SEEDS      := 1
perf_fairness_CYCLES     := 1300000
perf_fairness_ARGS       := $(PERF_ARGS)
perf_fairness_SIMULATORS := verilator
perf_fairness_OUTSIDE_CI := 1
