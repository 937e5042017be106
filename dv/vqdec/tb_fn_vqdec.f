-f rtl/fn_vqdec.f
dv/common/fn_nms_model.sv
dv/vqdec/tb_fn_vqdec.sv
