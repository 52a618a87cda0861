# Clock tree step of a unit with a mode for each corner

# The step's own commands reach only the first mode, so the reset port is timed and the
# clock propagated in every mode before the tree is built. Propagation ahead of the tree
# changes nothing at the tree step, which builds from the net and not from its timing.
foreach corner $::env(CORNERS) {
  set_mode $corner
  unset_path_exceptions -from [get_ports rst_n]
  set_propagated_clock [get_clocks clk]
}
set_mode [lindex $::env(CORNERS) 0]
