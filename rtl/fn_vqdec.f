+incdir+rtl/common
rtl/vqdec/fn_vqdec_pkg.sv
rtl/vqdec/fn_vqdec_queue.sv
rtl/vqdec/fn_vqdec_gen.sv
rtl/vqdec/fn_vqdec_rd.sv
rtl/vqdec/fn_vqdec_books.sv
rtl/vqdec/fn_vqdec_stream.sv
rtl/vqdec/fn_vqdec.sv
