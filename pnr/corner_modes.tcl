# Port timing in a mode for each corner, sourced by every step after its SDC
source $::env(PLATFORM_DIR)/setRC.tcl

# A virtual clock has one latency across the scenes of a mode, so with one mode the ports
# are timed against the slow tree at the fast corner and miss hold by the spread of the
# trees. We give each corner a mode of its own, read from the step's SDC, and a scene in
# it. The scenes that the libraries were read into stay bound to the first mode, which the
# first set_mode empties, so they hold no clock and no check.
if {![info exists sdc_file]} {
  error "corner modes: no SDC file in this step"
}
set corner_mode_sdc $::env(RESULTS_DIR)/$sdc_file
set_mode unconstrained
foreach corner $::env(CORNERS) {
  read_sdc -mode $corner $corner_mode_sdc
  define_scene $corner -mode $corner -liberty $::env([string toupper $corner]_LIB_FILES)
}
set_mode [lindex $::env(CORNERS) 0]
