# Fixed-point 9/7 of the model against the NumPy double-precision lifting
MODEL_TESTS += dwt97_selftest
dwt97_selftest_CPP := dv/model/dwt97_selftest.cpp dv/model/fj_model_dwt.cpp dv/model/fj_model_frame.cpp \
  dv/model/fj_model_ingest.cpp
dwt97_selftest_SEEDS := 1 2 3
