// Lock engine checks

module bbp_lock_sva (
    input logic clk,
    input logic rst_n,
    input logic update_valid,
    input logic update_ready,
    input logic idle,
    input logic regs_ack
);

  // An update is taken only when the engine is idle
  a_update_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (update_valid && !update_ready) |=> update_valid);

  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) update_ready |-> idle);

  // Ready follows idle from the second cycle after reset
  a_idle_ready :
  assert property (@(posedge clk) disable iff (!rst_n) idle && !$rose(rst_n) |-> update_ready);

  a_ready_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rst_n) |-> !update_ready);

  a_regs_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ack |=> !regs_ack);

endmodule

bind bbp_lock bbp_lock_sva u_lock_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .update_valid(lock.valid),
    .update_ready(lock.ready),
    .idle        (state == L_IDLE),
    .regs_ack    (regs.ack)
);
