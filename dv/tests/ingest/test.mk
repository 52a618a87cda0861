# fj_ingest on fj_mem against the memory model
TESTS += ingest_unit
ingest_unit_TOP    := fj_ingest_tb
ingest_unit_F      := dv/tests/ingest/tb.f
ingest_unit_CPP    := dv/tests/ingest/ingest_unit.cpp dv/harness/axi_mem.cpp dv/model/fj_model_frame.cpp \
  dv/model/fj_model_ingest.cpp
ingest_unit_SEEDS  := 1 2 3
ingest_unit_CYCLES := 1000000
ingest_unit_ARGS   := +frames=dv/tests/cases/frames

# The short case alone, with its own watchdog
$(eval $(call short_test,ingest_unit,10000))

# Samples per cycle over two 512x288 three-component tiles, latency 1 to 400
TESTS += ingest_throughput
ingest_throughput_TOP    := fj_ingest_tb
ingest_throughput_F      := dv/tests/ingest/tb.f
ingest_throughput_CPP    := $(ingest_unit_CPP)
ingest_throughput_BUILD_AS := ingest_unit
ingest_throughput_SEEDS  := 1
ingest_throughput_CYCLES := 900000
ingest_throughput_ARGS   := +frames=dv/tests/cases/frames +throughput
ingest_throughput_SIMULATORS := verilator
