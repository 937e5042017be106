-f rtl/fn_regs.f
rtl/fn_npu.sv
