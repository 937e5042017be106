-f rtl/fn_sched.f
dv/sched/fn_sched_tb_pkg.sv
dv/sched/tb_fn_sched.sv
formal/props/fn_sched_counters_props.sv
formal/props/fn_sched_squash_props.sv
