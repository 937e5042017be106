rtl/pkg/fn_axi_pkg.sv
dv/common/fn_mem_pkg.sv
dv/common/fn_lpddr_model.sv
dv/common/fn_nms_model.sv
dv/common/tb_fn_lpddr_model.sv
