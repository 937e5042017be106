-f rtl/fn_regs.f
dv/regs/tb_fn_regs.sv
