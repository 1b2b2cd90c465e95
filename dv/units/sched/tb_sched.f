rtl/pkg/bbp_pkg.sv
rtl/if/bbp_regbus_if.sv
rtl/if/bbp_replay_if.sv
rtl/if/bbp_round_if.sv
rtl/if/bbp_shadow_if.sv
rtl/if/bbp_latch_if.sv
rtl/if/bbp_sched_cfg_if.sv
rtl/lib/bbp_ram_sp.sv
rtl/lib/bbp_ram_1r1w.sv
rtl/sched/bbp_sched_store.sv
rtl/sched/bbp_sched_regs.sv
rtl/sched/bbp_sched.sv
rtl/sched/bbp_sched_sva.sv
rtl/sched/bbp_sched_store_sva.sv
dv/units/sched/tb_sched.sv
