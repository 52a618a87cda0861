-f dv/tests/top/tb.f
dv/tests/perf/fj_perf_monitor.sv
dv/tests/perf/fj_perf_bind.sv
