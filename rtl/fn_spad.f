+incdir+rtl/common
rtl/spad/fn_spad.sv
