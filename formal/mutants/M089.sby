# The mutant keeps loop_active_q, the open loops of fetch, through reset instead of clearing them.
# Every step start and every kill clears them, and they are read only for the instruction in D1
# (the loop checks and the loop jumps), which fetch holds only once a step has started. The proof
# shows that an instruction in D1 follows a step start since the last reset, so the reset value is
# never read. Everything else of the two trees is the same, so it runs on the clean tree, with the
# program words free: the mutated register loads itself asynchronously, which the proof flow reads
# as a logic loop.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I{gold}/rtl/common --top fn_sched_fetch {gold}/rtl/pkg/fn_pkg.sv {gold}/rtl/pkg/fn_regs_pkg.sv {gold}/rtl/sched/fn_sched_pkg.sv {gold}/rtl/sched/fn_sched_fetch.sv {gold}/formal/mutants/M089_check.sv
prep -top fn_sched_fetch
