+incdir+rtl/common
rtl/sched/fn_sched_pkg.sv
rtl/sched/fn_sched_banks.sv
rtl/sched/fn_sched_fetch.sv
rtl/sched/fn_sched_decode.sv
rtl/sched/fn_sched_queue.sv
rtl/sched/fn_sched_counters.sv
rtl/sched/fn_sched_issue.sv
rtl/sched/fn_sched_complete.sv
rtl/sched/fn_sched_ctrl.sv
rtl/sched/fn_sched.sv
