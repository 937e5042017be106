+incdir+rtl/common
rtl/spad/fn_spad_arb.sv
rtl/spad/fn_spad.sv
