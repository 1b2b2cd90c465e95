rtl/pkg/bbp_pkg.sv
rtl/if/bbp_regbus_if.sv
rtl/if/bbp_lock_if.sv
rtl/if/bbp_lockq_if.sv
rtl/lib/bbp_ram_sp.sv
rtl/lib/bbp_ram_1r1w.sv
rtl/lock/bbp_lock_pkg.sv
rtl/lock/bbp_lock_est_if.sv
rtl/lock/bbp_lock_sync.sv
rtl/lock/bbp_lock_detect.sv
rtl/lock/bbp_lock_update.sv
rtl/lock/bbp_lock_query.sv
rtl/lock/bbp_lock_done.sv
rtl/lock/bbp_lock_regs.sv
rtl/lock/bbp_lock.sv
rtl/lock/bbp_lock_sva.sv
rtl/lock/bbp_lock_update_sva.sv
rtl/lock/bbp_lock_query_sva.sv
rtl/lock/bbp_lock_done_sva.sv
dv/units/lock/tb_lock.sv
