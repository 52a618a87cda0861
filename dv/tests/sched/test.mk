# fj_sched with fj_csr: frame start, CONFIG checks, admission and rings, slots, dispatch, reset.
# With +short=1 both tests run only the short case (first frames and dispatches, a reset in
# mid-traffic and a write in the first cycle after it), about 1,200 cycles.
TESTS += sched_unit
sched_unit_TOP    := fj_sched_tb
sched_unit_F      := dv/tests/sched/tb.f
sched_unit_CPP    := dv/tests/sched/sched_unit.cpp dv/model/fj_model_frame.cpp
sched_unit_SEEDS  := 1 2 3
sched_unit_CYCLES := 1400000
sched_unit_ARGS   := +mode=unit

# The short case alone, with its own watchdog
$(eval $(call short_test,sched_unit,2500))

# Admission and dispatch shares for weights 1:1:2:2:4:4:8:8, and a late-starting channel (FAIRNESS lines)
TESTS += sched_fairness
sched_fairness_TOP    := fj_sched_tb
sched_fairness_F      := dv/tests/sched/tb.f
sched_fairness_CPP    := $(sched_unit_CPP)
sched_fairness_BUILD_AS := sched_unit
sched_fairness_SEEDS  := 1
sched_fairness_CYCLES := 3300000
sched_fairness_ARGS   := +mode=fairness

# fj_sched_walker alone: small precincts, the tile limits and CONFIG, block counts and tile offers
# against the model's precinct layout, and a reset in mid-frame
TESTS += sched_walker
sched_walker_TOP    := fj_sched_walker_tb
sched_walker_F      := dv/tests/sched/walker_tb.f
sched_walker_CPP    := dv/tests/sched/sched_walker.cpp dv/model/fj_model_frame.cpp dv/model/fj_model_t2.cpp
sched_walker_SEEDS  := 1 2 3
sched_walker_CYCLES := 60000
sched_walker_ARGS   :=
