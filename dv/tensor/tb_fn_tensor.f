-f rtl/fn_tensor.f
dv/tensor/tb_fn_tensor.sv
