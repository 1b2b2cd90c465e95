rtl/pkg/bbp_pkg.sv
rtl/if/bbp_lockq_if.sv
rtl/lib/bbp_ram_1r1w.sv
rtl/lock/bbp_lock_pkg.sv
rtl/lock/bbp_lock_query.sv
rtl/lock/bbp_lock_query_sva.sv
dv/units/lock/tb_lock_query.sv
