[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I. --top fn_skid -G WIDTH=4 fn_skid.sv fn_skid_props.sv
prep -top fn_skid

[files]
../../rtl/common/fn_assert.svh
../../rtl/common/fn_skid.sv
../props/fn_skid_props.sv
