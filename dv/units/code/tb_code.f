rtl/pkg/bbp_pkg.sv
rtl/if/bbp_regbus_if.sv
rtl/if/bbp_code_if.sv
rtl/lib/bbp_ram_sp.sv
rtl/code/bbp_code.sv
rtl/code/bbp_code_sva.sv
dv/units/code/tb_code.sv
