# The mutant makes the default of the issue stage's half flag scale_half_d = scale_half_d, so the
# flag keeps the value the walk last assigned instead of taking scale_half_q. The walk assigns it
# at a command start and on each scales beat, and the register loads it at every edge, so after
# that first assignment the held value is scale_half_q and the two trees agree. Only a reset
# tells them apart: it clears the register but not the held value. The flag is read only in the
# scales state, and the proof shows that the walk has assigned it since the last reset whenever
# it is in that state, so a stale value is never read. This reads the mutated block as settling
# once per cycle, which a synchronous design relies on; a simulator that evaluates it on an input
# that changes twice in one time step could keep the first value. The mutated block is a logic
# loop to the proof flow, so the proof runs on the clean tree.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I{gold}/rtl/common --top fn_tensor_issue {gold}/rtl/pkg/fn_pkg.sv {gold}/rtl/common/fn_fp_pkg.sv {gold}/rtl/tensor/fn_tensor_pkg.sv {gold}/rtl/tensor/fn_tensor_issue.sv {gold}/formal/mutants/M096_check.sv
prep -top fn_tensor_issue
