# The mutant keeps handoff_epoch_q through reset instead of clearing it. The register is read only
# by a HANDOFF that is pending (its take and its completion), and it is loaded in the cycle the
# HANDOFF is accepted, so the reset value is never read: the proof shows that a pending HANDOFF
# has loaded the register since the last reset. Everything else of the two trees is the same, so
# it runs on the clean tree: the mutated register loads itself asynchronously, which the proof flow
# reads as a logic loop.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I{gold}/rtl/common --top fn_spec_argmax {gold}/rtl/pkg/fn_pkg.sv {gold}/rtl/spec/fn_spec_argmax.sv {gold}/formal/mutants/M046_check.sv
prep -top fn_spec_argmax
