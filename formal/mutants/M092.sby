# The mutant keeps term_q, the term counter of the order-m stage, through reset instead of clearing
# it. A start and a clear set it to zero, and it is read for the term being issued, which needs a
# running walk, and a walk runs only after a start. The proof shows that terms are issued only while
# a walk runs and that a running walk has cleared the counter since the last reset, so the reset
# value is never read. Everything else of the two trees is the same, so it runs on the clean tree,
# with the block buffer's read data free: the mutated register loads itself asynchronously, which
# the proof flow reads as a logic loop.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I{gold}/rtl/common --top fn_rot_mix {gold}/rtl/pkg/fn_pkg.sv {gold}/rtl/common/fn_fp_pkg.sv {gold}/rtl/rot/fn_rot_table_pkg.sv {gold}/rtl/rot/fn_rot_pkg.sv {gold}/formal/stubs/fn_ram_1r1w.sv {gold}/rtl/rot/fn_rot_mix.sv {gold}/formal/mutants/M092_check.sv
prep -top fn_rot_mix
