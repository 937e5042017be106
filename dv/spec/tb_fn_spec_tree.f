-f rtl/fn_spec.f
+incdir+dv/spec
dv/spec/spec_tb_pkg.sv
dv/spec/tb_fn_spec_tree.sv
