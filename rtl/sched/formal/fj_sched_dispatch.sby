# Slot ownership and the dispatch lag bound of the scheduler at the small
# size. Ownership is proved by k-induction and the lag bound by PDR, so both
# hold at every depth. The lag task assumes the ownership invariants that the
# first task proves.
[tasks]
ownership
lag

[options]
ownership: mode prove
ownership: depth 10
lag: mode prove
timeout 900

[engines]
ownership: smtbmc yices
lag: abc pdr

[script]
!sed -f fj_sched_small.sed fj_pkg.sv > fj_pkg_small.sv
!sed -f fj_sched_small.sed fj_sched_pkg.sv > fj_sched_pkg_small.sv
ownership: read_slang --top fj_sched_dispatch_formal -G ProveLag=0 fj_pkg_small.sv fj_ram_macro_pkg.sv fj_sched_pkg_small.sv fj_rr_arb.sv fj_ram_1r1w_macro.sv fj_ram_1r1w.sv fj_sched_dispatch.sv fj_sched_dispatch_formal.sv
lag: read_slang --top fj_sched_dispatch_formal -G ProveOwnership=0 fj_pkg_small.sv fj_ram_macro_pkg.sv fj_sched_pkg_small.sv fj_rr_arb.sv fj_ram_1r1w_macro.sv fj_ram_1r1w.sv fj_sched_dispatch.sv fj_sched_dispatch_formal.sv
prep -top fj_sched_dispatch_formal
flatten
# Any order of virtual times is allowed here, which covers every arbitration
# outcome; ownership must hold whichever channel wins
ownership: cutpoint w:u_dut.vtime_q
# The lag bound holds for any candidate the slots could offer, so they are
# free here under the rule that a candidate stays until its channel is served
lag: cutpoint w:u_dut.cand_valid_q w:u_dut.cand_work_q w:u_dut.coder_busy_q

[files]
fj_sched_small.sed
../../pkg/fj_pkg.sv
../../common/fj_ram_macro_pkg.sv
../fj_sched_pkg.sv
../../common/fj_rr_arb.sv
../../common/fj_ram_1r1w_macro.sv
../../common/fj_ram_1r1w.sv
../fj_sched_dispatch.sv
fj_sched_dispatch_formal.sv
