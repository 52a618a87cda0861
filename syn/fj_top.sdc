# Firth-J2K timing constraints, ASAP7 units (ps)

set clock_period 1739
set clock_uncertainty 50
set port_max_delay 520
set port_min_delay 40

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

# All ports are synchronous to clk. The interconnect and the interrupt
# controller are assumed to register at their side, so 30% of the cycle is
# given to the outside on every port, with a small hold requirement.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $port_max_delay $data_inputs
set_input_delay -clock clk -min $port_min_delay $data_inputs
set_output_delay -clock clk -max $port_max_delay [all_outputs]
set_output_delay -clock clk -min $port_min_delay [all_outputs]
