# fj_ingest to fj_dwt to fj_cbuild_spill on fj_mem, coefficient areas against the model.
# Each seed takes a third of the frame list, so the three seeds cover every frame.
TESTS += frontend_chain
frontend_chain_TOP    := fj_frontend_tb
frontend_chain_F      := dv/tests/frontend/tb.f
frontend_chain_CPP    := dv/tests/frontend/frontend_chain.cpp dv/harness/axi_mem.cpp dv/model/fj_model_frame.cpp \
  dv/model/fj_model_ingest.cpp dv/model/fj_model_dwt.cpp dv/model/fj_model_spill.cpp
frontend_chain_SEEDS  := 1 2 3
frontend_chain_CYCLES := 600000
frontend_chain_ARGS   := +frames=dv/tests/cases/frames +parts=3

# Samples per cycle into fj_dwt over two 512x288 three-component tiles, latency 1 to 400, with RCT and
# the 5/3, then with ICT, the 9/7 and the quantizer
TESTS += frontend_throughput
frontend_throughput_TOP    := fj_frontend_tb
frontend_throughput_F      := dv/tests/frontend/tb.f
frontend_throughput_CPP    := $(frontend_chain_CPP)
frontend_throughput_BUILD_AS := frontend_chain
frontend_throughput_SEEDS  := 1
frontend_throughput_CYCLES := 1900000
frontend_throughput_ARGS   := +frames=dv/tests/cases/frames +throughput
frontend_throughput_SIMULATORS := verilator
