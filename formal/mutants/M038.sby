# The mutant keeps window_floor_q through reset instead of clearing it. The window registers are
# recomputed from the step in every cycle, so three cycles after reset they hold the clean values
# whatever reset left in them, and the window is read only with an instruction in D2, so the two
# schedulers are the same at their ports if no instruction reaches D2 in those three cycles. When
# no instruction is in D2 or D3 nothing depends on the window registers, so the D2 timing of the
# two trees is the same, and the proof shows it on the clean tree, with every program: the mutated
# register loads itself asynchronously, which the proof flow reads as a logic loop.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I{gold}/rtl/common --top fn_sched {gold}/rtl/pkg/fn_pkg.sv {gold}/rtl/pkg/fn_regs_pkg.sv {gold}/rtl/sched/fn_sched_pkg.sv {gold}/formal/stubs/fn_sched_banks.sv {gold}/rtl/sched/fn_sched_fetch.sv {gold}/rtl/sched/fn_sched_decode.sv {gold}/rtl/sched/fn_sched_queue.sv {gold}/rtl/sched/fn_sched_counters.sv {gold}/rtl/sched/fn_sched_issue.sv {gold}/rtl/sched/fn_sched_complete.sv {gold}/rtl/sched/fn_sched_ctrl.sv {gold}/rtl/sched/fn_sched.sv {gold}/formal/mutants/M038_check.sv
prep -top fn_sched
