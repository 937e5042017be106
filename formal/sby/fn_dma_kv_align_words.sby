[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DFN_QUEUED_PROOF -I. --top fn_dma_kv_align fn_pkg.sv fn_axi_pkg.sv fn_dma_pkg.sv fn_fifo.sv fn_ram_1r1w.sv fn_dma_ctx_count.sv fn_dma_kv_align.sv fn_squash_queue_shadow.sv fn_dma_kv_align_squash_props.sv
prep -top fn_dma_kv_align

[files]
../../rtl/common/fn_assert.svh
../../rtl/pkg/fn_pkg.sv
../../rtl/pkg/fn_axi_pkg.sv
../../rtl/dma/fn_dma_pkg.sv
../../rtl/common/fn_fifo.sv
../stubs/fn_ram_1r1w.sv
../../rtl/dma/fn_dma_ctx_count.sv
../../rtl/dma/fn_dma_kv_align.sv
../props/fn_squash_queue_shadow.sv
../props/fn_dma_kv_align_squash_props.sv
