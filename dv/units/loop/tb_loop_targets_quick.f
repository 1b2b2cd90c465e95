rtl/pkg/bbp_pkg.sv
rtl/if/bbp_regbus_if.sv
rtl/if/bbp_dump_if.sv
rtl/if/bbp_shadow_if.sv
rtl/if/bbp_loop_event_if.sv
rtl/if/bbp_round_if.sv
rtl/if/bbp_lock_if.sv
rtl/if/bbp_lockq_if.sv
rtl/if/bbp_record_if.sv
rtl/lib/bbp_ram_sp.sv
rtl/lib/bbp_ram_1r1w.sv
rtl/loop/bbp_loop_cordic.sv
rtl/loop/bbp_loop_div.sv
rtl/loop/bbp_loop_cboc.sv
rtl/loop/bbp_loop_disc.sv
rtl/loop/bbp_loop_queue.sv
rtl/loop/bbp_loop_regs.sv
rtl/loop/bbp_loop_command.sv
rtl/loop/bbp_loop_filter.sv
rtl/loop/bbp_loop_aid.sv
rtl/loop/bbp_loop_writeback.sv
rtl/loop/bbp_loop_engine.sv
rtl/loop/bbp_loop_record.sv
rtl/loop/bbp_loop_done.sv
rtl/loop/bbp_loop.sv
rtl/loop/bbp_loop_queue_sva.sv
rtl/loop/bbp_loop_sva.sv
rtl/loop/bbp_loop_done_sva.sv
rtl/lock/bbp_lock_pkg.sv
rtl/lock/bbp_lock_est_if.sv
rtl/lock/bbp_lock_sync.sv
rtl/lock/bbp_lock_detect.sv
rtl/lock/bbp_lock_update.sv
rtl/lock/bbp_lock_query.sv
rtl/lock/bbp_lock_done.sv
rtl/lock/bbp_lock_regs.sv
rtl/lock/bbp_lock.sv
+incdir+dv/model
dv/units/loop/tb_loop_targets.sv
dv/units/loop/tb_loop_targets_quick.sv
dv/model/bbp_model.c
dv/model/bbp_gen.c
dv/model/bbp_engine.c
dv/model/bbp_loop.c
dv/model/bbp_fe.c
dv/model/bbp_analytic.c
dv/model/bbp_sync.c
dv/model/bbp_signal.c
dv/model/bbp_acq_truth.c
