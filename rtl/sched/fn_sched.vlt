// Lint waivers of the command scheduler, each with its reason
`verilator_config

// Operand layouts are overlaid on one instruction, and each stage reads only the fields it needs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/fn_sched_*.sv" -match "*_ops'*"

// The active set, the step and queue entries travel as whole records, and a stage reads a few fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/fn_sched_*.sv" -match "*'cfg_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/fn_sched_*.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/fn_sched_*.sv" -match "*'step_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/fn_sched_*.sv" -match "*'entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/fn_sched_*.sv" -match "*'cmp_head'*"
