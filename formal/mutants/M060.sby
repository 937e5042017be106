# The mutant keeps word_q, the codebook writer's word counter, through reset instead of clearing
# it. The counter steps and is read (the last word, and the lane write, which is enabled only
# while active) only while the writer is active, and it is loaded with zero by the read that
# makes the writer active and by a flush. The proof shows that an active writer has loaded the
# counter since the last reset, so the reset value is never read. Everything else of the two
# trees is the same, so it runs on the clean tree, with the lane RAM's read data free: the mutated
# register loads itself asynchronously, which the proof flow reads as a logic loop.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I{gold}/rtl/common --top fn_vqdec_books {gold}/rtl/pkg/fn_pkg.sv {gold}/rtl/pkg/fn_axi_pkg.sv {gold}/rtl/vqdec/fn_vqdec_pkg.sv {gold}/formal/stubs/fn_ram_1r1w.sv {gold}/rtl/vqdec/fn_vqdec_books.sv {gold}/formal/mutants/M060_check.sv
prep -top fn_vqdec_books
