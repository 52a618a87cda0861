# fj_top end to end on channel 0: lossless frames byte for byte against the encoder model, ffmpeg
# round trips, the codestream invariants, budget, ring, AXI-error and reset cases, and input
# samples per cycle. These tests share one build; +short=1 runs the short case alone.
TOP_MODEL_CPP := $(sort $(wildcard dv/model/fj_model_*.cpp))
TOP_BENCH_CPP := dv/tests/top/top_bench.cpp dv/tests/top/lossy_cases.cpp dv/harness/axi_mem.cpp \
  dv/gen/ffdecode.cpp $(TOP_MODEL_CPP)
TOP_LOSSLESS_CPP := dv/tests/top/top_lossless.cpp dv/tests/top/top_rules.cpp $(TOP_BENCH_CPP)
TOP_LOSSLESS_ARGS := +frames=dv/tests/cases/frames +peak=dv/tests/cases/peak

# Every frame of the test set (shared out over six seeds), multi-tile odd origins and the peak frame,
# queued back to back; prints the throughput line
TESTS += top_lossless
top_lossless_TOP        := fj_top
top_lossless_F          := dv/tests/top/tb.f
top_lossless_CPP        := $(TOP_LOSSLESS_CPP)
top_lossless_SEEDS      := 1 2 3 4 5 6
top_lossless_CYCLES     := 780000
top_lossless_ARGS       := $(TOP_LOSSLESS_ARGS)
top_lossless_SIMULATORS := verilator
top_lossless_OUTSIDE_CI := 1

# Back-to-back frames, BUDGET, trimming, a ring that fills mid-tile, a held-full ring and AXI errors
TESTS += top_corners
top_corners_TOP        := fj_top
top_corners_F          := dv/tests/top/tb.f
top_corners_CPP        := $(TOP_LOSSLESS_CPP)
top_corners_BUILD_AS   := top_lossless
top_corners_SEEDS      := 1 2
top_corners_CYCLES     := 730000
top_corners_ARGS       := $(TOP_LOSSLESS_ARGS)
top_corners_SIMULATORS := verilator
top_corners_OUTSIDE_CI := 1

# One small frame, a reset with a frame in flight, accesses in the first cycle after it, and
# the frame again, in every simulator. The Verilator run adds small crops: SLVERR, BUDGET, a ring that
# fills mid-tile, AXI errors on a pixel read and a codestream write, 4:2:2 in tile-parts and RCT at
# an odd origin.
TESTS += top_short
top_short_TOP      := fj_top
top_short_F        := dv/tests/top/tb.f
top_short_CPP      := $(TOP_LOSSLESS_CPP)
top_short_BUILD_AS := top_lossless
top_short_SEEDS    := 1
top_short_CYCLES   := 160000
top_short_ARGS     := $(TOP_LOSSLESS_ARGS)

# Bit 0 of plane addresses and strides ignored, OUT_RING_SIZE 0, 16 and 31 refused with CONFIG and
# no DRAM traffic, and CLIP exactly where the model clips or saturates, from the first 9/7 tile
# after a random start state on. A seed takes about 17,500 cycles.
TESTS += top_rules
top_rules_TOP        := fj_top
top_rules_F          := dv/tests/top/tb.f
top_rules_CPP        := $(TOP_LOSSLESS_CPP)
top_rules_BUILD_AS   := top_lossless
top_rules_SEEDS      := 1 2
top_rules_CYCLES     := 35000
top_rules_ARGS       := $(TOP_LOSSLESS_ARGS)
top_rules_SIMULATORS := verilator

# Budgets that trim passes: the kept passes and bytes against the model, never over the budget
TESTS += top_trim
top_trim_TOP        := fj_top
top_trim_F          := dv/tests/top/tb.f
top_trim_CPP        := $(TOP_LOSSLESS_CPP)
top_trim_BUILD_AS   := top_lossless
top_trim_SEEDS      := 1 2
top_trim_CYCLES     := 530000
top_trim_ARGS       := $(TOP_LOSSLESS_ARGS)
top_trim_SIMULATORS := verilator
top_trim_OUTSIDE_CI := 1

# Irreversible frames of every kind against the encoder model, ffmpeg within 0.1 dB of the model's
# reconstruction, the codestream invariants and CLIP. The three tests share one build on the same
# fj_top model as the lossless tests; +short=1 runs the short case alone.
TOP_LOSSY_CPP := dv/tests/top/top_lossy.cpp $(TOP_BENCH_CPP)
TOP_LOSSY_ARGS := +frames=dv/tests/cases/frames +peak=dv/tests/cases/peak

