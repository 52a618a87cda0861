# fj_t2 on fj_mem against the packet model: tile bytes and framing for every order and layer count,
# small precincts (4:2:2 included), tile-parts, jobs, trimming, refused frames, ring drops, read
# errors, kept counts flagged by rate control, a tile of 8192 blocks and resets, and the throughput
# figures.
# The four-state runs take the short case (+short=1).
TESTS += t2_unit
t2_unit_TOP    := fj_t2_tb
t2_unit_F      := dv/tests/t2/tb.f
t2_unit_CPP    := dv/tests/t2/t2_unit.cpp dv/harness/axi_mem.cpp dv/model/fj_model_encoder.cpp \
  dv/model/fj_model_t2.cpp dv/model/fj_model_codestream.cpp dv/model/fj_model_rate.cpp \
  dv/model/fj_model_frame.cpp dv/model/fj_model_ingest.cpp dv/model/fj_model_dwt.cpp \
  dv/model/fj_model_spill.cpp dv/model/fj_model_t1.cpp dv/model/fj_model_mq.cpp dv/model/fj_model_rdest.cpp
t2_unit_SEEDS  := 1 2 3
t2_unit_CYCLES := 3000000
t2_unit_FOURSTATE_CYCLES := 200000

# The short case alone, with its own watchdog
$(eval $(call short_test,t2_unit,5000))
