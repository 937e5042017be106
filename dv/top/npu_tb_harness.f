// Design, memory models, host and test plan cover binds of the top-level testbenches, with the
// folder of their harness
-f rtl/fn_npu.f
+incdir+dv/top
dv/common/fn_mem_pkg.sv
dv/common/fn_lpddr_model.sv
dv/common/fn_nms_model.sv
dv/common/fn_lite_if.sv
dv/common/fn_host_pkg.sv
dv/top/fn_sched_drain_events.sv
dv/top/fn_npu_cover.sv
dv/top/fn_regs_ctx_cover.sv
dv/top/fn_rot_cover.sv
dv/top/fn_fault_cover.sv
