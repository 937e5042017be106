rtl/regs/fn_regs_perf.sv
rtl/regs/fn_regs_ctx.sv
rtl/regs/fn_regs.sv
