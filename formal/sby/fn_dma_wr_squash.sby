[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I. --top fn_dma_wr fn_pkg.sv fn_axi_pkg.sv fn_regs_pkg.sv fn_dma_pkg.sv fn_skid.sv fn_fifo.sv fn_arb_rr.sv fn_dma_wr_gen.sv fn_dma_wr.sv fn_dma_wr_squash_props.sv
prep -top fn_dma_wr

[files]
../../rtl/common/fn_assert.svh
../../rtl/pkg/fn_pkg.sv
../../rtl/pkg/fn_axi_pkg.sv
../../rtl/pkg/fn_regs_pkg.sv
../../rtl/dma/fn_dma_pkg.sv
../../rtl/common/fn_skid.sv
../../rtl/common/fn_fifo.sv
../../rtl/common/fn_arb_rr.sv
../../rtl/dma/fn_dma_wr_gen.sv
../../rtl/dma/fn_dma_wr.sv
../props/fn_dma_wr_squash_props.sv
