# fj_rate on fj_mem against the allotment model: decisions with subband weights and tile-parts, kept passes,
# feedback after completions, errors and resets, and the size of the codestream that the kept passes make.
# rate_short runs the short case alone (+short=1) in every simulator.
RATE_UNIT_CPP := dv/tests/rate/rate_unit.cpp dv/harness/axi_mem.cpp dv/model/fj_model_rate.cpp \
  dv/model/fj_model_frame.cpp dv/model/fj_model_t2.cpp dv/model/fj_model_codestream.cpp \
  dv/model/fj_model_encoder.cpp dv/model/fj_model_t1.cpp dv/model/fj_model_mq.cpp dv/model/fj_model_dwt.cpp \
  dv/model/fj_model_ingest.cpp dv/model/fj_model_spill.cpp dv/model/fj_model_rdest.cpp

# keep_tile_last is data that goes with keep_valid, so the test checks it for X itself
RATE_X_ALLOW := +x_allow=keep_tile_last

TESTS += rate_unit
rate_unit_TOP         := fj_rate_tb
rate_unit_F           := dv/tests/rate/tb.f
rate_unit_CPP         := $(RATE_UNIT_CPP)
rate_unit_SEEDS       := 1 2 3
rate_unit_CYCLES      := 6500000
rate_unit_ARGS        := $(RATE_X_ALLOW)
rate_unit_SIMULATORS  := verilator

TESTS += rate_short
rate_short_TOP      := fj_rate_tb
rate_short_F        := dv/tests/rate/tb.f
rate_short_CPP      := $(RATE_UNIT_CPP)
rate_short_SEEDS    := 1
rate_short_CYCLES   := 20000
rate_short_ARGS     := +short=1 $(RATE_X_ALLOW)
rate_short_BUILD_AS := rate_unit
