# The mutant takes the generated count from record_d instead of record_q. The record is
# written only when a verify finishes, and the count is read only while the history write
# is awaited, so the two are the same there. Assertions are left out, and every name but the
# ports and the flop outputs is hidden, so the proof is cut only at state and ports.
[gold]
read_slang -DSYNTHESIS -I{gold}/rtl/common {gold}/rtl/pkg/fn_pkg.sv {gold}/rtl/common/fn_fp_pkg.sv {gold}/rtl/pkg/fn_regs_pkg.sv {gold}/rtl/spec/fn_spec_pkg.sv {gold}/rtl/spec/fn_spec_argmax.sv {gold}/rtl/spec/fn_spec_hist.sv {gold}/rtl/spec/fn_spec_commit.sv {gold}/rtl/spec/fn_spec_plan.sv {gold}/rtl/spec/fn_spec_ctx.sv {gold}/rtl/spec/fn_spec_draft.sv {gold}/rtl/spec/fn_spec.sv --top fn_spec
prep -top fn_spec
rename -hide w:* x:* %d t:* %x:+[Q] w:* %i %d

[gate]
read_slang -DSYNTHESIS -I{gate}/rtl/common {gate}/rtl/pkg/fn_pkg.sv {gate}/rtl/common/fn_fp_pkg.sv {gate}/rtl/pkg/fn_regs_pkg.sv {gate}/rtl/spec/fn_spec_pkg.sv {gate}/rtl/spec/fn_spec_argmax.sv {gate}/rtl/spec/fn_spec_hist.sv {gate}/rtl/spec/fn_spec_commit.sv {gate}/rtl/spec/fn_spec_plan.sv {gate}/rtl/spec/fn_spec_ctx.sv {gate}/rtl/spec/fn_spec_draft.sv {gate}/rtl/spec/fn_spec.sv --top fn_spec
prep -top fn_spec
rename -hide w:* x:* %d t:* %x:+[Q] w:* %i %d

[strategy sat]
use sat
depth 1
