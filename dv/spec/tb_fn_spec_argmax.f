+incdir+rtl/common
rtl/spec/fn_spec_argmax.sv
dv/spec/spec_tb_pkg.sv
dv/spec/tb_fn_spec_argmax.sv
