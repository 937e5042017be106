# The mutant selects the row source by src_d instead of src_q in rows_ready. The walk assigns
# src_d a new value only in the idle state, where it takes a command, and rows_ready is read only
# in the rows state, through fire_row. The proof shows on the clean tree that src_d equals src_q
# in the rows state, and that the mutated select then gives the same rows_ready, so the two issue
# stages take the same steps from the same state. The invariant holds in every state of the walk,
# not only in the reachable ones, so the proof takes seconds.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I{gold}/rtl/common --top fn_tensor_issue {gold}/rtl/pkg/fn_pkg.sv {gold}/rtl/common/fn_fp_pkg.sv {gold}/rtl/tensor/fn_tensor_pkg.sv {gold}/rtl/tensor/fn_tensor_issue.sv {gold}/formal/mutants/M018_check.sv
prep -top fn_tensor_issue
