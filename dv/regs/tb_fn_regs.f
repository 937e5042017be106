-f rtl/fn_regs.f
dv/regs/tb_fn_regs.sv
dv/top/fn_regs_ctx_cover.sv
