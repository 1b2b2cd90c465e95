// Lock update pipeline checks

module bbp_lock_update_sva (
    input logic clk,
    input logic rst_n,
    input logic write_now,
    input logic sync_ready
);

  // The synchronization results are ready before the write
  a_sync_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) write_now |-> sync_ready);

endmodule

bind bbp_lock_update bbp_lock_update_sva u_update_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .write_now (state == L_WRITE),
    .sync_ready(sync_ready)
);
