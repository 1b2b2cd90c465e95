rtl/pkg/bbp_pkg.sv
rtl/if/bbp_round_if.sv
rtl/if/bbp_replay_if.sv
rtl/if/bbp_code_if.sv
rtl/if/bbp_dump_if.sv
rtl/if/bbp_latch_if.sv
rtl/lib/bbp_ram_sp.sv
rtl/slice/bbp_rep_fetch.sv
rtl/slice/bbp_rep.sv
rtl/slice/bbp_corr.sv
rtl/slice/bbp_slice_context.sv
rtl/slice/bbp_slice_output.sv
rtl/slice/bbp_slice.sv
rtl/slice/bbp_slice_sva.sv
rtl/slice/bbp_slice_output_sva.sv
dv/units/slice/tb_slice.sv
