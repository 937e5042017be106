-f dv/top/npu_tb_harness.f
dv/top/fn_npu_monitor.sv
dv/top/tb_fn_npu_tree.sv
