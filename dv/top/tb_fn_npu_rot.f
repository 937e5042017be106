-f dv/top/npu_tb_harness.f
dv/top/tb_fn_npu_rot.sv
