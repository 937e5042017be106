// Lint waivers, each with its reason
`verilator_config

// Assertions are disabled while rst_ni is low, which Verilator takes for a
// synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*.rst_ni'"

// Packages serve every unit, so a build of one unit uses only part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// The top level leaves unread the responses of write-only scratchpad lanes and status outputs
// that no unit uses yet (DMA read busy, squash fault, fault aborting, stale count)
lint_off -rule UNUSEDSIGNAL -file "*rtl/fn_npu.sv"
