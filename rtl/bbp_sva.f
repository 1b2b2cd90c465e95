rtl/lib/bbp_afifo_sva.sv
rtl/fe/bbp_frontend_sva.sv
rtl/ring/bbp_ring_sva.sv
rtl/sched/bbp_sched_sva.sv
rtl/sched/bbp_sched_store_sva.sv
rtl/code/bbp_code_sva.sv
rtl/slice/bbp_slice_sva.sv
rtl/slice/bbp_slice_output_sva.sv
rtl/loop/bbp_loop_queue_sva.sv
rtl/loop/bbp_loop_sva.sv
rtl/loop/bbp_loop_done_sva.sv
rtl/meas/bbp_meas_sva.sv
rtl/host/bbp_host_port_sva.sv
rtl/host/bbp_host_sva.sv
rtl/lock/bbp_lock_sva.sv
rtl/lock/bbp_lock_update_sva.sv
rtl/lock/bbp_lock_query_sva.sv
rtl/lock/bbp_lock_done_sva.sv
rtl/acq/bbp_acq_sva.sv
rtl/acq/bbp_acq_reorder_sva.sv
rtl/acq/bbp_acq_accum_sva.sv
