-f rtl/fn_fault.f
dv/fault/tb_fn_fault.sv
