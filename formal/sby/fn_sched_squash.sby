[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I. --top fn_sched fn_pkg.sv fn_regs_pkg.sv fn_sched_pkg.sv fn_sched_banks.sv fn_sched_fetch.sv fn_sched_decode.sv fn_sched_queue.sv fn_sched_counters.sv fn_sched_issue.sv fn_sched_complete.sv fn_sched_ctrl.sv fn_sched.sv fn_sched_squash_props.sv
prep -top fn_sched

[files]
../../rtl/common/fn_assert.svh
../../rtl/pkg/fn_pkg.sv
../../rtl/pkg/fn_regs_pkg.sv
../../rtl/sched/fn_sched_pkg.sv
../stubs/fn_sched_banks.sv
../../rtl/sched/fn_sched_fetch.sv
../../rtl/sched/fn_sched_decode.sv
../../rtl/sched/fn_sched_queue.sv
../../rtl/sched/fn_sched_counters.sv
../../rtl/sched/fn_sched_issue.sv
../../rtl/sched/fn_sched_complete.sv
../../rtl/sched/fn_sched_ctrl.sv
../../rtl/sched/fn_sched.sv
../props/fn_sched_squash_props.sv
