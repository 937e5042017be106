-f rtl/fn_npu.f
dv/common/fn_mem_pkg.sv
dv/common/fn_lpddr_model.sv
dv/common/fn_nms_model.sv
dv/common/fn_lite_if.sv
dv/common/fn_host_pkg.sv
dv/top/fn_sched_drain_events.sv
dv/top/fn_npu_monitor.sv
dv/top/tb_fn_npu_perf.sv
dv/top/fn_npu_cover.sv
dv/top/fn_regs_ctx_cover.sv
