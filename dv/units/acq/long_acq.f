+define+ACQ_LONG
rtl/pkg/bbp_pkg.sv
rtl/if/bbp_regbus_if.sv
rtl/if/bbp_fe_if.sv
rtl/if/bbp_code_if.sv
rtl/if/bbp_record_if.sv
rtl/lib/bbp_ram_sp.sv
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
rtl/acq/bbp_acq_sva.sv
rtl/acq/bbp_acq_reorder_sva.sv
rtl/acq/bbp_acq_accum_sva.sv
dv/units/acq/tb_acq_bench.sv
dv/units/acq/tb_acq.sv
