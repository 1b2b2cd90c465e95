// Lock drained block hand-over checks

module bbp_lock_done_sva
  import bbp_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   done_valid,
    input logic [BLOCK_NUM_W-1:0] done_block,
    input logic                   arrive,
    input logic                   busy,
    input logic                   held,
    input logic [BLOCK_NUM_W-1:0] drained_block
);

  // Longest span from an accepted update to its write
  localparam int unsigned UPDATE_CYCLES = 24;

  logic [            7:0] held_cycles;
  logic [BLOCK_NUM_W-1:0] done_block_q;
  logic [BLOCK_NUM_W-1:0] done_step;
  logic                   done_valid_q;
  logic                   rst_n_q;

  // Keep the last output
  always_ff @(posedge clk) begin
    done_block_q <= done_block;
    done_valid_q <= done_valid;
    rst_n_q <= rst_n;
  end

  assign done_step = done_block - done_block_q;

  // Count the cycles a drained block waits for the update in progress
  always_ff @(posedge clk) begin
    if (!rst_n || !held) begin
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
      (arrive && !busy) |=> (done_valid && (done_block == $past(
      drained_block
  ))));

  // The drained block only moves forward
  a_done_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_valid && done_valid_q && rst_n_q) |-> !done_step[BLOCK_NUM_W-1]);

  a_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) (done_valid_q && rst_n_q) |-> done_valid);

endmodule

bind bbp_lock_done bbp_lock_done_sva u_done_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .done_valid   (done_valid),
    .done_block   (done_block),
    .arrive       (arrive),
    .busy         (busy),
    .held         (held),
    .drained_block(drained_block)
);
