TESTS += mem_unit
mem_unit_TOP    := fj_mem_tb
mem_unit_F      := dv/tests/mem/tb.f
mem_unit_CPP    := dv/tests/mem/mem_unit.cpp dv/harness/axi_mem.cpp
mem_unit_SEEDS  := 1 2 3
mem_unit_CYCLES := 350000
mem_unit_ARGS   :=

# The short case alone, with its own watchdog
$(eval $(call short_test,mem_unit,8000))
