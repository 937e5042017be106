+incdir+rtl/common
rtl/dma/fn_dma_pkg.sv
rtl/dma/fn_dma_rd_gen.sv
rtl/dma/fn_dma_ctx_count.sv
rtl/dma/fn_dma_rd_port.sv
rtl/dma/fn_dma_kv_align.sv
rtl/dma/fn_dma_landed.sv
rtl/dma/fn_dma_prog.sv
rtl/dma/fn_dma_rd.sv
rtl/dma/fn_dma_wr_gen.sv
rtl/dma/fn_dma_wr.sv
rtl/dma/fn_dma_hist.sv
rtl/dma/fn_dma.sv
