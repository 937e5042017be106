+incdir+dv/regs
-f rtl/fn_regs.f
dv/regs/tb_fn_regs_tree.sv
