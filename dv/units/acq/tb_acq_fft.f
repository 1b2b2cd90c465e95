rtl/pkg/bbp_pkg.sv
rtl/lib/bbp_ram_sp.sv
rtl/acq/bbp_acq_ram.sv
rtl/acq/bbp_acq_delay.sv
rtl/acq/bbp_acq_twiddle_rom.sv
rtl/acq/bbp_acq_fft_bf.sv
rtl/acq/bbp_acq_fft_rotate.sv
rtl/acq/bbp_acq_fft_path.sv
rtl/acq/bbp_acq_fft.sv
dv/units/acq/tb_acq_fft.sv
