# Firth-J2K build and checks. Run from the repository root; CI runs `make lint`, `make test`
# and `make coverage-report` with COVERAGE=1, `make elab`, `make formal` and `make mutants`.

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := all
.SUFFIXES:
.DELETE_ON_ERROR:

NPROC := $(shell nproc 2>/dev/null || echo 2)
BUILD := build
export TMPDIR := /tmp

VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3

include tools/tools.mk

.PHONY: all versions lint lint-format test test-long test-full test-report elab synth mutants FORCE
FORCE:

all: lint test elab

versions:
	@$(TOOL_VERSIONS_CMD)
	@$(VERILATOR) --version
	@$(SLANG) --version
	@ffmpeg -version | sed -n 1p
	@$(PYTHON) -c 'import sys, numpy; print("python", sys.version.split()[0], "numpy", numpy.__version__)'
	@$(SBY) --version
	@yosys -V

# Lint
#
# LINT_TOPS holds top:filelist pairs, so a unit can be linted alone, for example
#   make lint LINT_TOPS=fj_csr:rtl/csr/csr.f

LINT_TOPS ?= fj_top:rtl/fj_top.f
LINT_WAIVERS := rtl/lint/waivers.vlt
# Behavioural models of the PDK's RAM macros, which the RAM wrappers instantiate
LINT_MODELS := -f dv/macros/macros.f
VERILATOR_LINT_FLAGS := --lint-only -Wall
SLANG_FLAGS := --error-limit 0 -Werror

