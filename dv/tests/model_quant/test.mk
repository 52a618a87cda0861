# Irreversible quantizer of the model against the exact quotient
MODEL_TESTS += quant_selftest
quant_selftest_CPP := dv/model/quant_selftest.cpp dv/model/fj_model_spill.cpp dv/model/fj_model_frame.cpp \
  dv/model/fj_model_dwt.cpp
quant_selftest_SEEDS := 1 2 3
