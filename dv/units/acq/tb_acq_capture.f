rtl/pkg/bbp_pkg.sv
rtl/lib/bbp_ram_sp.sv
rtl/acq/bbp_acq_ram.sv
rtl/acq/bbp_acq_capture.sv
dv/units/acq/tb_acq_capture.sv
