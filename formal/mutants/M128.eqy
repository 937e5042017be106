# The mutant runs the loop that forms the two softmax partial indices one index past the last.
# The third pass writes acc_index[2] of a two-entry array, which does not exist, so the write is
# dropped and the unit is unchanged. The parts of the unit are read as boxes, because the mutant
# changes only the top module. Assertions are left out, and every name but the ports and the flop
# outputs is hidden, so the proof is cut only at state, ports and the pins of the boxes.
[gold]
read_slang -DSYNTHESIS -I{gold}/rtl/common --blackboxed-module fn_vec_ctrl --blackboxed-module fn_vec_feed --blackboxed-module fn_vec_lane --blackboxed-module fn_vec_delay --blackboxed-module fn_vec_token --blackboxed-module fn_vec_output {gold}/rtl/pkg/fn_pkg.sv {gold}/rtl/pkg/fn_axi_pkg.sv {gold}/rtl/pkg/fn_regs_pkg.sv {gold}/rtl/common/fn_fp_pkg.sv {gold}/rtl/common/fn_fifo.sv {gold}/rtl/common/fn_skid.sv {gold}/rtl/common/fn_arb_rr.sv {gold}/rtl/common/fn_rst_sync.sv {gold}/rtl/common/fn_ram_1p.sv {gold}/rtl/common/fn_ram_1r1w.sv {gold}/rtl/common/fn_fp32_add.sv {gold}/rtl/common/fn_fp32_mul.sv {gold}/rtl/common/fn_fp32_max.sv {gold}/rtl/common/fn_int32_to_fp32.sv {gold}/rtl/common/fn_fp16_to_fp32.sv {gold}/rtl/common/fn_fp32_to_fp16.sv {gold}/rtl/common/fn_fp32_to_int8.sv {gold}/rtl/macros/fakeram7_256x256.sv {gold}/rtl/macros/fakeram7_64x256.sv {gold}/rtl/macros/fakeregfile_128x64.sv {gold}/rtl/vec/fn_vec_table_pkg.sv {gold}/rtl/vec/fn_vec_pkg.sv {gold}/rtl/vec/fn_vec_delay.sv {gold}/rtl/vec/fn_vec_round.sv {gold}/rtl/vec/fn_vec_exp.sv {gold}/rtl/vec/fn_vec_rcp.sv {gold}/rtl/vec/fn_vec_rsqrt.sv {gold}/rtl/vec/fn_vec_qscale.sv {gold}/rtl/vec/fn_vec_lane.sv {gold}/rtl/vec/fn_vec_token.sv {gold}/rtl/vec/fn_vec_reader.sv {gold}/rtl/vec/fn_vec_writer.sv {gold}/rtl/vec/fn_vec_transpose.sv {gold}/rtl/vec/fn_vec_ctrl.sv {gold}/rtl/vec/fn_vec_feed.sv {gold}/rtl/vec/fn_vec_output.sv {gold}/rtl/vec/fn_vec.sv --top fn_vec
prep -top fn_vec
rename -hide w:* x:* %d t:* %x:+[Q] w:* %i %d

[gate]
read_slang -DSYNTHESIS -I{gate}/rtl/common --blackboxed-module fn_vec_ctrl --blackboxed-module fn_vec_feed --blackboxed-module fn_vec_lane --blackboxed-module fn_vec_delay --blackboxed-module fn_vec_token --blackboxed-module fn_vec_output {gate}/rtl/pkg/fn_pkg.sv {gate}/rtl/pkg/fn_axi_pkg.sv {gate}/rtl/pkg/fn_regs_pkg.sv {gate}/rtl/common/fn_fp_pkg.sv {gate}/rtl/common/fn_fifo.sv {gate}/rtl/common/fn_skid.sv {gate}/rtl/common/fn_arb_rr.sv {gate}/rtl/common/fn_rst_sync.sv {gate}/rtl/common/fn_ram_1p.sv {gate}/rtl/common/fn_ram_1r1w.sv {gate}/rtl/common/fn_fp32_add.sv {gate}/rtl/common/fn_fp32_mul.sv {gate}/rtl/common/fn_fp32_max.sv {gate}/rtl/common/fn_int32_to_fp32.sv {gate}/rtl/common/fn_fp16_to_fp32.sv {gate}/rtl/common/fn_fp32_to_fp16.sv {gate}/rtl/common/fn_fp32_to_int8.sv {gate}/rtl/macros/fakeram7_256x256.sv {gate}/rtl/macros/fakeram7_64x256.sv {gate}/rtl/macros/fakeregfile_128x64.sv {gate}/rtl/vec/fn_vec_table_pkg.sv {gate}/rtl/vec/fn_vec_pkg.sv {gate}/rtl/vec/fn_vec_delay.sv {gate}/rtl/vec/fn_vec_round.sv {gate}/rtl/vec/fn_vec_exp.sv {gate}/rtl/vec/fn_vec_rcp.sv {gate}/rtl/vec/fn_vec_rsqrt.sv {gate}/rtl/vec/fn_vec_qscale.sv {gate}/rtl/vec/fn_vec_lane.sv {gate}/rtl/vec/fn_vec_token.sv {gate}/rtl/vec/fn_vec_reader.sv {gate}/rtl/vec/fn_vec_writer.sv {gate}/rtl/vec/fn_vec_transpose.sv {gate}/rtl/vec/fn_vec_ctrl.sv {gate}/rtl/vec/fn_vec_feed.sv {gate}/rtl/vec/fn_vec_output.sv {gate}/rtl/vec/fn_vec.sv --top fn_vec
prep -top fn_vec
rename -hide w:* x:* %d t:* %x:+[Q] w:* %i %d

[strategy sat]
use sat
depth 1
