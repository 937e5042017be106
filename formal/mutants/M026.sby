# The mutant takes the generated count from record_d instead of record_q when a commit is applied.
# The controller writes the record only when a verify finishes, in the verify state, and applies
# the commit in the wait state, when the history write is answered OKAY. The proof shows on the
# clean tree that record_d.generated equals record_q.generated whenever the commit is applied, so
# generated_d, the only signal the mutated line drives, is the same in both trees.
# The race pipeline is read as a free stand-in, since the property does not depend on the tokens.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I{gold}/rtl/common --top fn_spec {gold}/rtl/pkg/fn_pkg.sv {gold}/rtl/common/fn_fp_pkg.sv {gold}/rtl/pkg/fn_regs_pkg.sv {gold}/rtl/spec/fn_spec_pkg.sv {gold}/formal/mutants/fn_spec_race_free.sv {gold}/rtl/spec/fn_spec_argmax.sv {gold}/rtl/spec/fn_spec_hist.sv {gold}/rtl/spec/fn_spec_walk.sv {gold}/rtl/spec/fn_spec_commit.sv {gold}/rtl/spec/fn_spec_plan.sv {gold}/rtl/spec/fn_spec_ctx.sv {gold}/rtl/spec/fn_spec_draft.sv {gold}/rtl/spec/fn_spec_window.sv {gold}/rtl/spec/fn_spec_tree.sv {gold}/rtl/spec/fn_spec.sv {gold}/formal/mutants/M026_check.sv
prep -top fn_spec
