+incdir+rtl/common
-f rtl/fn_spad.f
dv/spad/fn_spad_arb_check.sv
dv/spad/tb_fn_spad.sv
