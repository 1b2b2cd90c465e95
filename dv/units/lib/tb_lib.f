rtl/lib/bbp_rst_sync.sv
rtl/lib/bbp_sync.sv
rtl/lib/bbp_ram_sp.sv
rtl/lib/bbp_ram_1r1w.sv
dv/units/lib/tb_ram_1r1w_bench.sv
dv/units/lib/tb_lib.sv
