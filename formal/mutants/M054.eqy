# The mutant takes the key row from channel_d instead of channel_q. In the row state, channel_d
# still holds channel_q where the key row is set, and is stepped only after it, so the generator
# is unchanged. Assertions are left out, and every name but the ports and the flop outputs is
# hidden, so the proof is cut only at state and ports.
[gold]
read_slang -DSYNTHESIS -I{gold}/rtl/common {gold}/rtl/pkg/fn_pkg.sv {gold}/rtl/pkg/fn_axi_pkg.sv {gold}/rtl/dma/fn_dma_pkg.sv {gold}/rtl/dma/fn_dma_wr_gen.sv --top fn_dma_wr_gen
prep -top fn_dma_wr_gen
rename -hide w:* x:* %d t:* %x:+[Q] w:* %i %d

[gate]
read_slang -DSYNTHESIS -I{gate}/rtl/common {gate}/rtl/pkg/fn_pkg.sv {gate}/rtl/pkg/fn_axi_pkg.sv {gate}/rtl/dma/fn_dma_pkg.sv {gate}/rtl/dma/fn_dma_wr_gen.sv --top fn_dma_wr_gen
prep -top fn_dma_wr_gen
rename -hide w:* x:* %d t:* %x:+[Q] w:* %i %d

[strategy sat]
use sat
depth 1
