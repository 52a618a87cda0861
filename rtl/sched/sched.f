rtl/sched/fj_sched_pkg.sv
rtl/sched/fj_sched_blocks.sv
rtl/sched/fj_sched_walker.sv
rtl/sched/fj_sched_admit.sv
rtl/sched/fj_sched_alloc.sv
rtl/sched/fj_sched_grant.sv
rtl/sched/fj_sched_tags.sv
rtl/sched/fj_sched_dispatch.sv
rtl/sched/fj_sched.sv
