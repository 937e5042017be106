# The mutant registers the lane offsets of the level step from level_d instead of level_q. The
# level step is re-registered in every cycle and read only through a launch of the draft, which
# needs plan_o.level_ready. level_d differs from level_q only with a begin or a fill, and both
# load the settle count, which holds level_ready low in the next cycle. The proof shows that on
# the clean tree, so every level step that is read was registered from equal values in both trees.
# The inputs of fn_spec_tree are free and its own assertions are left out, so the proof covers
# every input sequence, not only those the controller gives.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I{gold}/rtl/common --top fn_spec_tree {gold}/rtl/pkg/fn_pkg.sv {gold}/rtl/common/fn_fp_pkg.sv {gold}/rtl/spec/fn_spec_pkg.sv {gold}/rtl/spec/fn_spec_tree.sv {gold}/formal/mutants/M118_check.sv
prep -top fn_spec_tree
