+incdir+rtl/common
rtl/common/fn_fp_pkg.sv
rtl/common/fn_fp32_add.sv
rtl/common/fn_fp32_mul.sv
rtl/common/fn_fp32_max.sv
dv/common_lib/fp_stimulus_pkg.sv
dv/common_lib/tb_fn_fp32.sv
