+incdir+rtl/common
-f rtl/fn_spad.f
dv/spad/tb_fn_spad_xbar.sv
