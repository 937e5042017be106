-f rtl/fn_spad.f
syn/fn_spad_reduced/fn_spad_reduced.sv
