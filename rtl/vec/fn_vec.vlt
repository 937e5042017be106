`verilator_config

// Commands, step parameters and context settings carry fields for other units.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vec/fn_vec_ctrl.sv" -match "*'cmd_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vec/fn_vec_ctrl.sv" -match "*'step'*"

// The feed and the output side each read only the command and pass fields they need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vec/fn_vec_feed.sv" -match "*'command_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vec/fn_vec_feed.sv" -match "*'pass_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vec/fn_vec_feed.sv" -match "*'ops'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vec/fn_vec_output.sv" -match "*'command_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vec/fn_vec_output.sv" -match "*'pass_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vec/fn_vec_output.sv" -match "*'ops'*"

// Only lanes 0 to 7 serve the token unit's reciprocals.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vec/fn_vec.sv" -match "*'rcp_out'*"

// The shared FP package serves every unit, and its classifiers ignore the sign.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/fn_fp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/fn_fp_pkg.sv"
