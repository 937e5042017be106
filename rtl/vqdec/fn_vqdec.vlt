// Lint waivers of the draft decompressor, each with its reason
`verilator_config

// Operand layouts are overlaid on one command, and each block reads the fields of its own opcode.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vqdec/fn_vqdec*.sv" -match "*_ops'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vqdec/fn_vqdec_gen.sv" -match "*'cmd_i'*"

// Trackers and matrix records travel whole, and the read path and the lookup use a few fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vqdec/fn_vqdec_rd.sv" -match "*'entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vqdec/fn_vqdec_stream.sv" -match "*'matrix'*"

// The queues are kept from filling by credits, so their ready outputs are left open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/vqdec/fn_vqdec_*.sv"
