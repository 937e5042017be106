# The mutant computes has_work_q, the watchdog's work flag, from phase_d instead of phase_q. The two
# differ only when a context leaves or enters the idle phase, and there its queues and outstanding
# lists are empty: END needs them empty, an abort empties them, and nothing is queued while idle.
# The proof shows in the mutated scheduler, with every program, that has_work_q always equals what
# the clean line computes, so the two schedulers are the same at their ports.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I{gate}/rtl/common --top fn_sched {gate}/rtl/pkg/fn_pkg.sv {gate}/rtl/pkg/fn_regs_pkg.sv {gate}/rtl/sched/fn_sched_pkg.sv {gold}/formal/stubs/fn_sched_banks.sv {gate}/rtl/sched/fn_sched_fetch.sv {gate}/rtl/sched/fn_sched_decode.sv {gate}/rtl/sched/fn_sched_queue.sv {gate}/rtl/sched/fn_sched_counters.sv {gate}/rtl/sched/fn_sched_issue.sv {gate}/rtl/sched/fn_sched_complete.sv {gate}/rtl/sched/fn_sched_ctrl.sv {gate}/rtl/sched/fn_sched.sv {gold}/formal/mutants/M037_check.sv
prep -top fn_sched
