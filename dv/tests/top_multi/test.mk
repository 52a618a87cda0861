# fj_top with eight channels at once, each with its own configuration, on the shared fj_top model
# build: byte equality with the encoder model, ffmpeg, the codestream invariants, per-channel drops,
# shadow changes, reset under traffic, isolation, dispatch shares and throughput. +short=1 runs the
# short case alone; +irreversible=1 makes the throughput frames 9/7.
TOP_MULTI_CPP := dv/tests/top_multi/top_multi.cpp $(TOP_BENCH_CPP)
TOP_MULTI_ARGS := +frames=dv/tests/cases/frames

# Eight small frames at once, a reset with every channel busy, accesses in its first cycle, and
# eight frames again; the CI case, in every simulator
TESTS += multi_short
multi_short_TOP    := fj_top
multi_short_F      := dv/tests/top/tb.f
multi_short_CPP    := $(TOP_MULTI_CPP)
multi_short_SEEDS  := 1
multi_short_CYCLES := 3000000
multi_short_ARGS   := $(TOP_MULTI_ARGS)

# Two rounds of eight configurations (orders, layers, tile-parts, 4:2:2, budgets), with shadow
# changes and a refused precinct frame on channel 3
TESTS += multi_mixed
multi_mixed_TOP        := fj_top
multi_mixed_F          := dv/tests/top/tb.f
multi_mixed_CPP        := $(TOP_MULTI_CPP)
multi_mixed_BUILD_AS   := multi_short
multi_mixed_SEEDS      := 1 2
multi_mixed_CYCLES     := 20000000
multi_mixed_ARGS       := $(TOP_MULTI_ARGS)
multi_mixed_SIMULATORS := verilator
multi_mixed_OUTSIDE_CI := 1

# RING mid-tile, a held-full ring, an AXI read error and BUDGET on four channels beside four good ones
TESTS += multi_drops
multi_drops_TOP        := fj_top
multi_drops_F          := dv/tests/top/tb.f
multi_drops_CPP        := $(TOP_MULTI_CPP)
multi_drops_BUILD_AS   := multi_short
multi_drops_SEEDS      := 1
multi_drops_CYCLES     := 20000000
multi_drops_ARGS       := $(TOP_MULTI_ARGS)
multi_drops_SIMULATORS := verilator
multi_drops_OUTSIDE_CI := 1

# Latency of seven channels beside a noise channel and beside a held-full ring; prints the figures
TESTS += multi_isolation
multi_isolation_TOP        := fj_top
multi_isolation_F          := dv/tests/top/tb.f
multi_isolation_CPP        := $(TOP_MULTI_CPP)
multi_isolation_BUILD_AS   := multi_short
multi_isolation_SEEDS      := 1
multi_isolation_CYCLES     := 20000000
multi_isolation_ARGS       := $(TOP_MULTI_ARGS)
multi_isolation_SIMULATORS := verilator
multi_isolation_OUTSIDE_CI := 1

# Weights 1:1:2:2:4:4:8:8 with every channel backlogged; prints each channel's share
TESTS += multi_fairness
multi_fairness_TOP        := fj_top
multi_fairness_F          := dv/tests/top/tb.f
multi_fairness_CPP        := $(TOP_MULTI_CPP)
multi_fairness_BUILD_AS   := multi_short
multi_fairness_SEEDS      := 1
multi_fairness_CYCLES     := 20000000
multi_fairness_ARGS       := $(TOP_MULTI_ARGS)
multi_fairness_SIMULATORS := verilator
multi_fairness_OUTSIDE_CI := 1

# Four equal-weight channels, five levels, 64x64 blocks, 10:1; prints input samples per cycle
TESTS += multi_throughput
multi_throughput_TOP        := fj_top
multi_throughput_F          := dv/tests/top/tb.f
multi_throughput_CPP        := $(TOP_MULTI_CPP)
multi_throughput_BUILD_AS   := multi_short
multi_throughput_SEEDS      := 1
multi_throughput_CYCLES     := 20000000
multi_throughput_ARGS       := $(TOP_MULTI_ARGS)
multi_throughput_SIMULATORS := verilator
multi_throughput_OUTSIDE_CI := 1

# Model tile-parts, layers, precincts and every order against ffmpeg
MODEL_TESTS += codestream_selftest
codestream_selftest_CPP := dv/tests/top_multi/codestream_selftest.cpp dv/gen/ffdecode.cpp $(TOP_MODEL_CPP)
codestream_selftest_SEEDS := 1 2 3
