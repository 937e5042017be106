-f rtl/fn_rot.f
dv/rot/tb_fn_rot.sv
