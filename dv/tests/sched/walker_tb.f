-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/sched/sched.f
dv/tests/sched/fj_sched_walker_tb.sv
