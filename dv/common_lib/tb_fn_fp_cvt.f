+incdir+rtl/common
rtl/common/fn_fp_pkg.sv
rtl/common/fn_int32_to_fp32.sv
rtl/common/fn_fp16_to_fp32.sv
rtl/common/fn_fp32_to_fp16.sv
rtl/common/fn_fp32_to_int8.sv
dv/common_lib/fp_stimulus_pkg.sv
dv/common_lib/tb_fn_fp_cvt.sv
