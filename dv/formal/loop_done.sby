[tasks]
bound
cover

[options]
bound: mode bmc
bound: depth 30
cover: mode cover
cover: depth 30

[engines]
bound: abc bmc3
cover: smtbmc boolector

[script]
read_slang --top formal_loop_done bbp_pkg.sv bbp_dump_if.sv bbp_ram_1r1w.sv bbp_loop_queue.sv bbp_loop_done.sv formal_loop_done.sv
prep -top formal_loop_done
memory_map
opt -fast
opt_clean -purge

[files]
../../rtl/pkg/bbp_pkg.sv
../../rtl/if/bbp_dump_if.sv
../../rtl/lib/bbp_ram_1r1w.sv
../../rtl/loop/bbp_loop_queue.sv
../../rtl/loop/bbp_loop_done.sv
formal_loop_done.sv
