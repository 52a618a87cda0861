# Slot ownership, block tags and the dispatch lag bound of the scheduler at
# the small size. The ownership task checks to a depth of 16 cycles that no
# slot or tag is lost or duplicated and that every slot is freed exactly once
# per block. The lag task is proved by k-induction with one-unit jobs, and
# takes the candidates, the coders' state and the channels' backlog as free
# inputs, under the rule by which a candidate stays, which the ownership task
# checks.
[tasks]
ownership
lag

[options]
ownership: mode bmc
ownership: depth 16
lag: mode prove
lag: depth 8
# Each task takes a few CPU minutes, which a loaded machine stretches well
# past ten
timeout 1800

[engines]
ownership: abc bmc3
lag: smtbmc yices

[script]
ownership: !sed -f fj_sched_small.sed -f fj_sched_narrow.sed fj_pkg.sv > fj_pkg_small.sv
ownership: !sed -f fj_sched_small.sed -f fj_sched_narrow.sed fj_sched_pkg.sv > fj_sched_pkg_small.sv
lag: !sed -f fj_sched_small.sed -f fj_sched_lag.sed fj_pkg.sv > fj_pkg_small.sv
lag: !sed -f fj_sched_small.sed -f fj_sched_lag.sed fj_sched_pkg.sv > fj_sched_pkg_small.sv
ownership: read_slang --top fj_sched_dispatch_formal -G ProveLag=0 fj_pkg_small.sv fj_ram_macro_pkg.sv fj_sched_pkg_small.sv fj_rr_arb.sv fj_ram_1r1w_macro.sv fj_ram_1r1w.sv fj_sched_grant.sv fj_sched_tags.sv fj_sched_dispatch.sv fj_sched_dispatch_formal.sv
lag: read_slang --top fj_sched_dispatch_formal -G ProveOwnership=0 fj_pkg_small.sv fj_ram_macro_pkg.sv fj_sched_pkg_small.sv fj_rr_arb.sv fj_ram_1r1w_macro.sv fj_ram_1r1w.sv fj_sched_grant.sv fj_sched_tags.sv fj_sched_dispatch.sv fj_sched_dispatch_formal.sv
prep -top fj_sched_dispatch_formal
flatten
# Any order of virtual times and any eligibility is allowed here, which
# covers every arbitration outcome; ownership must hold whichever channel wins
ownership: cutpoint w:u_dut.vtime_q w:u_dut.start_beats_q w:u_dut.finish_beats_q w:u_dut.eligible_q
ownership: opt_clean -purge
# The lag bound holds for any candidate, coder and backlog the slots could
# offer, so they are free here
lag: cutpoint w:u_dut.cand_valid_q w:u_dut.cand_work_q w:u_dut.coder_jobs_q w:u_dut.busy_q
# The slot logic is outside the lag bound's cone
lag: opt_clean -purge

[files]
fj_sched_small.sed
fj_sched_narrow.sed
fj_sched_lag.sed
../../pkg/fj_pkg.sv
../../common/fj_ram_macro_pkg.sv
../fj_sched_pkg.sv
../../common/fj_rr_arb.sv
../../common/fj_ram_1r1w_macro.sv
../../common/fj_ram_1r1w.sv
../fj_sched_grant.sv
../fj_sched_tags.sv
../fj_sched_dispatch.sv
fj_sched_dispatch_formal.sv
