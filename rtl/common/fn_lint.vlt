// Lint waivers for the common library
`verilator_config

// The package holds constants and helpers for every unit, and no one unit uses them all
lint_off -rule UNUSEDPARAM -file "*/fn_fp_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/fn_fp_pkg.sv" -match "*function variable*"

// The synchronizer's last stage is the reset of every unit, which the assertion macros of every
// unit also sample in their disable iff. Verilator reports that on the chain at its declaration,
// without the place of the synchronous use, so the pattern of lint/verilator.vlt cannot tell it
// from a use as data, and this file keeps a waiver of its own. The chain feeds no logic but the
// reset pins and the register of the out-of-reset flag.
lint_off -rule SYNCASYNCNET -file "*/fn_rst_sync.sv"
