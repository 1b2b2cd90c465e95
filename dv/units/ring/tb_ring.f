rtl/pkg/bbp_pkg.sv
rtl/if/bbp_fe_if.sv
rtl/if/bbp_replay_if.sv
rtl/lib/bbp_ram_sp.sv
rtl/ring/bbp_ring.sv
rtl/ring/bbp_ring_bank.sv
rtl/ring/bbp_ring_sva.sv
dv/units/ring/tb_ring.sv
