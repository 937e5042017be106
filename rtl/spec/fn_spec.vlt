// Lint waivers of the speculation controller, each with its reason
`verilator_config

// HANDOFF carries no operands that the controller needs beyond its context and epoch.
lint_off -rule UNUSEDSIGNAL -file "*rtl/spec/fn_spec_argmax.sv" -match "*'cmd_i'*"
