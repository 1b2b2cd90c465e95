[tasks]
prove
reset
cover

[options]
prove: mode prove
prove: depth 12
reset: mode bmc
reset: depth 12
cover: mode cover
cover: depth 16

[engines]
smtbmc boolector

[script]
prove: read_slang --top formal_code bbp_pkg.sv bbp_regbus_if.sv bbp_code_if.sv bbp_ram_sp.sv bbp_code.sv formal_code.sv
cover: read_slang --top formal_code bbp_pkg.sv bbp_regbus_if.sv bbp_code_if.sv bbp_ram_sp.sv bbp_code.sv formal_code.sv
reset: read_slang -D RESET_GRANT --top formal_code bbp_pkg.sv bbp_regbus_if.sv bbp_code_if.sv bbp_ram_sp.sv bbp_code.sv formal_code.sv
# Cut the RAM read data, which the arbiter properties do not use
cutpoint w:*u_ram.rdata
prep -top formal_code

[files]
../../rtl/pkg/bbp_pkg.sv
../../rtl/if/bbp_regbus_if.sv
../../rtl/if/bbp_code_if.sv
../../rtl/lib/bbp_ram_sp.sv
../../rtl/code/bbp_code.sv
formal_code.sv
