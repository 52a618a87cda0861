`verilator_config
// Lint waivers of the shipped build, each under a comment that gives its reason.
// A waiver names its rule and file, and its signal where the rule allows.

// The packages hold the constants of every unit, of the checkers and of every
// register field, and a build, fj_top included, uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/fj_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/fj_regs_pkg.sv"

// No unit reads req_coder of fj_alloc_if. fj_sched answers the allocation
// requests in order, and the arbiter in fj_mq keeps the coder of each request
// in its own order queue. The member stays for the performance monitor of the
// testbench, which counts coder work by it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/fj_alloc_if.sv" -match "*'req_coder'*"
