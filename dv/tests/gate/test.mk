# fj_top from power-up: reset and idle ports, every control output known once reset is
# released. make pnr-gate runs it on the netlist of make synth as well.
TESTS += reset_idle
reset_idle_TOP   := fj_top
reset_idle_F     := dv/tests/top/tb.f
reset_idle_CPP   := dv/tests/gate/reset_idle.cpp
reset_idle_SEEDS := 1 2
reset_idle_CYCLES := 500
