-f rtl/fn_spec.f
dv/spec/spec_tb_pkg.sv
dv/spec/tb_fn_spec_parallel.sv
