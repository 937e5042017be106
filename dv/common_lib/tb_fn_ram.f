+incdir+rtl/common
rtl/common/fn_ram_1p.sv
rtl/common/fn_ram_1r1w.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeregfile_128x64.sv
dv/common_lib/ram_1p_bench.sv
dv/common_lib/ram_1r1w_bench.sv
dv/common_lib/tb_fn_ram.sv
