+incdir+rtl/common
rtl/spec/fn_spec_pkg.sv
rtl/spec/fn_spec_noise_table_pkg.sv
rtl/spec/fn_spec_threefry.sv
rtl/spec/fn_spec_noise.sv
dv/spec/tb_fn_spec_noise.sv
