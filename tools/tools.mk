# Team tool commands, included by the Makefile

GATESYN ?= gatesyn
POPPY ?= poppy
LAYPNR ?= laypnr
EQCHECK ?= eqcheck

# Four-state simulator. The Makefile compiles the test into harness.so beside the generated
# root module; SIM4_BUILD writes the run script and has the simulator read the design once,
# so a source error is a build error. Assertions are on by default.
SIM4_ROOT := fj_fourstate_root
SIM4_FLAGS :=
SIM4_BUILD = printf '%s\n' '\#!/bin/sh' 'cd $(CURDIR) || exit 3' \
  'exec $(POPPY) sim -f $(1) $(2)/$(SIM4_ROOT).sv --top $(SIM4_ROOT) -sv_lib $(CURDIR)/$(2)/harness $(SIM4_FLAGS) "$$@"' \
  > $(2)/sim && chmod +x $(2)/sim && $(2)/sim --lint-only

# Every register starts at X. -initreg only sets the start of sequential UDP tables, not of
# the design's registers, so the random start of make test-long needs the two-state trial
# on the test top.
SIM4_RUN_ARGS = --seed $(1)
SIM4_RANDOM_RUN_ARGS = --seed $(1) --two-state=random:$(1) --two-state-module $(2)

# Elaboration check: latches, combinational loops, undriven and multiply driven nets
ELAB_CMD = $(GATESYN) lint --top $(ELAB_TOP) --rules chip --no-latches \
  $(addprefix --ours ,$(ELAB_TRUSTED)) $(addprefix --blackbox ,$(ELAB_BLACKBOX)) -f $(ELAB_F)

TOOL_VERSIONS_CMD = $(GATESYN) --version; $(POPPY) --version; $(LAYPNR) --version; $(EQCHECK) --version

# Synthesis of the whole design at the slow corner: standard cells of every ASAP7 RVT group
# at SS, the RAM macros as cells. tools/synth.tcl reads the file list, builds against the SDC
# and writes the memories, the cells by module, the estimate behind the slack and the worst
# SYNTH_PATHS endpoints into the log. The tool reports the estimated slack against the SDC's
# clock on its FLOW-040 line, which the synth target prints. SYNTH_MARGIN (ps) takes that much
# off the period, so that a run at 100 checks the margin kept for the spread between runs.
SYNTH_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS = $(sort $(wildcard $(SYNTH_LIB_DIR)/asap7sc7p5t_*_RVT_SS_*)) \
  $(sort $(wildcard $(SYNTH_LIB_DIR)/fakeram*.lib $(SYNTH_LIB_DIR)/fakeregfile*.lib))
SYNTH_PATHS ?= 20
SYNTH_MARGIN ?= 0
SYNTH_CMD = TMPDIR=/tmp $(GATESYN) tools/synth.tcl $(SYNTH_TOP) $(SYNTH_F) $(SYNTH_SDC) \
  $(SYNTH_DIR)/$(SYNTH_TOP).v $(NPROC) $(SYNTH_PATHS) $(SYNTH_MARGIN) $(SYNTH_LIBS) -- $(ELAB_BLACKBOX) -- $(SYNTH_KEEP)
SYNTH_SUMMARY = grep -E 'FLOW-04[06]' $(SYNTH_DIR)/synth.log

# Layout flow, unit by unit (make pnr). Each unit's flat top is synthesized at the slow
# corner without the platform's multi-bit flip-flop models, under the layout SDC, with
# the stages that guide the equivalence check. The router runs the stock flow, and keeps the
# latency of the ports' virtual clock at the arrival of its own tree. PNR_CLOCK_SKEW (ps), where
# a unit sets it, bounds the skew of its clock tree through -max_skew of clock_tree_synthesis.
PNR_SYNTH_LIBS = $(filter-out %_FAKE.lib,$(SYNTH_LIBS))
PNR_SYNTH_CMD = $(GATESYN) --top $(1)_flat $(addprefix --lib ,$(PNR_SYNTH_LIBS)) --threads $(PNR_CORES) \
  --sdc $(PNR_SDC) --same-polarity $(foreach pattern,$(PNR_DONT_USE),--dont-use '$(pattern)') \
  $(addprefix --blackbox ,$(ELAB_BLACKBOX)) --stages $(2)/stages -o $(2)/$(1)_flat.v \
  -f rtl/fj_top.f $(3)
PNR_FLOW_CMD = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
  POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_ports.tcl \
  $(if $(PNR_CLOCK_SKEW),CTS_ARGS='-max_skew $(PNR_CLOCK_SKEW)')

# Equivalence of a routed unit with its text. The reference keeps the macros as boxes, so
# they are compared at their pins, and their libraries stay out of the job. Only exit 0 is
# a proof.
PNR_EQ_LIBS = $(foreach lib,$(PNR_SYNTH_LIBS),$(if $(findstring /fake,$(lib)),,$(lib)))
PNR_REF_CMD = $(GATESYN) ref --top $(1)_flat $(addprefix --blackbox ,$(ELAB_BLACKBOX)) \
  -o $(2)/ref.v --findings $(2)/ref.findings -f rtl/fj_top.f $(3)
PNR_COMMA := ,
PNR_SPACE := $(subst ,, )
PNR_EQ_JOB = printf '%s\n' \
  "input_paths:" \
  "  - ['in/ref.v', 'in/ref.v.boxes']" \
  "  - ['in/net.v', 'in/ref.v.boxes']" \
  "verilog_design1_top: '$(1)_flat'" \
  "verilog_design2_top: '$(1)_flat'" \
  "liberty_files: [$(subst $(PNR_SPACE),$(PNR_COMMA) ,$(strip $(PNR_EQ_LIBS)))]" \
  "mode: replace" \
  "golden_x: $$golden_x" \
  "coarse_cells: true" \
  "clock: ['clk']" \
  "hints: ['in/stages']" \
  "budget_wall_s: $(PNR_EQ_SECONDS)" \
  "report_json: report.json" \
  "log_file: eqcheck.log"
PNR_EQ_CMD = $(EQCHECK) --config job.yaml

# Gate-level run of the whole design's netlist (make pnr-gate): the four-state simulator on
# the kit's RVT cell models with their specify blocks off, from X
GATE_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))
GATE_SIM4_FLAGS := -nospecify
