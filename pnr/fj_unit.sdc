# Layout constraints of one unit, ASAP7 units (ps)

set clock_period 1739
set port_max_delay 520
set port_min_delay 40

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Every port meets a register of a neighbouring unit, which is given 30% of the cycle. The
# ports are timed on a virtual clock, so that the router can give it the latency of this
# unit's own tree; the neighbours' registers see a tree like it.
create_clock -name clk_port -period $clock_period
set_clock_uncertainty 50 [get_clocks clk_port]
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_port -max $port_max_delay $data_inputs
set_input_delay -clock clk_port -min $port_min_delay $data_inputs
set_output_delay -clock clk_port -max $port_max_delay [all_outputs]
set_output_delay -clock clk_port -min $port_min_delay [all_outputs]

# The reset net has no buffers until the resizer builds its tree during placement, so it
# stays untimed until then; pnr/time_reset.tcl lifts this exception.
set_false_path -from [get_ports rst_n]
