# Layout of one unit on ASAP7. The Makefile sets PNR_UNIT, PNR_NETLIST and PNR_HOME.

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)_flat
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_HOME)/fj_unit.sdc

# Timing at the slow and fast corners, macros included
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
PNR_MACROS = $(notdir $(basename $(wildcard $(FLOW_HOME)/platforms/asap7/lef/fakeram*.lef \
  $(FLOW_HOME)/platforms/asap7/lef/fakeregfile*.lef)))
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Register-file pins are reached on M4 from outside the macro
export PRE_GLOBAL_ROUTE_TCL = $(PNR_HOME)/macro_pin_keepout.tcl
export POST_DETAIL_ROUTE_TCL = $(PNR_HOME)/macro_pin_release.tcl

export CORE_UTILIZATION ?= 45
export PLACE_DENSITY_LB_ADDON ?= 0.15

# Hold margin of the repairs (ps), 5 unless the unit has its own. The detailed route took
# 5.2 ps (fj_mq_coder), 7.6 ps (fj_cbuild), about 10 ps (fj_csr), 7 ps (fj_ingest) and 12 ps
# (fj_dwt_level) of hold from paths into macro data pins that the repairs had left at 5 ps.
# fj_dwt_level stays at 15 ps, because with 25 ps both of its repairs ran out of buffers.
PNR_HOLD_MARGIN_fj_mq_coder = 10
PNR_HOLD_MARGIN_fj_cbuild = 10
PNR_HOLD_MARGIN_fj_csr = 10
PNR_HOLD_MARGIN_fj_ingest = 10
PNR_HOLD_MARGIN_fj_dwt_level = 15
export HOLD_SLACK_MARGIN ?= $(or $(PNR_HOLD_MARGIN_$(PNR_UNIT)),5)

# fj_dwt_level's repairs stop at the resizer's buffer limit, so it repeats them with a larger
# allowance and 20 ps of margin after the clock tree and after global route
PNR_HOLD_REPAIR_fj_dwt_level = $(PNR_HOME)/hold_repair.tcl
export PNR_HOLD_REPAIR_MARGIN ?= 20
export PNR_HOLD_REPAIR_BUFFERS ?= 40
export POST_CTS_TCL = $(PNR_HOLD_REPAIR_$(PNR_UNIT))
export POST_GLOBAL_ROUTE_TCL = $(PNR_HOLD_REPAIR_$(PNR_UNIT))

# The reset port is timed from the resizer on
export PRE_RESIZE_TCL = $(PNR_HOME)/time_reset.tcl
export PRE_DETAIL_PLACE_TCL = $(PNR_HOME)/time_reset.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(PNR_HOME)/time_reset.tcl
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/report.tcl

# Ports in a mode for each corner, so that each corner's virtual clock follows that corner's
# own tree. With one mode the fast corner is timed against the slow tree, and the port hold
# budget means nothing there.
export LAYER_PARASITICS_FILE = $(PNR_HOME)/corner_modes.tcl
export PRE_CTS_TCL = $(PNR_HOME)/corner_modes_cts.tcl
