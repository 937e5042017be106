// Lint waivers of the DMA, each with its reason
`verilator_config

// Operand layouts are overlaid on one command, and each generator reads the fields of its own opcodes.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/fn_dma_*.sv" -match "*_ops'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/fn_dma_*.sv" -match "*'cmd_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/fn_dma_*.sv" -match "*'step_i'*"

// Bursts travel as whole records, and the trackers and beat plans keep only what they need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/fn_dma_rd_port.sv" -match "*'burst_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/fn_dma_wr.sv" -match "*'plan'*"

// Counts and readies of library FIFOs that cannot fill are left open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/dma/fn_dma_*.sv"
