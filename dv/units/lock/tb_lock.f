rtl/pkg/bbp_pkg.sv
rtl/if/bbp_regbus_if.sv
rtl/if/bbp_lock_if.sv
rtl/if/bbp_lockq_if.sv
rtl/lib/bbp_ram_sp.sv
rtl/lib/bbp_ram_1r1w.sv
rtl/lock/bbp_lock_sync.sv
rtl/lock/bbp_lock.sv
rtl/lock/bbp_lock_sva.sv
dv/units/lock/tb_lock.sv
