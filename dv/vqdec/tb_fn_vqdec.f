-f rtl/fn_vqdec.f
dv/common/fn_mem_pkg.sv
dv/common/fn_nms_model.sv
dv/vqdec/tb_fn_vqdec.sv
formal/props/fn_vqdec_rd_squash_props.sv
