-f rtl/fn_rot.f
dv/rot/tb_fn_rot.sv
dv/top/fn_rot_cover.sv
