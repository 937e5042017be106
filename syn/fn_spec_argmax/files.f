+incdir+rtl/common
rtl/pkg/fn_pkg.sv
rtl/spec/fn_spec_argmax.sv
