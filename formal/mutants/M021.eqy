# The mutant sets last_pass in a branch whose value is read only in the drain state of a command
# with no finish step, and the softmax exp pass always has one, so the control outputs are
# unchanged. Assertions are left out, and every name but the ports and the flop outputs is
# hidden, so the proof is cut only at state and ports.
[gold]
read_slang -DSYNTHESIS -I{gold}/rtl/common {gold}/rtl/pkg/fn_pkg.sv {gold}/rtl/pkg/fn_axi_pkg.sv {gold}/rtl/pkg/fn_regs_pkg.sv {gold}/rtl/common/fn_fp_pkg.sv {gold}/rtl/vec/fn_vec_table_pkg.sv {gold}/rtl/vec/fn_vec_pkg.sv {gold}/rtl/vec/fn_vec_ctrl.sv --top fn_vec_ctrl
prep -top fn_vec_ctrl
rename -hide w:* x:* %d t:* %x:+[Q] w:* %i %d

[gate]
read_slang -DSYNTHESIS -I{gate}/rtl/common {gate}/rtl/pkg/fn_pkg.sv {gate}/rtl/pkg/fn_axi_pkg.sv {gate}/rtl/pkg/fn_regs_pkg.sv {gate}/rtl/common/fn_fp_pkg.sv {gate}/rtl/vec/fn_vec_table_pkg.sv {gate}/rtl/vec/fn_vec_pkg.sv {gate}/rtl/vec/fn_vec_ctrl.sv --top fn_vec_ctrl
prep -top fn_vec_ctrl
rename -hide w:* x:* %d t:* %x:+[Q] w:* %i %d

[strategy sat]
use sat
depth 1
