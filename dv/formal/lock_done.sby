[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang --top formal_lock_done bbp_pkg.sv bbp_regbus_if.sv bbp_lock_if.sv bbp_lockq_if.sv bbp_ram_sp.sv bbp_ram_1r1w.sv bbp_lock_pkg.sv bbp_lock_est_if.sv bbp_lock_sync.sv bbp_lock_detect.sv bbp_lock_update.sv bbp_lock_query.sv bbp_lock_done.sv bbp_lock_regs.sv bbp_lock.sv formal_lock_done.sv
prep -top formal_lock_done
memory_map
opt -fast
opt_clean -purge

[files]
../../rtl/pkg/bbp_pkg.sv
../../rtl/if/bbp_regbus_if.sv
../../rtl/if/bbp_lock_if.sv
../../rtl/if/bbp_lockq_if.sv
../../rtl/lib/bbp_ram_sp.sv
../../rtl/lib/bbp_ram_1r1w.sv
../../rtl/lock/bbp_lock_pkg.sv
../../rtl/lock/bbp_lock_est_if.sv
../../rtl/lock/bbp_lock_sync.sv
../../rtl/lock/bbp_lock_detect.sv
../../rtl/lock/bbp_lock_update.sv
../../rtl/lock/bbp_lock_query.sv
../../rtl/lock/bbp_lock_done.sv
../../rtl/lock/bbp_lock_regs.sv
../../rtl/lock/bbp_lock.sv
formal_lock_done.sv
