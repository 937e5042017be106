+incdir+rtl/common
rtl/common/fn_arb_rr.sv
rtl/common/fn_rst_sync.sv
dv/common_lib/tb_fn_arb_rr.sv
formal/props/fn_arb_rr_props.sv
