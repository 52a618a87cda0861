# fj_top end to end on channel 0: lossless frames byte for byte against the encoder model, ffmpeg
# round trips, the codestream invariants, budget, ring, AXI-error and reset cases, and input
# samples per cycle. The three tests share one build; +short=1 runs the short case alone.
TOP_LOSSLESS_CPP := dv/tests/top/top_lossless.cpp dv/harness/axi_mem.cpp dv/gen/ffdecode.cpp \
  dv/model/fj_model_encoder.cpp dv/model/fj_model_t2.cpp dv/model/fj_model_codestream.cpp \
  dv/model/fj_model_rate.cpp dv/model/fj_model_frame.cpp dv/model/fj_model_ingest.cpp dv/model/fj_model_dwt.cpp \
  dv/model/fj_model_spill.cpp dv/model/fj_model_t1.cpp dv/model/fj_model_mq.cpp
TOP_LOSSLESS_ARGS := +frames=dv/tests/cases/frames +peak=dv/tests/cases/peak

# Every frame of the test set (shared out over six seeds), multi-tile odd origins and the peak frame,
# queued back to back; prints the throughput line
TESTS += top_lossless
top_lossless_TOP        := fj_top
top_lossless_F          := dv/tests/top/tb.f
top_lossless_CPP        := $(TOP_LOSSLESS_CPP)
top_lossless_SEEDS      := 1 2 3 4 5 6
top_lossless_CYCLES     := 40000000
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
top_corners_CYCLES     := 40000000
top_corners_ARGS       := $(TOP_LOSSLESS_ARGS)
top_corners_SIMULATORS := verilator
top_corners_OUTSIDE_CI := 1

# One small frame, a reset with a frame in flight, accesses in the first cycle after it, and
# the frame again, in every simulator
TESTS += top_short
top_short_TOP      := fj_top
top_short_F        := dv/tests/top/tb.f
top_short_CPP      := $(TOP_LOSSLESS_CPP)
top_short_BUILD_AS := top_lossless
top_short_SEEDS    := 1
top_short_CYCLES   := 4000000
top_short_ARGS     := $(TOP_LOSSLESS_ARGS)

# Budgets that trim passes: the kept passes and bytes against the model, never over the budget
TESTS += top_trim
top_trim_TOP        := fj_top
top_trim_F          := dv/tests/top/tb.f
top_trim_CPP        := $(TOP_LOSSLESS_CPP)
top_trim_BUILD_AS   := top_lossless
top_trim_SEEDS      := 1 2
top_trim_CYCLES     := 20000000
top_trim_ARGS       := $(TOP_LOSSLESS_ARGS)
top_trim_SIMULATORS := verilator
top_trim_OUTSIDE_CI := 1
