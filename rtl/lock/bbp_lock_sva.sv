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
    input logic                   regs_ack
);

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
    .clk         (clk),
    .rst_n       (rst_n),
    .update_valid(lock.valid),
    .update_ready(lock.ready),
    .query_req   (query.req),
    .query_ack   (query.ack),
    .query_busy  (query_compare || query.ack),
    .done_valid  (query.done_valid),
    .done_block  (query.done_block),
    .regs_ack    (regs.ack)
);
