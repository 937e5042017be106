[tasks]
depth2
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang -DFORMAL -I. --top fn_fifo -G WIDTH=4 -G DEPTH=2 fn_fifo.sv fn_fifo_props.sv
depth4: read_slang -DFORMAL -I. --top fn_fifo -G WIDTH=4 -G DEPTH=4 fn_fifo.sv fn_fifo_props.sv
prep -top fn_fifo

[files]
../../rtl/common/fn_assert.svh
../../rtl/common/fn_fifo.sv
../props/fn_fifo_props.sv
