# The mutant selects the row source with src_d instead of src_q. The two differ only in the
# idle state, where a new command is taken, and the select is used only in the row state, so
# the issue stage is unchanged. Assertions are left out, and every name but the ports and the
# flop outputs is hidden, so the proof is cut only at state and ports.
[gold]
read_slang -DSYNTHESIS -I{gold}/rtl/common {gold}/rtl/pkg/fn_pkg.sv {gold}/rtl/common/fn_fp_pkg.sv {gold}/rtl/tensor/fn_tensor_pkg.sv {gold}/rtl/tensor/fn_tensor_issue.sv --top fn_tensor_issue
prep -top fn_tensor_issue
rename -hide w:* x:* %d t:* %x:+[Q] w:* %i %d

[gate]
read_slang -DSYNTHESIS -I{gate}/rtl/common {gate}/rtl/pkg/fn_pkg.sv {gate}/rtl/common/fn_fp_pkg.sv {gate}/rtl/tensor/fn_tensor_pkg.sv {gate}/rtl/tensor/fn_tensor_issue.sv --top fn_tensor_issue
prep -top fn_tensor_issue
rename -hide w:* x:* %d t:* %x:+[Q] w:* %i %d

[strategy sat]
use sat
depth 1
