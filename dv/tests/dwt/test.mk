# fj_dwt against the integer 5/3 model and the NumPy 9/7 model (needs python3 with NumPy)
TESTS += dwt_unit
dwt_unit_TOP    := fj_dwt_tb
dwt_unit_F      := dv/tests/dwt/tb.f
dwt_unit_CPP    := dv/tests/dwt/dwt_unit.cpp dv/model/fj_model_dwt.cpp dv/model/fj_model_frame.cpp
dwt_unit_SEEDS  := 1 2 3
dwt_unit_CYCLES := 1700000
dwt_unit_ARGS   :=

# The short case alone, with its own watchdog
$(eval $(call short_test,dwt_unit,15000))

# Intake cost per line of narrow tiles, the 1.9 samples per cycle floor, and multi-tile frames
TESTS += dwt_rate
dwt_rate_TOP    := fj_dwt_tb
dwt_rate_F      := dv/tests/dwt/tb.f
dwt_rate_CPP    := $(dwt_unit_CPP)
dwt_rate_SEEDS  := 1
dwt_rate_CYCLES := 1200000
dwt_rate_ARGS   := +line_cost=1
