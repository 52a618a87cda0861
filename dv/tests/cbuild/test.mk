# fj_cbuild on fj_mem against the spill model: the quantizer of both filters, small precincts, slots, fill ports, reports
# and the fill rate at 400 cycles
TESTS += cbuild_unit
cbuild_unit_TOP    := fj_cbuild_tb
cbuild_unit_F      := dv/tests/cbuild/tb.f
cbuild_unit_CPP    := dv/tests/cbuild/cbuild_unit.cpp dv/harness/axi_mem.cpp dv/model/fj_model_frame.cpp \
  dv/model/fj_model_dwt.cpp dv/model/fj_model_spill.cpp dv/model/fj_model_t2.cpp
cbuild_unit_SEEDS  := 1 2 3
cbuild_unit_CYCLES := 1000000
cbuild_unit_ARGS   := +x_control=slot_request

# The short case alone, with its own watchdog
$(eval $(call short_test,cbuild_unit,12000))
