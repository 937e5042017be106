+incdir+rtl/common
rtl/vec/fn_vec_table_pkg.sv
rtl/vec/fn_vec_pkg.sv
rtl/vec/fn_vec_delay.sv
rtl/vec/fn_vec_round.sv
rtl/vec/fn_vec_exp.sv
rtl/vec/fn_vec_rcp.sv
rtl/vec/fn_vec_rsqrt.sv
rtl/vec/fn_vec_qscale.sv
rtl/vec/fn_vec_lane.sv
rtl/vec/fn_vec_token.sv
rtl/vec/fn_vec_reader.sv
rtl/vec/fn_vec_writer.sv
rtl/vec/fn_vec_transpose.sv
rtl/vec/fn_vec_ctrl.sv
rtl/vec/fn_vec_feed.sv
rtl/vec/fn_vec_output.sv
rtl/vec/fn_vec.sv
