# fj_rdest against the pass-decision model: statistics, layers with the subband weights, jobs, zero planes and thresholds
TESTS += rdest_unit
rdest_unit_TOP    := fj_rdest_tb
rdest_unit_F      := dv/tests/rdest/tb.f
rdest_unit_CPP    := dv/tests/rdest/rdest_unit.cpp dv/model/fj_model_rdest.cpp dv/model/fj_model_rate.cpp \
  dv/model/fj_model_dwt.cpp dv/model/fj_model_frame.cpp
rdest_unit_SEEDS  := 1 2 3
rdest_unit_CYCLES := 300000
rdest_unit_ARGS   := +x_control=threshold

# The short case alone, with its own watchdog
$(eval $(call short_test,rdest_unit,5000))
