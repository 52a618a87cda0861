# Whole-frame encoder model: ffmpeg round trips, budgets and the codestream invariants
MODEL_TESTS += encoder_selftest
encoder_selftest_CPP := dv/model/encoder_selftest.cpp dv/model/fj_model_encoder.cpp dv/model/fj_model_t2.cpp \
  dv/model/fj_model_codestream.cpp dv/model/fj_model_rate.cpp dv/model/fj_model_frame.cpp \
  dv/model/fj_model_ingest.cpp dv/model/fj_model_dwt.cpp dv/model/fj_model_spill.cpp dv/model/fj_model_t1.cpp \
  dv/model/fj_model_mq.cpp dv/model/fj_model_rdest.cpp dv/gen/ffdecode.cpp
encoder_selftest_SEEDS := 1 2 3
