[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I. --top fn_sched_counters fn_pkg.sv fn_sched_pkg.sv fn_sched_counters.sv fn_sched_counters_props.sv
prep -top fn_sched_counters

[files]
../../rtl/common/fn_assert.svh
../../rtl/pkg/fn_pkg.sv
../../rtl/sched/fn_sched_pkg.sv
../../rtl/sched/fn_sched_counters.sv
../props/fn_sched_counters_props.sv
