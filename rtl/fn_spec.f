+incdir+rtl/common
rtl/spec/fn_spec_pkg.sv
rtl/spec/fn_spec_noise_table_pkg.sv
rtl/spec/fn_spec_threefry.sv
rtl/spec/fn_spec_noise.sv
rtl/spec/fn_spec_race.sv
rtl/spec/fn_spec_argmax.sv
rtl/spec/fn_spec_hist.sv
rtl/spec/fn_spec_walk.sv
rtl/spec/fn_spec_commit.sv
rtl/spec/fn_spec_plan.sv
rtl/spec/fn_spec_ctx.sv
rtl/spec/fn_spec_draft.sv
rtl/spec/fn_spec_window.sv
rtl/spec/fn_spec_tree.sv
rtl/spec/fn_spec.sv
