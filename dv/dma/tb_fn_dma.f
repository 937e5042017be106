+incdir+rtl/common
-f rtl/fn_dma.f
-f rtl/fn_spad.f
dv/common/fn_mem_pkg.sv
dv/common/fn_lpddr_model.sv
dv/spad/fn_spad_arb_check.sv
dv/dma/tb_fn_dma.sv
formal/props/fn_dma_rd_port_props.sv
formal/props/fn_dma_wr_props.sv
formal/props/fn_squash_queue_shadow.sv
formal/props/fn_dma_rd_port_squash_props.sv
formal/props/fn_dma_kv_align_squash_props.sv
formal/props/fn_dma_wr_squash_props.sv
