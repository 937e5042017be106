+incdir+dv/regs
-f rtl/fn_regs.f
rtl/regs/fn_restart_meter.sv
dv/regs/tb_fn_regs.sv
dv/top/fn_regs_ctx_cover.sv
