# fj_out on fj_mem: codestreams in the output rings against the model's markers, every format and
# level count, wraps, drops, held-full rings, write errors, t2 statuses, several channels, resets,
# tile-parts and the sustained bytes per cycle. +short=1 runs the short case alone.
TESTS += out_unit
out_unit_TOP    := fj_out_tb
out_unit_F      := dv/tests/out/tb.f
out_unit_CPP    := dv/tests/out/out_unit.cpp dv/harness/axi_mem.cpp dv/model/fj_model_codestream.cpp \
  dv/model/fj_model_t2.cpp dv/model/fj_model_frame.cpp
out_unit_SEEDS  := 1 2 3
out_unit_CYCLES := 300000

# The short case alone, with its own watchdog
$(eval $(call short_test,out_unit,2000))
