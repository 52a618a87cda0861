# fj_top block path on channels 0 and 3: coefficient areas, block records and coded passes in DRAM
# against the model, for several frames, plus a coded ring too small for its frame
TOP_BLOCKPATH_CPP := dv/tests/top_blockpath/top_blockpath.cpp dv/harness/axi_mem.cpp \
  dv/model/fj_model_frame.cpp dv/model/fj_model_ingest.cpp dv/model/fj_model_dwt.cpp dv/model/fj_model_spill.cpp \
  dv/model/fj_model_rdest.cpp dv/model/fj_model_t1.cpp dv/model/fj_model_mq.cpp

# Every case. The whole block in four states runs far slower than Verilator, so the
# four-state runs take one small frame in top_blockpath_small instead.
TESTS += top_blockpath
top_blockpath_TOP        := fj_top
top_blockpath_F          := dv/tests/top_blockpath/tb.f
top_blockpath_CPP        := $(TOP_BLOCKPATH_CPP)
top_blockpath_SEEDS      := 1 2
top_blockpath_CYCLES     := 1100000
top_blockpath_ARGS       := +frames=dv/tests/cases/frames
top_blockpath_SIMULATORS := verilator
top_blockpath_OUTSIDE_CI := 1

# The first case alone (96x64, one component, 8 bits, five levels). The whole block's
# four-state run is top_short's, so this one runs in Verilator only.
TESTS += top_blockpath_small
top_blockpath_small_TOP    := fj_top
top_blockpath_small_F      := dv/tests/top_blockpath/tb.f
top_blockpath_small_CPP    := $(TOP_BLOCKPATH_CPP)
top_blockpath_small_BUILD_AS := top_blockpath
top_blockpath_small_SEEDS  := 3
top_blockpath_small_CYCLES := 40000
top_blockpath_small_ARGS   := +frames=dv/tests/cases/frames +case=0
top_blockpath_small_SIMULATORS := verilator
