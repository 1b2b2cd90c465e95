rtl/pkg/bbp_pkg.sv
rtl/if/bbp_dump_if.sv
rtl/lib/bbp_ram_1r1w.sv
rtl/loop/bbp_loop_queue.sv
rtl/loop/bbp_loop_done.sv
rtl/loop/bbp_loop_queue_sva.sv
dv/units/lock/tb_lock_done.sv
