-f rtl/fn_spec.f
dv/spec/tb_fn_spec_walk.sv
