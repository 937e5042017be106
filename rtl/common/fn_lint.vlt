// Lint waivers for the common library
`verilator_config

// Assertions use rst_ni in disable iff, which counts as a synchronous use of the reset
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

// The package holds constants and helpers for every unit, and no one unit uses them all
lint_off -rule UNUSEDPARAM -file "*/fn_fp_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/fn_fp_pkg.sv" -match "*function variable*"

// The synchronized reset feeds both the flops' asynchronous reset and the assertions' disable iff
lint_off -rule SYNCASYNCNET -file "*/fn_rst_sync.sv"
