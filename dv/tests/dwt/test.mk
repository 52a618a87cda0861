# fj_dwt against the integer 5/3 model and the NumPy 9/7 model (needs python3 with NumPy)
TESTS += dwt_unit
dwt_unit_TOP    := fj_dwt_tb
dwt_unit_F      := dv/tests/dwt/tb.f
dwt_unit_CPP    := dv/tests/dwt/dwt_unit.cpp dv/model/fj_model_dwt.cpp dv/model/fj_model_frame.cpp
dwt_unit_SEEDS  := 1 2 3
dwt_unit_CYCLES := 4000000
dwt_unit_ARGS   :=
