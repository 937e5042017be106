+incdir+rtl/common
-f rtl/fn_dma.f
-f rtl/fn_spad.f
dv/common/fn_mem_pkg.sv
dv/common/fn_lpddr_model.sv
dv/dma/tb_fn_dma.sv
