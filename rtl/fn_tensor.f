+incdir+rtl/common
rtl/tensor/fn_tensor_pkg.sv
rtl/tensor/fn_tensor_wfetch.sv
rtl/tensor/fn_tensor_afetch.sv
rtl/tensor/fn_tensor_scales.sv
rtl/tensor/fn_tensor_issue.sv
rtl/tensor/fn_tensor_mac.sv
rtl/tensor/fn_tensor_array.sv
rtl/tensor/fn_tensor_drain.sv
rtl/tensor/fn_tensor.sv
