// Lint waivers, each with its reason
`verilator_config

// The assertion macros of fn_assert.svh disable every check while rst_ni is low, and Verilator
// takes the disable iff for a synchronous use of the asynchronous reset. Only a warning whose
// synchronous use is such a disable iff is waived: a reset used as data in logic (a ready or
// valid gated by it) is still reported. No logic uses the reset as data; handshakes are gated
// by registered out-of-reset flags instead.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni'*disable iff (!( rst_ni))*"

// Packages serve every unit, so a build of one unit uses only part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// The top level leaves unread the responses of write-only scratchpad lanes and status outputs
// that no unit uses yet (DMA read busy, squash fault, fault aborting)
lint_off -rule UNUSEDSIGNAL -file "*rtl/fn_npu.sv"

// The tree shape in the run settings is read only in tree mode, which the speculation controller
// does not run yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/spec/fn_spec.sv" -match "*'run_cfg_i'*"
