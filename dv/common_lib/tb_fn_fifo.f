+incdir+rtl/common
rtl/common/fn_fifo.sv
rtl/common/fn_skid.sv
dv/common_lib/tb_fn_fifo.sv
formal/props/fn_fifo_props.sv
formal/props/fn_skid_props.sv