# The matrix of every test frame with a kind, levels, block sizes, step sets, 4:1, 10:1 and 20:1
# and one or two layers, shared out over six seeds and queued back to back
TESTS += top_lossy
top_lossy_TOP        := fj_top
top_lossy_F          := dv/tests/top/tb.f
top_lossy_CPP        := $(TOP_LOSSY_CPP)
top_lossy_SEEDS      := 1 2 3 4 5 6
top_lossy_CYCLES     := 1100000
top_lossy_ARGS       := $(TOP_LOSSY_ARGS)
top_lossy_SIMULATORS := verilator
top_lossy_OUTSIDE_CI := 1

# Mean fill at 10:1 and PSNR against the post-compression optimum at 4:1, 10:1 and 20:1 on runs
# of one small frame (seed s takes figure frame s); seed 1 adds the coefficients of one frame per kind
# against dv/gen/dwt97.py, a clipping step, pure noise, BUDGET and zero blocks beside 16-plane blocks.
# RUN_ARGS=+ratio=10 runs one ratio alone.
TESTS += top_lossy_targets
top_lossy_targets_TOP        := fj_top
top_lossy_targets_F          := dv/tests/top/tb.f
top_lossy_targets_CPP        := $(TOP_LOSSY_CPP)
top_lossy_targets_BUILD_AS   := top_lossy
top_lossy_targets_SEEDS      := 1 2 3 4 5 6 7 8
top_lossy_targets_CYCLES     := 1600000
top_lossy_targets_ARGS       := $(TOP_LOSSY_ARGS)
top_lossy_targets_SIMULATORS := verilator
top_lossy_targets_OUTSIDE_CI := 1

# The same figures on frames of 352x288 and 512x288 (seed s takes large figure frame s), where a
# pass is small against the budget
TESTS += top_lossy_figures
top_lossy_figures_TOP        := fj_top
top_lossy_figures_F          := dv/tests/top/tb.f
top_lossy_figures_CPP        := $(TOP_LOSSY_CPP)
top_lossy_figures_BUILD_AS   := top_lossy
top_lossy_figures_SEEDS      := 1 2 3 4 5 6 7 8
top_lossy_figures_CYCLES     := 9300000
top_lossy_figures_ARGS       := $(TOP_LOSSY_ARGS)
top_lossy_figures_SIMULATORS := verilator
top_lossy_figures_OUTSIDE_CI := 1

# Fill and PSNR of a 256x128 frame at 10:1 in two 128x128 tiles, noise beside flat, so that the
# noise tile must take nearly the whole budget
TESTS += top_lossy_tiles
top_lossy_tiles_TOP        := fj_top
top_lossy_tiles_F          := dv/tests/top/tb.f
top_lossy_tiles_CPP        := $(TOP_LOSSY_CPP)
top_lossy_tiles_BUILD_AS   := top_lossy
top_lossy_tiles_SEEDS      := 1
top_lossy_tiles_CYCLES     := 310000
top_lossy_tiles_ARGS       := $(TOP_LOSSY_ARGS)
top_lossy_tiles_SIMULATORS := verilator
top_lossy_tiles_OUTSIDE_CI := 1

# A 64x64 crop of a gray frame at 10:1, a reset with a frame in flight, accesses in the first
# cycle after it, and the frame again, in every simulator
TESTS += top_lossy_short
top_lossy_short_TOP      := fj_top
top_lossy_short_F        := dv/tests/top/tb.f
top_lossy_short_CPP      := $(TOP_LOSSY_CPP)
top_lossy_short_BUILD_AS := top_lossy
top_lossy_short_SEEDS    := 1
top_lossy_short_CYCLES   := 55000
top_lossy_short_ARGS     := $(TOP_LOSSY_ARGS)

# The model's own irreversible codestreams: ffmpeg within 0.1 dB of the model's reconstruction on
# every case of the matrix. RUN_ARGS=+figures=1 adds the fill and quality figures of the model alone
# on the small figure frames, RUN_ARGS=+figures=large runs those of the large frames alone, and
# RUN_ARGS=+figures=all those of every frame of the test set alone.
MODEL_TESTS += top_lossy_model
top_lossy_model_CPP   := dv/tests/top/lossy_model.cpp dv/tests/top/lossy_cases.cpp dv/gen/ffdecode.cpp $(TOP_MODEL_CPP)
top_lossy_model_SEEDS := 1
top_lossy_model_ARGS  := $(TOP_LOSSY_ARGS)
