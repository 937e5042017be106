[tasks]
n3
n4
n5

[options]
mode prove

[engines]
abc pdr

[script]
n3: read_slang -DFORMAL -I. --top fn_arb_rr -G N=3 fn_arb_rr.sv fn_arb_rr_props.sv
n4: read_slang -DFORMAL -I. --top fn_arb_rr -G N=4 fn_arb_rr.sv fn_arb_rr_props.sv
n5: read_slang -DFORMAL -I. --top fn_arb_rr -G N=5 fn_arb_rr.sv fn_arb_rr_props.sv
prep -top fn_arb_rr

[files]
../../rtl/common/fn_assert.svh
../../rtl/common/fn_arb_rr.sv
../props/fn_arb_rr_props.sv
