rtl/pkg/bbp_pkg.sv
rtl/if/bbp_regbus_if.sv
rtl/if/bbp_record_if.sv
rtl/if/bbp_fe_if.sv
rtl/if/bbp_latch_if.sv
rtl/if/bbp_lockq_if.sv
rtl/lib/bbp_ram_sp.sv
rtl/lib/bbp_sync.sv
rtl/meas/bbp_meas_set.sv
rtl/meas/bbp_meas.sv
rtl/meas/bbp_meas_sva.sv
dv/units/meas/tb_meas.sv