lint:
	@status=0; count=0; failed=0; \
	$(MAKE) --no-print-directory -f $(THIS_MAKEFILE) lint-format || status=1; \
	if [ -z "$(strip $(LINT_TOPS))" ]; then echo "lint: LINT_TOPS is empty"; exit 1; fi; \
	for pair in $(LINT_TOPS); do \
	  top=$${pair%%:*}; list=$${pair#*:}; count=$$((count + 1)); \
	  if [ "$$top" = "$$pair" ] || [ ! -f "$$list" ]; then \
	    echo "lint $$top: file list '$$list' is missing"; failed=$$((failed + 1)); continue; \
	  fi; \
	  ok=1; \
	  echo "lint $$top: verilator -Wall"; \
	  $(VERILATOR) $(VERILATOR_LINT_FLAGS) --top-module $$top $(LINT_WAIVERS) -f $$list $(LINT_MODELS) || ok=0; \
	  echo "lint $$top: slang"; \
	  $(SLANG) $(SLANG_FLAGS) --top $$top -f $$list $(LINT_MODELS) || ok=0; \
	  [ $$ok = 1 ] || failed=$$((failed + 1)); \
	done; \
	echo "lint: $$((count - failed)) of $$count builds clean"; \
	[ $$failed = 0 ] && [ $$status = 0 ]

# Every RTL file must be left unchanged by the formatter at its defaults. With --verify
# the formatter writes nothing and names each file that it would change. It exits with 0
# on a file that does not parse, so any message at all fails the check.
VERIBLE_FORMAT ?= verible-verilog-format
FORMAT_FILES := $(sort $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.v'))

lint-format:
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "lint: $(VERIBLE_FORMAT) is not installed"; exit 1; }
	@test -n "$(FORMAT_FILES)" || { echo "lint: no RTL file found under rtl/"; exit 1; }
	@messages=$$($(VERIBLE_FORMAT) --verify --inplace $(FORMAT_FILES) 2>&1); status=$$?; \
	if [ $$status = 0 ] && [ -z "$$messages" ]; then \
	  echo "lint: $(words $(FORMAT_FILES)) RTL files formatted"; \
	else printf '%s\n' "$$messages"; \
	  echo "lint: the files named above differ from $(VERIBLE_FORMAT) or do not parse"; exit 1; fi

# Elaboration check on the whole design
#
# The PDK's RAM macros are black boxes; their models are read only for their ports.

ELAB_TOP ?= fj_top
ELAB_F ?= rtl/fj_top.f
ELAB_TRUSTED ?= $(sort $(wildcard dv/macros/*.sv))
ELAB_BLACKBOX ?= $(basename $(notdir $(sort $(wildcard dv/macros/fakeram*.sv dv/macros/fakeregfile*.sv))))

elab:
	@test -f $(ELAB_F) || { echo "elab: file list $(ELAB_F) is missing"; exit 1; }
	$(ELAB_CMD)
	@echo "elab: $(ELAB_TOP) clean"

THIS_MAKEFILE := $(firstword $(MAKEFILE_LIST))

# Tests
#
# Every dv/tests/<name>/test.mk registers its tests (see dv/harness/README.rst).
# `make test TESTS=name` runs one. Every seed of a test runs in Verilator, two states
# with every register and X assignment drawn from the seed. The four-state simulator
# runs one short case (+short=1) of each test bench, from X. `make test-long` runs the
# four-state cases at full length, from X and from a random start, outside CI.
# MODEL_TESTS are plain C++ programs (reference model self-checks) with _CPP and
# _SEEDS only; they are built with the host compiler and run once per seed.
#
# A Verilator model is built once for each top and file list and shared by every
# test that uses it; each test links its own C++ against it. Builds and runs share
# JOBS slots, every core unless BUILD_JOBS or JOBS is given.

TESTS :=
MODEL_TESTS :=
TEST_FRAGMENTS ?= $(sort $(wildcard dv/tests/*/test.mk))

# $(eval $(call short_test,<unit>_unit,<cycles>)) registers <unit>_short, the unit test's
# short case (+short=1) on its first seed, alone in Verilator on the unit test's build and
# with its own cycle limit. make mutants runs it ahead of the seeds.
define short_test
TESTS += $(1:_unit=_short)
$(1:_unit=_short)_TOP := $($(1)_TOP)
$(1:_unit=_short)_F := $($(1)_F)
$(1:_unit=_short)_CPP := $($(1)_CPP)
$(1:_unit=_short)_BUILD_AS := $(1)
$(1:_unit=_short)_SEEDS := $(firstword $($(1)_SEEDS))
$(1:_unit=_short)_CYCLES := $(2)
$(1:_unit=_short)_ARGS := +short=1 $($(1)_ARGS)
$(1:_unit=_short)_SIMULATORS := verilator
endef
include $(TEST_FRAGMENTS)

TEST_LONG ?= 0
TEST_FULL ?= 0

# Tests registered with _OUTSIDE_CI := 1 are long Verilator runs that `make test` leaves
# out; `make test-full` runs them alone.
OUTSIDE_CI_TESTS := $(foreach test,$(TESTS),$(if $(filter 1,$($(test)_OUTSIDE_CI)),$(test)))

ifeq ($(origin TESTS),command line)
RUN_MODEL_TESTS := $(filter $(TESTS),$(MODEL_TESTS))
RUN_TESTS := $(filter-out $(MODEL_TESTS),$(TESTS))
else ifeq ($(TEST_FULL),1)
RUN_MODEL_TESTS :=
RUN_TESTS := $(OUTSIDE_CI_TESTS)
else
RUN_MODEL_TESTS := $(MODEL_TESTS)
RUN_TESTS := $(filter-out $(OUTSIDE_CI_TESTS),$(TESTS))
endif

ifeq ($(TEST_LONG),1)
SIMULATORS ?= fourstate fourstate_random
RUN_MODEL_TESTS :=
else
SIMULATORS ?= verilator fourstate
endif

EXPECTED_FAILURES ?= dv/tests/expected_failures.txt
RUN_TIMEOUT ?= 1800
JOBS ?= $(or $(BUILD_JOBS),$(NPROC))
COVERAGE ?= 0
# Extra plusargs for every run, such as +short=1
RUN_ARGS ?=
TEST_BUILD := $(BUILD)/test
HARNESS_INCLUDES := dv/harness dv/model sw/include

# Shared models, and the test C++ compiled against each. Both folders can be pointed at
# an earlier build, which dv/mutants/run.py does to link mutants against prebuilt objects.
COVERAGE_SUFFIX := $(if $(filter 1,$(COVERAGE)),-coverage)
MODEL_BUILD := $(TEST_BUILD)/model$(COVERAGE_SUFFIX)
HARNESS_MODEL_BUILD ?= $(MODEL_BUILD)
HARNESS_BUILD ?= $(TEST_BUILD)/harness$(COVERAGE_SUFFIX)

# Two-state start values are drawn per seed; X assignments are drawn too
X_RANDOM := --x-assign unique --x-initial unique

HARNESS_CFLAGS := -std=c++17 $(addprefix -I$(CURDIR)/,$(HARNESS_INCLUDES))
HARNESS_OPT ?= -O2

# Verilator writes the model in files of about VERILATOR_OUTPUT_SPLIT statements, so that
# the compile of a large model spreads over every job slot. Functions are cut at about
# VERILATOR_OUTPUT_SPLIT_CFUNCS statements, because the compiler's time grows faster than
# the size of a function; at 1000 the coder model compiles in 40% less CPU time than at
# 20000 (doc/verification.rst has the figures).
VERILATOR_OUTPUT_SPLIT ?= 20000
VERILATOR_OUTPUT_SPLIT_CFUNCS ?= 1000
VERILATOR_OPT_FAST ?= -O1
VERILATOR_OPT_SLOW ?= -O0
# Coverage builds count lines, branches and cover properties. Toggle coverage is left out,
# because it adds a counter to every bit of every signal.
COVERAGE_FLAGS := --coverage-line --coverage-user
# Every coverage build gets a module whose final block writes the counts to +coverage_file,
# so that each test's data is written whether or not its C++ uses sim.h
COVERAGE_DUMP := dv/harness/fj_coverage_dump.sv
COVERAGE_DUMP_CPP := dv/harness/coverage_dump.cpp
# Cover points of the test plan, bound into the coverage build of their top
COVER_POINTS_fj_top := dv/coverage/fj_top_cover.sv
VERILATOR_MODEL_FLAGS = --cc $(X_RANDOM) $(if $(filter 1,$(COVERAGE)),$(COVERAGE_FLAGS)) --assert \
  -Wno-fatal -Wno-lint -Wno-style --output-split $(VERILATOR_OUTPUT_SPLIT) \
  --output-split-cfuncs $(VERILATOR_OUTPUT_SPLIT_CFUNCS) --output-groups 0 \
  -CFLAGS "$(HARNESS_CFLAGS)"
VERILATOR_MAKE_FLAGS = "OPT_FAST=$(or $($(1)_OPT_FAST),$(VERILATOR_OPT_FAST))" "OPT_SLOW=$(VERILATOR_OPT_SLOW)" \
  "OPT_GLOBAL=-O2" $(if $(CCACHE),OBJCACHE=$(CCACHE))

# A build whose runs are short can set <test>_OPT_FAST := -O0. Its model compiles in about
# two fifths of the CPU time and runs about five times slower. The small-buffer coder model
# runs one short seed, so it is compiled that way.
coder_small_buffer_OPT_FAST ?= -O0

# The model C++ goes through a compiler cache where one is installed. A mutant's model
# differs from the unchanged one in a few files, so most of its compiles are hits. Paths
# below the repository are hashed relative to it, so that copies of the tree share hits.
CCACHE ?= $(shell command -v ccache 2>/dev/null)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_DIR CCACHE_BASEDIR

# The model's sub-make runs even under make -n, so it is left out of a dry run
DRY_RUN := $(findstring n,$(firstword -$(MAKEFLAGS)))

# The build each simulator's runs use
verilator_from := verilator
fourstate_from := fourstate
fourstate_random_from := fourstate
model_from := model

# A test can run on the build of another test with the same top and sources, named in _BUILD_AS
build_of = $(or $($(1)_BUILD_AS),$(1))

# One model for each top and file list: the key holds the top and a digest of the list
$(foreach test,$(sort $(RUN_TESTS) $(foreach test,$(RUN_TESTS),$(call build_of,$(test)))),\
  $(eval $(test)_MODEL_KEY := $($(test)_TOP)-$(shell md5sum < $($(test)_F) 2>/dev/null | cut -c1-10)))
model_key = $($(call build_of,$(1))_MODEL_KEY)
model_dir = $(MODEL_BUILD)/$(call model_key,$(1))

# The test and harness C++ (under dv/tests/ and dv/harness/) includes the Verilated header,
# or its four-state stand-in, and is compiled for each model. The rest (the reference model
# and the decoder) must not include either, and is compiled once, position independent, for
# every Verilator, four-state and model build.
OWN_CPP_DIRS := dv/tests/% dv/harness/%
own_cpp = $(filter $(OWN_CPP_DIRS),$($(1)_CPP) $(if $(filter 1,$(COVERAGE)),$(COVERAGE_DUMP_CPP)))
shared_objects = $(patsubst %.cpp,$(HARNESS_BUILD)/shared/%.o,$(filter-out $(OWN_CPP_DIRS),$($(1)_CPP)))
harness_objects = $(patsubst %.cpp,$(HARNESS_BUILD)/$(call model_key,$(1))/%.o,$(call own_cpp,$(1))) \
  $(call shared_objects,$(1))

# The four-state build takes its ports from the Verilated header, so it follows the model
# build. The test's main() becomes a coroutine under the generated root module.
FOURSTATE_DIR := dv/harness/fourstate
FOURSTATE_CXXFLAGS := -std=c++17 -O2 -fPIC -shared -I$(CURDIR)/$(FOURSTATE_DIR) \
  $(addprefix -I$(CURDIR)/,$(HARNESS_INCLUDES)) -Dmain=fj_fourstate_test_main
fourstate_needs = $(call model_dir,$(1))/model.status $(call shared_objects,$(1))
fourstate_build = test "$$(cat $(call model_dir,$(1))/model.status)" = ok \
  && $(PYTHON) dv/harness/gen_dpi_shell.py --top $($(1)_TOP) \
  --header $(call model_dir,$(1))/V$($(1)_TOP).h --out $(2) \
  && $(CXX) $(FOURSTATE_CXXFLAGS) -I$(CURDIR)/$(2) -o $(2)/harness.so $(abspath $(call own_cpp,$(1))) \
  $(FOURSTATE_DIR)/runtime.cpp $(call shared_objects,$(1)) \
  && $(call SIM4_BUILD,$($(1)_F),$(2))

model_needs = $(call shared_objects,$(1))
model_build = $(CXX) -std=c++17 $(HARNESS_OPT) $(addprefix -I,$(HARNESS_INCLUDES)) -o $(2)/sim $(call own_cpp,$(1)) \
  $(call shared_objects,$(1))

# The four-state runs take one short case: reset, the first transfers, a reset in
# mid-traffic and an access in the first cycle after it
FOURSTATE_PLUSARGS := $(if $(filter 1,$(TEST_LONG)),,+short=1)
verilator_run_args = +verilator+rand+reset+2 +verilator+seed+$(1)
fourstate_run_args = $(call SIM4_RUN_ARGS,$(1)) $(FOURSTATE_PLUSARGS)
fourstate_random_run_args = $(call SIM4_RANDOM_RUN_ARGS,$(1),$($(2)_TOP)) $(FOURSTATE_PLUSARGS)
model_run_args =

test_dir = $(TEST_BUILD)/$(1)/$(2)

# The four-state runs take the first seed of a test only; _FOURSTATE_SEEDS names others.
# _FOURSTATE_CYCLES bounds the short case of a test that has no +short.
FOURSTATE_SEEDS = $(or $($(1)_FOURSTATE_SEEDS),$(firstword $($(1)_SEEDS)))
seeds_of = $(if $(filter fourstate%,$(2)),$(call FOURSTATE_SEEDS,$(1)),$($(1)_SEEDS))
cycles_of = $(if $(and $(filter fourstate%,$(2)),$(filter-out 1,$(TEST_LONG))),$(or $($(1)_FOURSTATE_CYCLES),$($(1)_CYCLES)),$($(1)_CYCLES))

# A test can name the simulators it runs in with _SIMULATORS, a subset of SIMULATORS.
# The four-state simulator runs the first such test of each build only, so measurement
# runs that share a build (throughput, fairness) stay in Verilator.
sims_allowed = $(filter $(or $($(1)_SIMULATORS),$(SIMULATORS)),$(SIMULATORS))
FOURSTATE_TESTS :=
$(foreach test,$(RUN_TESTS),$(if $(filter fourstate%,$(call sims_allowed,$(test))),\
  $(if $(filter $(call build_of,$(test)),$(foreach other,$(FOURSTATE_TESTS),$(call build_of,$(other)))),,\
  $(eval FOURSTATE_TESTS += $(test)))))
sims_of = $(filter-out $(if $(filter $(1),$(FOURSTATE_TESTS)),,fourstate%),$(call sims_allowed,$(1)))

# results: PASS|FAIL <test> <simulator> seed=<n> [category: detail]
# categories: build, timeout (wall clock), signal, exit, nopass, fail
define build_rule
$(call test_dir,$(1),$(2))/build.status: $(call $(2)_needs,$(1)) FORCE
	@mkdir -p $$(@D); rm -f $$@
	@TIMEFORMAT='%R %U %S'; if { time { $$(call $(2)_build,$(1),$$(@D)); } > $$(@D)/build.log 2>&1; } 2> $$(@D)/build.time; then echo ok > $$@; \
	else echo failed > $$@; echo "build failed: $(1) $(2), see $$(@D)/build.log"; tail -n 15 $$(@D)/build.log || true; fi
endef

# Verilation, then the model's own makefile as a sub-make in the shared job slots. The
# status is rewritten only when it changes or the library is newer, so that the test
# C++ is compiled again only when the model changed.
define model_rule
$(MODEL_BUILD)/$(2)/model.status: FORCE
	@mkdir -p $$(@D); rm -f $$(@D)/verilate.ok; date +%s > $$(@D)/start.time
	@$(if $(filter 1,$(COVERAGE)),printf 'bind %s fj_coverage_dump u_coverage_dump ();\n' $($(1)_TOP) > $$(@D)/coverage_bind.new; \
	  cmp -s $$(@D)/coverage_bind.new $$(@D)/coverage_bind.sv || mv $$(@D)/coverage_bind.new $$(@D)/coverage_bind.sv; \
	  rm -f $$(@D)/coverage_bind.new)
	@TIMEFORMAT='%R %U %S'; { time $(VERILATOR) $(VERILATOR_MODEL_FLAGS) --top-module $($(1)_TOP) -f $($(1)_F) \
	  $(if $(filter 1,$(COVERAGE)),$(COVER_POINTS_$($(1)_TOP)) $(COVERAGE_DUMP) $$(@D)/coverage_bind.sv) -Mdir $$(@D) \
	  > $$(@D)/verilate.log 2>&1; } 2> $$(@D)/verilate.time && touch $$(@D)/verilate.ok || true
	@$(if $(DRY_RUN),echo "$$(MAKE) -C $$(@D) -f V$($(1)_TOP).mk",rm -f $$(@D)/library.ok; \
	  if [ -f $$(@D)/verilate.ok ]; then TIMEFORMAT='%R %U %S'; { time \
	  $$(MAKE) --no-print-directory -C $$(@D) -f V$($(1)_TOP).mk $(call VERILATOR_MAKE_FLAGS,$(1)) \
	  --eval='fj-flags: ; @echo $$$$(CPPFLAGS) $$$$(CXXFLAGS) > harness.cflags; echo $$$$(LDFLAGS) $$$$(LDLIBS) $$$$(LIBS) > harness.ldlibs' \
	  libV$($(1)_TOP) fj-flags > $$(@D)/build.log 2>&1; } 2> $$(@D)/compile.time && touch $$(@D)/library.ok; fi; true)
	@if [ -f $$(@D)/library.ok ]; then status=ok; else status=failed; \
	  echo "build failed: model $(2) for $(1), see $$(@D)/verilate.log and $$(@D)/build.log"; \
	  tail -n 15 $$(@D)/verilate.log $$(@D)/build.log 2>/dev/null || true; fi; \
	echo $$$$(( $$$$(date +%s) - $$$$(cat $$(@D)/start.time) )) > $$(@D)/build.seconds; \
	if [ "$$$$(cat $$@ 2>/dev/null)" != $$$$status ] || [ $$(@D)/libV$($(1)_TOP).a -nt $$@ ]; then echo $$$$status > $$@; fi
endef

define harness_rule
$(HARNESS_BUILD)/$(1)/%.o: %.cpp $(HARNESS_MODEL_BUILD)/$(1)/model.status
	@mkdir -p $$(@D); rm -f $$@
	@flags=$(HARNESS_MODEL_BUILD)/$(1)/harness.cflags; \
	if [ "$$$$(cat $(HARNESS_MODEL_BUILD)/$(1)/model.status)" = ok ]; then \
	  TIMEFORMAT='%R %U %S'; { time $(CXX) $(HARNESS_OPT) -I$(abspath $(HARNESS_MODEL_BUILD)/$(1)) $$$$(cat $$$$flags) -MP -c -o $$@ $$< > $$@.log 2>&1; } 2> $$@.time \
	  || { echo "build failed: $$<, see $$@.log"; tail -n 15 $$@.log; rm -f $$@; }; fi
endef

$(HARNESS_BUILD)/shared/%.o: %.cpp
	@mkdir -p $(@D); rm -f $@
	@TIMEFORMAT='%R %U %S'; { time $(CXX) $(HARNESS_OPT) -fPIC $(HARNESS_CFLAGS) -MMD -MP -c -o $@ $< > $@.log 2>&1; } 2> $@.time \
	  || { echo "build failed: $<, see $@.log"; tail -n 15 $@.log; rm -f $@; }

define link_rule
$(call test_dir,$(1),verilator)/build.status: $(call harness_objects,$(1)) $(call model_dir,$(1))/model.status
	@mkdir -p $$(@D); rm -f $$@
	@model=$(call model_dir,$(1)); \
	if [ "$$$$(cat $$$$model/model.status)" != ok ]; then \
	  echo "model $$$$model did not build" > $$(@D)/build.log; echo failed > $$@; exit 0; fi; \
	for object in $(call harness_objects,$(1)); do [ -f $$$$object ] || { \
	  echo "$$$$object did not build" > $$(@D)/build.log; echo failed > $$@; exit 0; }; done; \
	if $(CXX) -o $$(@D)/sim $(call harness_objects,$(1)) $$$$model/libV$($(1)_TOP).a $$$$model/libverilated.a \
	  $$$$(cat $$$$model/harness.ldlibs) > $$(@D)/build.log 2>&1; then echo ok > $$@; \
	else echo failed > $$@; echo "build failed: $(1) verilator, see $$(@D)/build.log"; tail -n 15 $$(@D)/build.log || true; fi
endef

define sim_rules
$(foreach seed,$(call seeds_of,$(1),$(2)),$(eval $(call run_rule,$(1),$(2),$(seed))))
endef

define run_rule
$(call test_dir,$(1),$(2))/seed$(3).result: $(call test_dir,$(call build_of,$(1)),$($(2)_from))/build.status FORCE
	@dir=$$(@D); log=$$$$dir/seed$(3).log; mkdir -p $$$$dir; rm -f $$@ $$$$dir/coverage_seed$(3).dat; \
	if [ "$$$$(cat $$<)" != ok ]; then \
	  echo "FAIL $(1) $(2) seed=$(3) build: see $$(<D)/build.log" > $$@; exit 0; fi; \
	TIMEFORMAT='%R %U %S'; { time timeout -k 10 $(RUN_TIMEOUT) $$(<D)/sim +test=$(1) +seed=$(3) \
	  +cycles=$(call cycles_of,$(1),$(2)) +coverage_file=$$$$dir/coverage_seed$(3).dat $($(1)_ARGS) \
	  $$(call $(2)_run_args,$(3),$(1)) $(RUN_ARGS) < /dev/null > $$$$log 2>&1; } 2> $$$$dir/seed$(3).time; rc=$$$$?; \
	if [ $$$$rc = 0 ] && grep -qx "PASS $(1) seed=$(3)" $$$$log; then verdict="PASS $(1) $(2) seed=$(3)"; \
	elif [ $$$$rc = 124 ] || [ $$$$rc = 137 ]; then verdict="FAIL $(1) $(2) seed=$(3) timeout: over $(RUN_TIMEOUT) s"; \
	elif [ $$$$rc -gt 128 ]; then verdict="FAIL $(1) $(2) seed=$(3) signal: $$$$((rc - 128))"; \
	elif grep -q "^FAIL $(1) seed=$(3)" $$$$log; then verdict="FAIL $(1) $(2) seed=$(3) fail: $$$$(grep -m1 '^ERROR' $$$$log)"; \
	elif [ $$$$rc = 0 ]; then verdict="FAIL $(1) $(2) seed=$(3) nopass: no PASS line"; \
	else verdict="FAIL $(1) $(2) seed=$(3) exit: code $$$$rc, $$$$(grep -m1 -E '^(ERROR|%Error)' $$$$log)"; fi; \
	echo "$$$$verdict" > $$@
endef

BUILD_TESTS := $(sort $(foreach test,$(RUN_TESTS),$(call build_of,$(test))))
MODEL_KEYS := $(sort $(foreach test,$(BUILD_TESTS),$(call model_key,$(test))))
$(foreach key,$(MODEL_KEYS),$(eval $(call model_rule,$(firstword $(foreach test,$(BUILD_TESTS),\
  $(if $(filter $(key),$(call model_key,$(test))),$(test)))),$(key))))
$(foreach key,$(MODEL_KEYS),$(eval $(call harness_rule,$(key))))
$(foreach test,$(BUILD_TESTS),$(eval $(call link_rule,$(test))))
$(foreach test,$(BUILD_TESTS),$(eval $(call build_rule,$(test),fourstate)))
$(foreach test,$(RUN_MODEL_TESTS),$(eval $(call build_rule,$(test),model)))
$(foreach test,$(RUN_TESTS),$(foreach sim,$(call sims_of,$(test)),$(eval $(call sim_rules,$(test),$(sim)))))
$(foreach test,$(RUN_MODEL_TESTS),$(eval $(call sim_rules,$(test),model)))
-include $(shell find $(HARNESS_BUILD) -name '*.d' 2>/dev/null)

results_of = $(foreach sim,$(call sims_of,$(1)),\
  $(foreach seed,$(call seeds_of,$(1),$(sim)),$(call test_dir,$(1),$(sim))/seed$(seed).result))
TEST_RESULTS := $(foreach test,$(RUN_TESTS),$(call results_of,$(test))) \
  $(foreach test,$(RUN_MODEL_TESTS),$(foreach seed,$($(test)_SEEDS),$(call test_dir,$(test),model)/seed$(seed).result))
TESTS_UNDEFINED := $(foreach test,$(RUN_TESTS),$(if $(and $($(test)_TOP),$($(test)_F),$($(test)_CPP),$($(test)_SEEDS),$($(test)_CYCLES)),,$(test))) \
  $(foreach test,$(RUN_MODEL_TESTS),$(if $(and $($(test)_CPP),$($(test)_SEEDS)),,$(test)))

# Make starts jobs in the order of the prerequisites. The tests on the models that take
# longest to build (FIRST_TOPS, in that order) go first, so that these builds do not finish
# last on the critical path, and the other tests follow by cycle limit.
FIRST_TOPS ?= fj_top fj_coder_tb
top_rank = $(or $(firstword $(foreach position,$(shell seq $(words $(FIRST_TOPS))),\
  $(if $(filter $(1),$(word $(position),$(FIRST_TOPS))),$(position)))),99)
TESTS_BY_SIZE := $(shell printf '%s\n' $(foreach test,$(RUN_TESTS),$(call top_rank,$($(test)_TOP)):$($(test)_CYCLES):$(test)) \
  | sort -t: -k1,1n -k2,2nr -s | cut -d: -f3)
SCHEDULED_RESULTS := $(foreach test,$(TESTS_BY_SIZE),$(call results_of,$(test))) $(TEST_RESULTS)

test:
	@if [ -z "$(strip $(RUN_TESTS) $(RUN_MODEL_TESTS))" ]; then echo "test: no test is registered"; echo "0 passed, 0 failed"; exit 1; fi
	@if [ -n "$(strip $(TESTS_UNDEFINED))" ]; then \
	  echo "test: not registered or missing _TOP, _F, _CPP, _SEEDS or _CYCLES: $(TESTS_UNDEFINED)"; exit 1; fi
	@$(MAKE) --no-print-directory -f $(THIS_MAKEFILE) -j$(JOBS) test-report

# The four-state cases at full length (outside CI)
test-long:
	@$(MAKE) --no-print-directory -f $(THIS_MAKEFILE) TEST_LONG=1 test

# The long Verilator runs kept outside CI
test-full:
	@$(MAKE) --no-print-directory -f $(THIS_MAKEFILE) TEST_FULL=1 test

# Every run's verdict against the expected failures. A failing run is XFAIL only where an entry
# lists its test, simulator and seed and every failure line it printed matches the entry's check.
REGISTERED_TESTS = $(filter-out %_FOURSTATE FOURSTATE,$(patsubst %_SEEDS,%,$(filter %_SEEDS,$(.VARIABLES))))

test-report: $(SCHEDULED_RESULTS)
	@$(PYTHON) dv/harness/expected_failures.py --list $(EXPECTED_FAILURES) --tests "$(REGISTERED_TESTS)" \
	  $(TEST_RESULTS)

# Coverage
#
# make coverage runs make test with COVERAGE=1 and then coverage-report and cover-points,
# which merge the line, branch and cover-point counts of every Verilator run. CI runs them as
# its test, coverage-report and cover-points steps, so the tests run once. The test plan's cover points are bound into
# the coverage build of a top from COVER_POINTS_<top>. COVERAGE_EXCLUSIONS lists what is left
# out, each entry with its reason.

COVERAGE_EXCLUSIONS ?= dv/coverage/exclusions.txt
COVERAGE_MIN ?= 90
COVERAGE_DIR := $(BUILD)/coverage

.PHONY: coverage coverage-report cover-points
coverage:
	@$(MAKE) --no-print-directory -f $(THIS_MAKEFILE) COVERAGE=1 test; status=$$?; \
	$(MAKE) --no-print-directory -f $(THIS_MAKEFILE) COVERAGE=1 coverage-report || status=1; \
	$(MAKE) --no-print-directory -f $(THIS_MAKEFILE) COVERAGE=1 cover-points && exit $$status

# coverage-report decides on the line and branch shares and cover-points on the plan's
# cover points, so that each is its own check
COVERAGE_REPORT = $(PYTHON) dv/harness/coverage_report.py --out $(COVERAGE_DIR) --minimum $(COVERAGE_MIN) \
	  --exclusions $(COVERAGE_EXCLUSIONS) --cover-points $(sort $(foreach name,$(filter COVER_POINTS_%,$(.VARIABLES)),$($(name)))) \
	  --results $(TEST_RESULTS)

coverage-report:
	@$(COVERAGE_REPORT) --check lines

cover-points:
	@$(COVERAGE_REPORT) --check points

# Synthesis of the whole design (outside CI): netlist and log in build/synth, and the
# cell count and estimated slack at the stated clock on the last lines. The units stay as
# modules of the netlist (SYNTH_KEEP), so the log counts cells by unit.

SYNTH_TOP ?= fj_top
SYNTH_F ?= rtl/fj_top.f
SYNTH_SDC ?= syn/fj_top.sdc
SYNTH_UNITS := fj_csr fj_mem fj_ingest fj_dwt fj_cbuild fj_sched fj_rdest fj_t1 fj_mq fj_rate fj_t2 fj_out
SYNTH_KEEP ?= $(if $(filter fj_top,$(SYNTH_TOP)),$(SYNTH_UNITS))
SYNTH_DIR := $(BUILD)/synth

synth:
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set, the PDK libraries cannot be found"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	$(SYNTH_CMD) > $(SYNTH_DIR)/synth.log 2>&1
	@$(SYNTH_SUMMARY)
	@$(SYNTH_SUMMARY) | grep -q 'is met' || { echo "synth: the clock is not met"; exit 1; }

# Formal proofs at small sizes: every .sby under rtl/*/formal runs
# in build/formal, and the target fails unless every task of every file passes.
# A timeout or an undecided proof is a failure.

FORMAL_SBY ?= $(sort $(wildcard rtl/*/formal/*.sby))
FORMAL_DIR := $(BUILD)/formal
SBY ?= sby

.PHONY: formal
formal:
	@test -n "$(strip $(FORMAL_SBY))" || { echo "formal: no .sby file under rtl/*/formal"; exit 1; }
	@mkdir -p $(FORMAL_DIR); \
	for file in $(FORMAL_SBY); do \
	  name=$$(basename $$file .sby); \
	  ( start=$$(date +%s); \
	    cd $$(dirname $$file) && $(SBY) -f --prefix $(CURDIR)/$(FORMAL_DIR)/$$name $$(basename $$file) \
	      > $(CURDIR)/$(FORMAL_DIR)/$$name.log 2>&1; \
	    echo "$$? $$(( $$(date +%s) - start ))" > $(CURDIR)/$(FORMAL_DIR)/$$name.status ) & \
	done; wait; \
	failed=0; \
	for file in $(FORMAL_SBY); do \
	  name=$$(basename $$file .sby); read rc seconds < $(FORMAL_DIR)/$$name.status || rc=1; \
	  grep -h 'DONE (' $(FORMAL_DIR)/$$name.log | sed 's/^SBY [0-9:]* //'; \
	  ran=$$(grep -c 'DONE (' $(FORMAL_DIR)/$$name.log); passed=$$(grep -c 'DONE (PASS' $(FORMAL_DIR)/$$name.log); \
	  if [ "$$rc" = 0 ] && [ "$$ran" -gt 0 ] && [ "$$ran" = "$$passed" ]; then \
	    echo "PASS $$file $${seconds} s"; \
	  else echo "FAIL $$file $${seconds} s, see $(FORMAL_DIR)/$$name.log"; failed=$$((failed + 1)); fi; \
	done; \
	[ $$failed = 0 ]

# Mutants: one-line faults on copies of rtl/ against their catching tests, JOBS at once. With
# COVERAGE=1 they reuse the coverage build of make test.

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --scratch $(BUILD)/mutants --build $(BUILD) \
	  $(if $(filter 1,$(COVERAGE)),--coverage)

# Layout, unit by unit (outside CI)
#
# Each unit gets a top with flat ports (pnr/flat_top.py), is synthesized under the layout
# SDC, placed and routed by the stock flow with pnr/config.mk, checked by
# pnr/check_reports.py and proved equal to its text. Everything goes to build/pnr/<unit>,
# and make pnr prints one line per unit. PNR_UNITS runs a subset, in the order given, smallest
# first by default.

PNR_UNITS ?= fj_mem fj_ingest fj_out fj_rate_hull fj_dwt_level fj_t2 fj_t1_coder fj_rdest fj_csr \
  fj_mq_coder fj_sched fj_cbuild
PNR_HOME := $(CURDIR)/pnr
PNR_DIR := $(BUILD)/pnr
PNR_SDC := pnr/fj_unit.sdc
PNR_CORES ?= 4
PNR_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
PNR_EQ_SECONDS ?= 3600
PNR_SOURCE_fj_t1_coder := rtl/t1/fj_t1_coder.sv
PNR_PARENT_fj_t1_coder := fj_t1
PNR_SOURCE_fj_mq_coder := rtl/mq/fj_mq_coder.sv
PNR_PARENT_fj_mq_coder := fj_mq
# fj_dwt and fj_rate are too large for one run: we lay out the first level of the cascade,
# which has the longest lines, and one of the eight hull engines
PNR_SOURCE_fj_dwt_level := rtl/dwt/fj_dwt_level.sv
PNR_TOP_fj_dwt_level := rtl/dwt/fj_dwt.sv
PNR_PARAMETERS_fj_dwt_level := LEVEL=1 FIFO_DEPTH=Level1FifoDepth
PNR_SOURCE_fj_rate_hull := rtl/rate/fj_rate_hull.sv
PNR_TOP_fj_rate_hull := rtl/rate/fj_rate_hull_pool.sv
# The level's ports meet registers of the levels beside it in fj_dwt, and two of them (in_ready and
# desc_ready) follow their inputs through logic. Timed on the virtual clock, such a path must
# outlast the spread of the tree for hold, so the tree is held to a skew of 50 ps.
PNR_CLOCK_SKEW_fj_dwt_level := 50
# The virtual clock of the ports spans the whole tree, so every port path pays its spread.
# fj_t2 and fj_cbuild lost 124 and 92 ps of setup to it on their default trees, so their
# trees are held to 50 ps as well.
PNR_CLOCK_SKEW_fj_t2 := 50
PNR_CLOCK_SKEW_fj_cbuild := 50
PNR_CLOCK_SKEW = $(PNR_CLOCK_SKEW_$(PNR_UNIT))
pnr_source = $(or $(PNR_SOURCE_$(1)),rtl/$(patsubst fj_%,%,$(1))/$(1).sv)
PNR_UNIT_DIR = $(PNR_DIR)/$(PNR_UNIT)
PNR_WRAPPER = $(PNR_UNIT_DIR)/src/$(PNR_UNIT)_flat.sv
PNR_NETLIST = $(CURDIR)/$(PNR_UNIT_DIR)/eq/in/$(PNR_UNIT)_flat.v
PNR_RESULTS = $(PNR_UNIT_DIR)/flow/results/asap7/$(PNR_UNIT)/base
PNR_REPORTS = $(PNR_UNIT_DIR)/flow/reports/asap7/$(PNR_UNIT)/base

.PHONY: pnr pnr-unit pnr-synth pnr-layout pnr-check pnr-eq
pnr:
	@test -n "$$FLOW_HOME" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_DIR); failed=0; \
	for unit in $(PNR_UNITS); do \
	  if $(MAKE) --no-print-directory -f $(THIS_MAKEFILE) pnr-unit PNR_UNIT=$$unit > $(PNR_DIR)/$$unit.log 2>&1; \
	  then echo "PASS $$unit"; else echo "FAIL $$unit, see $(PNR_DIR)/$$unit.log"; failed=$$((failed + 1)); fi; \
	done; \
	[ $$failed = 0 ]

pnr-unit:
	$(MAKE) --no-print-directory -f $(THIS_MAKEFILE) pnr-synth
	$(MAKE) --no-print-directory -f $(THIS_MAKEFILE) pnr-layout
	$(MAKE) --no-print-directory -f $(THIS_MAKEFILE) pnr-check
	$(MAKE) --no-print-directory -f $(THIS_MAKEFILE) pnr-eq

pnr-synth:
	@test -n "$(PNR_UNIT)" || { echo "pnr: PNR_UNIT is not set"; exit 1; }
	@mkdir -p $(PNR_UNIT_DIR)/src $(PNR_UNIT_DIR)/eq/in
	$(PYTHON) pnr/flat_top.py --unit $(PNR_UNIT) --file $(call pnr_source,$(PNR_UNIT)) \
	  --top $(or $(PNR_TOP_$(PNR_UNIT)),rtl/fj_top.sv) $(addprefix --parent ,$(PNR_PARENT_$(PNR_UNIT))) \
	  $(addprefix --parameter ,$(PNR_PARAMETERS_$(PNR_UNIT))) --interfaces rtl/pkg -o $(PNR_WRAPPER)
	DESIGN_NAME=$(PNR_UNIT)_flat $(call PNR_SYNTH_CMD,$(PNR_UNIT),$(PNR_UNIT_DIR)/eq/in,$(PNR_WRAPPER)) \
	  > $(PNR_UNIT_DIR)/synth.log 2>&1

# A second call goes on from the last finished step while the netlist and SDC are unchanged
pnr-layout:
	@test -f $(PNR_NETLIST) || { echo "pnr: $(PNR_NETLIST) is missing"; exit 1; }
	keep=; results=$(CURDIR)/$(PNR_RESULTS); \
	if cmp -s $(PNR_NETLIST) $$results/1_2_yosys.v && cmp -s $(PNR_SDC) $$results/1_2_yosys.sdc; then \
	  keep="-o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc"; fi; \
	$(PNR_FLOW_CMD) DESIGN_CONFIG=$(PNR_HOME)/config.mk WORK_HOME=$(CURDIR)/$(PNR_UNIT_DIR)/flow $$keep \
	  PNR_UNIT=$(PNR_UNIT) PNR_NETLIST=$(PNR_NETLIST) PNR_HOME=$(PNR_HOME) \
	  $(addprefix CORE_UTILIZATION=,$(PNR_UTILIZATION_$(PNR_UNIT))) > $(PNR_UNIT_DIR)/layout.log 2>&1

pnr-check:
	$(PYTHON) pnr/check_reports.py $(PNR_REPORTS) $(PNR_UNIT_DIR)/flow/logs/asap7/$(PNR_UNIT)/base

# Where the reference lists an x that the text leaves open (a read past a memory's end, say),
# the proof lets that x take any value.
pnr-eq:
	@test -f $(PNR_RESULTS)/6_final.v || { echo "pnr: $(PNR_RESULTS)/6_final.v is missing"; exit 1; }
	$(call PNR_REF_CMD,$(PNR_UNIT),$(PNR_UNIT_DIR)/eq/in,-f dv/macros/macros.f $(PNR_WRAPPER)) \
	  > $(PNR_UNIT_DIR)/eq/ref.log 2>&1
	cp $(PNR_RESULTS)/6_final.v $(PNR_UNIT_DIR)/eq/in/net.v
	cd $(PNR_UNIT_DIR)/eq || exit 1; golden_x=free; \
	  if grep -qE '^(x|undriven|full_case|parallel_case) ' in/ref.findings; then golden_x=dont_care; fi; \
	  $(call PNR_EQ_JOB,$(PNR_UNIT)) > job.yaml && $(PNR_EQ_CMD) > run.log 2>&1; \
	  status=$$?; tail -3 run.log; [ $$status = 0 ] || { echo "pnr: no proof for $(PNR_UNIT), exit $$status"; exit 1; }

# Gate level: the netlist of make synth runs reset_idle and the short case of top_short from
# X, in the four-state simulator with each test's own harness. A run passes only on the test's
# PASS line, so a control output that is X after reset or a codestream byte that differs from
# the model fails it. GATE_TESTS runs a subset.

GATE_DIR := $(BUILD)/gate
GATE_NETLIST ?= $(SYNTH_DIR)/$(SYNTH_TOP).v
GATE_TESTS ?= reset_idle top_short
GATE_SEED ?= 1
gate_build = $(call test_dir,$(call build_of,$(1)),fourstate)

.PHONY: pnr-gate
pnr-gate: SIM4_FLAGS = $(GATE_SIM4_FLAGS)
pnr-gate:
	@test -f $(GATE_NETLIST) || { echo "pnr-gate: $(GATE_NETLIST) is missing, run make synth"; exit 1; }
	@test -n "$(GATE_CELL_MODELS)" || { echo "pnr-gate: no cell models under FLOW_HOME"; exit 1; }
	@failed=0; \
	$(foreach test,$(GATE_TESTS),\
	  test "$$(cat $(call gate_build,$(test))/build.status 2>/dev/null)" = ok || \
	    $(MAKE) --no-print-directory -f $(THIS_MAKEFILE) TESTS=$(test) SIMULATORS=fourstate \
	    $(call gate_build,$(test))/build.status; \
	  mkdir -p $(GATE_DIR)/$(test); \
	  if test "$$(cat $(call gate_build,$(test))/build.status)" = ok \
	    && cp $(call gate_build,$(test))/{harness.so,$(SIM4_ROOT).sv} $(GATE_DIR)/$(test)/ \
	    && printf '%s\n' $(GATE_NETLIST) $(GATE_CELL_MODELS) -f dv/macros/macros.f > $(GATE_DIR)/$(test)/gate.f \
	    && { $(call SIM4_BUILD,$(GATE_DIR)/$(test)/gate.f,$(GATE_DIR)/$(test)); } > $(GATE_DIR)/$(test)/build.log 2>&1 \
	    && $(GATE_DIR)/$(test)/sim +test=$(test) +seed=$(GATE_SEED) +cycles=$($(test)_CYCLES) $($(test)_ARGS) \
	      $(call SIM4_RUN_ARGS,$(GATE_SEED)) +short=1 < /dev/null > $(GATE_DIR)/$(test)/run.log 2>&1 \
	    && grep -qx "PASS $(test) seed=$(GATE_SEED)" $(GATE_DIR)/$(test)/run.log; \
	  then echo "PASS $(test) gate level"; \
	  else echo "FAIL $(test) gate level, see $(GATE_DIR)/$(test)"; failed=$$((failed + 1)); fi;) \
	[ $$failed = 0 ]
