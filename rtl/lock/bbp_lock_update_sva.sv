// Lock update pipeline checks

module bbp_lock_update_sva (
    input logic clk,
    input logic rst_n,
    input logic write_now,
    input logic sync_ready,
    input logic decide,
    input logic bit_end,
    input logic bit_pass,
    input logic bit_before,
    input logic sym_end,
    input logic sym_pass,
    input logic sym_before
);

  // The synchronization results are ready before the write
  a_sync_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) write_now |-> sync_ready);

  // Synchronization found and lost at the end of a window
  c_bit_sync_found :
  cover property (@(posedge clk) disable iff (!rst_n) decide && bit_end && bit_pass && !bit_before);

  c_bit_sync_lost :
  cover property (@(posedge clk) disable iff (!rst_n) decide && bit_end && !bit_pass && bit_before);

  c_sym_lock_found :
  cover property (@(posedge clk) disable iff (!rst_n) decide && sym_end && sym_pass && !sym_before);

  c_sym_lock_lost :
  cover property (@(posedge clk) disable iff (!rst_n) decide && sym_end && !sym_pass && sym_before);

endmodule

bind bbp_lock_update bbp_lock_update_sva u_update_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .write_now (state == L_WRITE),
    .sync_ready(sync_ready),
    .decide    (u_sync_path.step[8]),
    .bit_end   (u_sync_path.bit_en_q && u_sync_path.bit_end),
    .bit_pass  (u_sync_path.bit_pass),
    .bit_before(u_sync_path.bit_sync_in),
    .sym_end   (u_sync_path.sym_en_q && u_sync_path.sym_end),
    .sym_pass  (u_sync_path.sym_pass),
    .sym_before(u_sync_path.sym_lock_in)
);
