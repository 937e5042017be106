# The mutant keeps ring_q, the ring of the weight fetch, through reset instead of clearing it. The
# ring is loaded from the job when a fetch starts, and it is read (the landed pointer it waits on,
# the request address and the fetch pointer it advances) only while the fetch is loading or
# active or a request is presented; an address with its valid low is not read by the scratchpad.
# The proof shows that in those cycles the ring has been loaded since the last reset, so the reset
# value is never read. Everything else of the two trees is the same, so it runs on the clean tree:
# the mutated register loads itself asynchronously, which the proof flow reads as a logic loop.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I{gold}/rtl/common --top fn_tensor_wfetch {gold}/rtl/pkg/fn_pkg.sv {gold}/rtl/common/fn_fp_pkg.sv {gold}/rtl/tensor/fn_tensor_pkg.sv {gold}/rtl/common/fn_fifo.sv {gold}/rtl/tensor/fn_tensor_wfetch.sv {gold}/formal/mutants/M068_check.sv
prep -top fn_tensor_wfetch
