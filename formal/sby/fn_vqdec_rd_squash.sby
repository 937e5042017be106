[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I. --top fn_vqdec_rd fn_pkg.sv fn_axi_pkg.sv fn_vqdec_pkg.sv fn_skid.sv fn_vqdec_queue.sv fn_vqdec_rd.sv fn_vqdec_rd_squash_props.sv
prep -top fn_vqdec_rd

[files]
../../rtl/common/fn_assert.svh
../../rtl/pkg/fn_pkg.sv
../../rtl/pkg/fn_axi_pkg.sv
../../rtl/vqdec/fn_vqdec_pkg.sv
../../rtl/common/fn_skid.sv
../../rtl/vqdec/fn_vqdec_queue.sv
../../rtl/vqdec/fn_vqdec_rd.sv
../props/fn_vqdec_rd_squash_props.sv
