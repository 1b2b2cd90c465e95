// Slice output checker

module bbp_slice_output_sva
  import bbp_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      dump_push,
    input logic      dump_accept,
    input logic      dump_valid,
    input logic      dump_ready,
    input dump_t     dump_data,
    input logic      snap_push,
    input logic      snap_valid,
    input logic      snap_ready,
    input snapshot_t snap_data
);

  // Check no dump or snapshot is dropped
  a_dump_kept :
  assert property (@(posedge clk) disable iff (!rst_n) dump_push |-> dump_accept);

  a_snapshot_kept :
  assert property (@(posedge clk) disable iff (!rst_n) snap_push |-> !snap_valid || snap_ready);

  // Check handshakes hold until taken
  a_dump_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dump_valid && !dump_ready |=> dump_valid && $stable(
      dump_data
  ));

  a_snapshot_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    snap_valid && !snap_ready |=> snap_valid && $stable(
      snap_data
  ));

endmodule

bind bbp_slice_output bbp_slice_output_sva u_output_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .dump_push  (dump_push),
    .dump_accept(dump_accept),
    .dump_valid (dump_valid),
    .dump_ready (dump_ready),
    .dump_data  (dump_data),
    .snap_push  (snap_push),
    .snap_valid (snap_valid),
    .snap_ready (snap_ready),
    .snap_data  (snap_data)
);
