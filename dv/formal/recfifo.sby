[tasks]
admit
order
cover

[options]
admit: mode prove
admit: depth 3
order: mode bmc
order: depth 10
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
admit: read_slang --top formal_recfifo bbp_pkg.sv bbp_ram_sp.sv bbp_host_recfifo.sv formal_recfifo.sv
cover: read_slang -D ORDER --top formal_recfifo bbp_pkg.sv bbp_ram_sp.sv bbp_host_recfifo.sv formal_recfifo.sv
order: read_slang -D ORDER --top formal_recfifo bbp_pkg.sv bbp_ram_sp.sv bbp_host_recfifo.sv formal_recfifo.sv
# Cut the RAM read data, which the admission properties do not use
admit: cutpoint w:*u_ram.rdata
cover: cutpoint w:*u_ram.rdata
prep -top formal_recfifo

[files]
../../rtl/pkg/bbp_pkg.sv
../../rtl/lib/bbp_ram_sp.sv
../../rtl/host/bbp_host_recfifo.sv
formal_recfifo.sv
