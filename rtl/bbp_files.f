rtl/pkg/bbp_pkg.sv
rtl/if/bbp_regbus_if.sv
rtl/if/bbp_sample_if.sv
rtl/if/bbp_fe_if.sv
rtl/if/bbp_replay_if.sv
rtl/if/bbp_round_if.sv
rtl/if/bbp_code_if.sv
rtl/if/bbp_dump_if.sv
rtl/if/bbp_shadow_if.sv
rtl/if/bbp_loop_event_if.sv
rtl/if/bbp_sched_cfg_if.sv
rtl/if/bbp_latch_if.sv
rtl/if/bbp_lock_if.sv
rtl/if/bbp_lockq_if.sv
rtl/if/bbp_record_if.sv
rtl/lib/bbp_ram_sp.sv
rtl/lib/bbp_ram_1r1w.sv
rtl/lib/bbp_sync.sv
rtl/lib/bbp_rst_sync.sv
rtl/lib/bbp_afifo.sv
rtl/fe/bbp_fe.sv
rtl/fe/bbp_frontend.sv
rtl/ring/bbp_ring.sv
rtl/ring/bbp_ring_bank.sv
rtl/sched/bbp_sched_store.sv
rtl/sched/bbp_sched_regs.sv
rtl/sched/bbp_sched.sv
rtl/code/bbp_code.sv
rtl/slice/bbp_rep_fetch.sv
rtl/slice/bbp_rep.sv
rtl/slice/bbp_corr.sv
rtl/slice/bbp_slice_context.sv
rtl/slice/bbp_slice_output.sv
rtl/slice/bbp_slice.sv
rtl/loop/bbp_loop_cordic.sv
rtl/loop/bbp_loop_div.sv
rtl/loop/bbp_loop_queue.sv
rtl/loop/bbp_loop_regs.sv
rtl/loop/bbp_loop_cboc.sv
rtl/loop/bbp_loop_disc.sv
rtl/loop/bbp_loop_command.sv
rtl/loop/bbp_loop_filter.sv
rtl/loop/bbp_loop_aid.sv
rtl/loop/bbp_loop_writeback.sv
rtl/loop/bbp_loop_engine.sv
rtl/loop/bbp_loop_record.sv
rtl/loop/bbp_loop_done.sv
rtl/loop/bbp_loop.sv
rtl/lock/bbp_lock_pkg.sv
rtl/lock/bbp_lock_est_if.sv
rtl/lock/bbp_lock_sync.sv
rtl/lock/bbp_lock_detect.sv
rtl/lock/bbp_lock_update.sv
rtl/lock/bbp_lock_query.sv
rtl/lock/bbp_lock_done.sv
rtl/lock/bbp_lock_regs.sv
rtl/lock/bbp_lock.sv
rtl/meas/bbp_meas_set.sv
rtl/meas/bbp_meas.sv
rtl/host/bbp_host_irq.sv
rtl/host/bbp_host_recfifo.sv
rtl/host/bbp_host_dma.sv
rtl/host/bbp_host_port.sv
rtl/host/bbp_host.sv
rtl/acq/bbp_acq_ram.sv
rtl/acq/bbp_acq_delay.sv
rtl/acq/bbp_acq_twiddle_rom.sv
rtl/acq/bbp_acq_mixer_rom.sv
rtl/acq/bbp_acq_fft_bf.sv
rtl/acq/bbp_acq_fft_rotate.sv
rtl/acq/bbp_acq_fft_path.sv
rtl/acq/bbp_acq_fft.sv
rtl/acq/bbp_acq_front.sv
rtl/acq/bbp_acq_capture.sv
rtl/acq/bbp_acq_replica.sv
rtl/acq/bbp_acq_reorder.sv
rtl/acq/bbp_acq_spectra.sv
rtl/acq/bbp_acq_accum.sv
rtl/acq/bbp_acq_refine.sv
rtl/acq/bbp_acq_surface.sv
rtl/acq/bbp_acq_ctrl.sv
rtl/acq/bbp_acq_regs.sv
rtl/acq/bbp_acq.sv
rtl/top/bbp_top.sv
