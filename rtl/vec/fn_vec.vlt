`verilator_config

// Commands, step parameters and context settings carry fields for other units.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vec/fn_vec.sv" -match "*'cmd_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vec/fn_vec.sv" -match "*'ops_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vec/fn_vec.sv" -match "*'step'*"

// Only lanes 0 to 7 serve the token unit's reciprocals.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vec/fn_vec.sv" -match "*'rcp_out'*"

// The shared FP package serves every unit, and its classifiers ignore the sign.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/fn_fp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/fn_fp_pkg.sv"

// Assertions are disabled in reset, which reads as a synchronous use of rst_ni.
lint_off -rule SYNCASYNCNET -file "*rtl/vec/fn_vec.sv" -match "*'rst_ni'*"
