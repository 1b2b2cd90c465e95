// Lock engine checks

module bbp_lock_sva
  import bbp_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   update_valid,
    input logic                   update_ready,
    input logic                   query_req,
    input logic                   query_ack,
    input logic                   query_busy,
    input logic                   done_valid,
    input logic [BLOCK_NUM_W-1:0] done_block,
    input logic                   regs_ack,
    input logic                   write_now,
    input logic                   sync_ready,
    input logic                   done_arrive,
    input logic                   done_busy,
    input logic                   done_held,
    input logic [BLOCK_NUM_W-1:0] done_in_block
);

  // Longest span from an accepted update to its write
  localparam int unsigned UPDATE_CYCLES = 24;

  logic [            7:0] held_cycles;

  logic [BLOCK_NUM_W-1:0] done_block_q;
  logic [BLOCK_NUM_W-1:0] done_step;
  logic                   done_valid_q;
  logic                   rst_n_q;

  always_ff @(posedge clk) begin
    done_block_q <= done_block;
    done_valid_q <= done_valid;
    rst_n_q <= rst_n;
  end

  assign done_step = done_block - done_block_q;

  // Count the cycles a drained block waits for the update in progress
  always_ff @(posedge clk) begin
    if (!rst_n || !done_held) begin
      held_cycles <= '0;
    end else if (held_cycles != '1) begin
      held_cycles <= held_cycles + 1'b1;
    end
  end

  // A drained block is passed on within one update
  a_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held_cycles < 8'(UPDATE_CYCLES));

  a_done_at_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_arrive && !done_busy) |=> (done_valid && (done_block == $past(
      done_in_block
  ))));

  // The synchronization results are ready before the write
  a_sync_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) write_now |-> sync_ready);


  // Every accepted query is answered two cycles later
  a_query_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (query_req && !query_busy) |-> ##2 query_ack);

  a_ack_has_query :
  assert property (@(posedge clk) disable iff (!rst_n) query_ack |-> $past(query_req, 2));

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) query_ack |=> !query_ack);

  // The drained block only moves forward
  a_done_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_valid && done_valid_q && rst_n_q) |-> !done_step[BLOCK_NUM_W-1]);

  a_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) (done_valid_q && rst_n_q) |-> done_valid);

  // An update is taken only when the engine is idle
  a_update_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (update_valid && !update_ready) |=> update_valid);

  a_regs_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ack |=> !regs_ack);

endmodule

bind bbp_lock bbp_lock_sva u_lock_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .update_valid (lock.valid),
    .update_ready (lock.ready),
    .query_req    (query.req),
    .query_ack    (query.ack),
    .query_busy   (query_compare || query.ack),
    .done_valid   (query.done_valid),
    .done_block   (query.done_block),
    .regs_ack     (regs.ack),
    .write_now    (state == L_WRITE),
    .sync_ready   (sync_ready),
    .done_arrive  (done_arrive),
    .done_busy    (done_busy),
    .done_held    (done_held),
    .done_in_block(lock.done_block)
);
