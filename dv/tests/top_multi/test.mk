# fj_top with eight channels at once, each with its own configuration, on the shared fj_top model
# build: byte equality with the encoder model, ffmpeg, the codestream invariants, per-channel drops,
# shadow changes, reset under traffic, isolation, dispatch shares and throughput. +short=1 runs the
# short case alone; +irreversible=0 leaves the 9/7 frames out.
TOP_MULTI_CPP := dv/tests/top_multi/top_multi.cpp $(TOP_BENCH_CPP)
TOP_MULTI_ARGS := +frames=dv/tests/cases/frames +peak=dv/tests/cases/peak

# Eight small frames at once, a reset with every channel busy, accesses in its first cycle, and
# eight frames again; the CI case, in every simulator. The Verilator run adds two 9/7 frames that
# change their channels' filter while the others run: ICT that clips, in several jobs per block, and
# blocks of 16 planes.
TESTS += multi_short
multi_short_TOP    := fj_top
multi_short_F      := dv/tests/top/tb.f
multi_short_CPP    := $(TOP_MULTI_CPP)
multi_short_SEEDS  := 1
multi_short_CYCLES := 70000
multi_short_ARGS   := $(TOP_MULTI_ARGS)

# Two rounds of eight configurations (orders, layers, tile-parts, 4:2:2, budgets), with shadow
# changes and a refused precinct frame on channel 3
TESTS += multi_mixed
multi_mixed_TOP        := fj_top
multi_mixed_F          := dv/tests/top/tb.f
multi_mixed_CPP        := $(TOP_MULTI_CPP)
multi_mixed_BUILD_AS   := multi_short
multi_mixed_SEEDS      := 1 2
multi_mixed_CYCLES     := 690000
multi_mixed_ARGS       := $(TOP_MULTI_ARGS)
multi_mixed_SIMULATORS := verilator
multi_mixed_OUTSIDE_CI := 1

# Tile-part frames of every order on one channel, one frame after another (+part=n runs row n of the
# table alone), 9/7 with four layers under +irreversible=1
TESTS += multi_parts
multi_parts_TOP        := fj_top
multi_parts_F          := dv/tests/top/tb.f
multi_parts_CPP        := $(TOP_MULTI_CPP)
multi_parts_BUILD_AS   := multi_short
multi_parts_SEEDS      := 1
multi_parts_CYCLES     := 250000
multi_parts_ARGS       := $(TOP_MULTI_ARGS)
multi_parts_SIMULATORS := verilator
multi_parts_OUTSIDE_CI := 1

# Forty frames over eight channels: every order, 4:4:4 and 4:2:2, one layer of 5/3 and four of 9/7,
# default and small precincts, tile-parts (+feature=n runs row n alone)
TESTS += multi_features
multi_features_TOP        := fj_top
multi_features_F          := dv/tests/top/tb.f
multi_features_CPP        := $(TOP_MULTI_CPP)
multi_features_BUILD_AS   := multi_short
multi_features_SEEDS      := 1
multi_features_CYCLES     := 750000
multi_features_ARGS       := $(TOP_MULTI_ARGS)
multi_features_SIMULATORS := verilator
multi_features_OUTSIDE_CI := 1

# RING mid-tile, a held-full ring, an AXI read error and BUDGET on four channels beside four good ones
TESTS += multi_drops
multi_drops_TOP        := fj_top
multi_drops_F          := dv/tests/top/tb.f
multi_drops_CPP        := $(TOP_MULTI_CPP)
multi_drops_BUILD_AS   := multi_short
multi_drops_SEEDS      := 1
multi_drops_CYCLES     := 620000
multi_drops_ARGS       := $(TOP_MULTI_ARGS)
multi_drops_SIMULATORS := verilator
multi_drops_OUTSIDE_CI := 1

# Latency of seven channels beside a noise channel and beside a held-full ring, on 5/3 frames and
# then on 9/7 frames (+irreversible=0 leaves the 9/7 runs out); prints the figures
TESTS += multi_isolation
multi_isolation_TOP        := fj_top
multi_isolation_F          := dv/tests/top/tb.f
multi_isolation_CPP        := $(TOP_MULTI_CPP)
multi_isolation_BUILD_AS   := multi_short
multi_isolation_SEEDS      := 1
multi_isolation_CYCLES     := 600000
multi_isolation_ARGS       := $(TOP_MULTI_ARGS)
multi_isolation_SIMULATORS := verilator
multi_isolation_OUTSIDE_CI := 1

# Weights 1:1:2:2:4:4:8:8 with every channel backlogged; coder shares over every 256-block window,
# held to 5% of the weight share (+fair_frames=k queues k frames per unit of weight)
TESTS += multi_fairness
multi_fairness_TOP        := fj_top
multi_fairness_F          := dv/tests/top/tb.f
multi_fairness_CPP        := $(TOP_MULTI_CPP)
multi_fairness_BUILD_AS   := multi_short
multi_fairness_SEEDS      := 1
multi_fairness_CYCLES     := 1300000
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
multi_throughput_CYCLES     := 290000
multi_throughput_ARGS       := $(TOP_MULTI_ARGS)
multi_throughput_SIMULATORS := verilator
multi_throughput_OUTSIDE_CI := 1

# Model tile-parts, layers, precincts and every order against ffmpeg
MODEL_TESTS += codestream_selftest
codestream_selftest_CPP := dv/tests/top_multi/codestream_selftest.cpp dv/gen/ffdecode.cpp $(TOP_MODEL_CPP)
codestream_selftest_SEEDS := 1 2 3

# A 96x64 frame of one-sample blocks (6,144 blocks in one tile) against the model; prints its cycles
# beside its watchdog limit. The cycle limit is about twice what the frame takes.
TESTS += multi_sample_blocks
multi_sample_blocks_TOP        := fj_top
multi_sample_blocks_F          := dv/tests/top/tb.f
multi_sample_blocks_CPP        := $(TOP_MULTI_CPP)
multi_sample_blocks_BUILD_AS   := multi_short
multi_sample_blocks_SEEDS      := 1
multi_sample_blocks_CYCLES     := 1500000
multi_sample_blocks_ARGS       := $(TOP_MULTI_ARGS)
multi_sample_blocks_SIMULATORS := verilator
multi_sample_blocks_OUTSIDE_CI := 1

# Frames of 4x4 blocks on four channels, 5/3 and 9/7, some cut into jobs of one plane, with every
# write response 400 cycles late, so that many blocks are fetched between one block's last fetch
# and its done report. The cycle limit is about twice what a seed takes.
TESTS += multi_small_blocks
multi_small_blocks_TOP        := fj_top
multi_small_blocks_F          := dv/tests/top/tb.f
multi_small_blocks_CPP        := $(TOP_MULTI_CPP)
multi_small_blocks_BUILD_AS   := multi_short
multi_small_blocks_SEEDS      := 1 2
multi_small_blocks_CYCLES     := 380000
multi_small_blocks_ARGS       := $(TOP_MULTI_ARGS)
multi_small_blocks_SIMULATORS := verilator
multi_small_blocks_OUTSIDE_CI := 1
