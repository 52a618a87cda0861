# Subband weights of the model (G from the inverse 9/7) against the specification's table
MODEL_TESTS += weights_selftest
weights_selftest_CPP := dv/model/weights_selftest.cpp dv/model/fj_model_rate.cpp dv/model/fj_model_rdest.cpp \
  dv/model/fj_model_dwt.cpp dv/model/fj_model_frame.cpp
weights_selftest_SEEDS := 1
