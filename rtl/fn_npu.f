-f rtl/fn_regs.f
-f rtl/fn_sched.f
-f rtl/fn_dma.f
-f rtl/fn_spad.f
-f rtl/fn_tensor.f
-f rtl/fn_vec.f
-f rtl/fn_rot.f
-f rtl/fn_spec.f
-f rtl/fn_fault.f
-f rtl/fn_vqdec.f
rtl/regs/fn_restart_meter.sv
rtl/fn_npu.sv
