# Block coders, fj_t1 and fj_mq together, against the block coder model
#
# The mon_* outputs copy the symbol lanes between the two units. Their last flags, and the
# fields of the last fetch reports, are qualified by per-lane valid vectors, so the
# four-state runs do not check them.
# Every coder test takes +short=1, which runs the short case instead: one small job, a
# reset in the middle of the next job, that job again in the first cycle after the
# reset, and one more small job. The four-state simulators run the short case only.
CODER_X_ALLOW := +x_allow=mon_sym_last,mon_stat_last,fetched_slot,fetched_tag,fetched_last
CODER_CPP := dv/tests/coder/coder_unit.cpp dv/model/fj_model_t1.cpp dv/model/fj_model_mq.cpp \
  dv/model/fj_model_t1dec.cpp

TESTS += coder_unit
coder_unit_TOP    := fj_coder_tb
coder_unit_F      := dv/tests/coder/tb.f
coder_unit_CPP    := $(CODER_CPP)
coder_unit_SEEDS  := 1 2 3
coder_unit_CYCLES := 350000
coder_unit_ARGS   := +mode=unit $(CODER_X_ALLOW)
coder_unit_SIMULATORS := verilator

TESTS += coder_short
coder_short_TOP    := fj_coder_tb
coder_short_F      := dv/tests/coder/tb.f
coder_short_CPP    := $(CODER_CPP)
coder_short_SEEDS  := 1 2
coder_short_CYCLES := 12000
coder_short_ARGS   := +mode=unit +short=1 $(CODER_X_ALLOW)
coder_short_BUILD_AS := coder_unit

# Jobs offered to a coder whenever its job ready is high, before the last job is done.
# This and the throughput run check no reset behaviour, so Verilator alone runs them.
# On seeds 4 and 12 a coder holds two jobs of one block while the later one writes its
# record. A seed takes about a CPU minute with coverage, so CI runs these two only.
TESTS += coder_job_overlap
coder_job_overlap_TOP    := fj_coder_tb
coder_job_overlap_F      := dv/tests/coder/tb.f
coder_job_overlap_CPP    := $(CODER_CPP)
coder_job_overlap_SEEDS  := 4 12
coder_job_overlap_CYCLES := 350000
coder_job_overlap_ARGS   := +mode=overlap $(CODER_X_ALLOW)
coder_job_overlap_SIMULATORS := verilator
coder_job_overlap_BUILD_AS := coder_unit

# Prints the context-formation, MQ engine and coder rates (THROUGHPUT lines of its log), and
# fails when a job's coder rate is under 90% of its bound
TESTS += coder_throughput
coder_throughput_TOP    := fj_coder_tb
coder_throughput_F      := dv/tests/coder/tb.f
coder_throughput_CPP    := $(CODER_CPP)
coder_throughput_SEEDS  := 1
coder_throughput_CYCLES := 170000
coder_throughput_ARGS   := +mode=throughput +rate_target=1 $(CODER_X_ALLOW)
coder_throughput_SIMULATORS := verilator
coder_throughput_BUILD_AS := coder_unit

# Coder buffer cut to 24 pages, so that large blocks drop their highest passes
TESTS += coder_small_buffer
coder_small_buffer_TOP    := fj_coder_tb
coder_small_buffer_F      := dv/tests/coder/tb_small_buffer.f
coder_small_buffer_CPP    := $(CODER_CPP)
coder_small_buffer_SEEDS  := 1
coder_small_buffer_CYCLES := 35000
coder_small_buffer_ARGS   := +mode=small_buffer +buffer_pages=24 $(CODER_X_ALLOW)
coder_small_buffer_SIMULATORS := verilator

# The same with jobs offered while the last one drains, so that a job can find the
# buffer's pages held by the drain of the one before
TESTS += coder_small_buffer_early
coder_small_buffer_early_TOP    := fj_coder_tb
coder_small_buffer_early_F      := dv/tests/coder/tb_small_buffer.f
coder_small_buffer_early_CPP    := $(CODER_CPP)
coder_small_buffer_early_SEEDS  := 1 2
coder_small_buffer_early_CYCLES := 55000
coder_small_buffer_early_ARGS   := +mode=small_buffer +early=1 +buffer_pages=24 $(CODER_X_ALLOW)
coder_small_buffer_early_SIMULATORS := verilator
coder_small_buffer_early_BUILD_AS := coder_small_buffer

# One MQ engine against the model's encoder, and its issue rate while two lanes hold symbols
TESTS += engine_unit
engine_unit_TOP    := fj_engine_tb
engine_unit_F      := dv/tests/coder/tb_engine.f
engine_unit_CPP    := dv/tests/coder/engine_unit.cpp dv/model/fj_model_mq.cpp
engine_unit_SEEDS  := 1 2 3
engine_unit_CYCLES := 700000
engine_unit_ARGS   :=
engine_unit_SIMULATORS := verilator

TESTS += engine_short
engine_short_TOP    := fj_engine_tb
engine_short_F      := dv/tests/coder/tb_engine.f
engine_short_CPP    := $(engine_unit_CPP)
engine_short_SEEDS  := 1
engine_short_CYCLES := 3000
engine_short_ARGS   := +short=1
engine_short_BUILD_AS := engine_unit

# Back-to-back small jobs: cycles from a job's last coefficient to the next job's first
TESTS += coder_gap
coder_gap_TOP    := fj_coder_tb
coder_gap_F      := dv/tests/coder/tb.f
coder_gap_CPP    := $(CODER_CPP)
coder_gap_SEEDS  := 1
coder_gap_CYCLES := 8000
coder_gap_ARGS   := +mode=gap +gap_bound=16 $(CODER_X_ALLOW)
coder_gap_SIMULATORS := verilator
coder_gap_BUILD_AS := coder_unit

# The same with blocks of every width and height up to 16, so that short stripes leave
# the slot reads little time to fetch the next job's first columns. The bound is checked
# where the specification states it: on jobs taken before the last coefficient of the
# job before, not counting cycles with a symbol FIFO full. The log also gives every gap.
TESTS += coder_gap_shapes
coder_gap_shapes_TOP    := fj_coder_tb
coder_gap_shapes_F      := dv/tests/coder/tb.f
coder_gap_shapes_CPP    := $(CODER_CPP)
coder_gap_shapes_SEEDS  := 1 2
coder_gap_shapes_CYCLES := 9000
coder_gap_shapes_ARGS   := +mode=gap +shapes=1 +gap_taken=1 +gap_bound=16 $(CODER_X_ALLOW)
coder_gap_shapes_SIMULATORS := verilator
coder_gap_shapes_BUILD_AS := coder_unit
