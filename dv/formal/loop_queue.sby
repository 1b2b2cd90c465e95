[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24

[engines]
smtbmc boolector

[script]
read_slang --top formal_loop_queue bbp_pkg.sv bbp_dump_if.sv bbp_ram_1r1w.sv bbp_loop_queue.sv formal_loop_queue.sv
prep -top formal_loop_queue
memory_map
opt -fast

[files]
../../rtl/pkg/bbp_pkg.sv
../../rtl/if/bbp_dump_if.sv
../../rtl/lib/bbp_ram_1r1w.sv
../../rtl/loop/bbp_loop_queue.sv
formal_loop_queue.sv
