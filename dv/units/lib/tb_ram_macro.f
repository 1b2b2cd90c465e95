syn/lib/fakeregfile_128x64.sv
syn/lib/fakeregfile_64x64.sv
syn/lib/fakeregfile_32x46.sv
syn/lib/bbp_ram_1r1w.sv
dv/units/lib/tb_ram_1r1w_bench.sv
dv/units/lib/tb_ram_macro.sv
