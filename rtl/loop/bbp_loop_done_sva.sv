// Drained block checks

module bbp_loop_done_sva
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_SLICES  = 16,
    parameter int unsigned QUEUE_DEPTH = 32,
    parameter int unsigned COUNT_W     = 8,
    parameter int unsigned QCOUNT_W    = 6
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   tracking,
    input logic                   finished,
    input logic                   entry_open,
    input logic [    COUNT_W-1:0] accepted,
    input logic [    COUNT_W-1:0] finished_count,
    input logic [   QCOUNT_W-1:0] queue_count,
    input logic                   done_valid,
    input logic [BLOCK_NUM_W-1:0] done_block
);

  // Entries one followed block can wait for
  localparam int unsigned ENTRY_BOUND = QUEUE_DEPTH + 2 + 2 * NUM_SLICES;

  logic [            7:0] waited;
  logic [BLOCK_NUM_W-1:0] done_block_q;
  logic                   done_valid_q;
  logic [BLOCK_NUM_W-1:0] done_step;

  // Count the entries finished while one block is followed
  always_ff @(posedge clk) begin
    if (!rst_n || !tracking) begin
      waited <= '0;
    end else if (finished && (waited != '1)) begin
      waited <= waited + 1'b1;
    end
  end

  // Keep the last published block
  always_ff @(posedge clk) begin
    done_block_q <= done_block;
    done_valid_q <= done_valid;
  end

  assign done_step = done_block - done_block_q;

  // The tracker's counts agree with the queue and the engine
  a_counts_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      (COUNT_W'(accepted - finished_count) == COUNT_W'(queue_count) + COUNT_W'(entry_open)));

  // A followed block is published within its entry bound
  a_entry_bound :
  assert property (@(posedge clk) disable iff (!rst_n) waited <= 8'(ENTRY_BOUND));

  // The published block only moves forward
  a_done_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_valid && done_valid_q) |-> !done_step[BLOCK_NUM_W-1]);

endmodule

bind bbp_loop bbp_loop_done_sva #(
    .NUM_SLICES (NUM_SLICES),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .QCOUNT_W   (COUNT_W)
) u_done_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .tracking      (u_done.tracking),
    .finished      (entry_finished),
    .entry_open    (entry_open),
    .accepted      (u_done.accepted),
    .finished_count(u_done.finished_count),
    .queue_count   (queue_count),
    .done_valid    (lock.done_valid),
    .done_block    (lock.done_block)
);
