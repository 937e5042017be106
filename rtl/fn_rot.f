+incdir+rtl/common
rtl/vec/fn_vec_table_pkg.sv
rtl/vec/fn_vec_pkg.sv
rtl/vec/fn_vec_delay.sv
rtl/vec/fn_vec_round.sv
rtl/vec/fn_vec_rcp.sv
rtl/vec/fn_vec_qscale.sv
rtl/vec/fn_vec_reader.sv
rtl/vec/fn_vec_writer.sv
rtl/rot/fn_rot_table_pkg.sv
rtl/rot/fn_rot_pkg.sv
rtl/rot/fn_rot_fwht.sv
rtl/rot/fn_rot_mix.sv
rtl/rot/fn_rot_post.sv
rtl/rot/fn_rot_convert.sv
rtl/rot/fn_rot_track.sv
rtl/rot/fn_rot.sv
