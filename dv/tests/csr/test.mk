TESTS += csr_unit
csr_unit_TOP    := fj_csr_tb
csr_unit_F      := dv/tests/csr/tb.f
csr_unit_CPP    := dv/tests/csr/csr_unit.cpp dv/model/fj_model_csr.cpp
csr_unit_SEEDS  := 1 2 3
csr_unit_CYCLES := 300000
csr_unit_ARGS   :=
