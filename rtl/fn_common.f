+incdir+rtl/common
rtl/pkg/fn_pkg.sv
rtl/pkg/fn_axi_pkg.sv
rtl/pkg/fn_regs_pkg.sv
rtl/common/fn_fp_pkg.sv
rtl/common/fn_fifo.sv
rtl/common/fn_skid.sv
rtl/common/fn_arb_rr.sv
rtl/common/fn_rst_sync.sv
rtl/common/fn_ram_1p.sv
rtl/common/fn_ram_1r1w.sv
rtl/common/fn_fp32_add.sv
rtl/common/fn_fp32_mul.sv
rtl/common/fn_fp32_max.sv
rtl/common/fn_int32_to_fp32.sv
rtl/common/fn_fp16_to_fp32.sv
rtl/common/fn_fp32_to_fp16.sv
rtl/common/fn_fp32_to_int8.sv
