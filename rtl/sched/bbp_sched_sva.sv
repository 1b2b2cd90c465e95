// Scheduler checks

module bbp_sched_sva
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_SLICES  = 16,
    parameter int unsigned ROUND_LIMIT = 16384
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   restore,
    input logic                   run,
    input logic [    ROUND_W-1:0] round_index,
    input logic [BLOCK_NUM_W-1:0] block,
    input logic [ NUM_SLICES-1:0] active,
    input logic [ NUM_SLICES-1:0] start,
    input logic [ NUM_SLICES-1:0] stop,
    input logic [ NUM_SLICES-1:0] coast,
    input logic                   replay_start,
    input logic [BLOCK_NUM_W-1:0] replay_block,
    input logic [BLOCK_NUM_W-1:0] writer_block,
    input logic [BLOCK_NUM_W-1:0] blocks_complete,
    input logic                   replay_busy,
    input logic                   in_round,
    input logic                   round_done,
    input logic                   enable,
    input logic                   block_ready,
    input logic                   blocks_needed,
    input logic                   shadow_valid,
    input logic                   shadow_ready
);

  logic                   seen_round;
  logic [    ROUND_W-1:0] last_round;
  logic [BLOCK_NUM_W-1:0] last_block;
  logic [           15:0] round_age;
  logic [BLOCK_NUM_W-1:0] writer_block_q1;
  logic [BLOCK_NUM_W-1:0] writer_block_q2;
  logic [BLOCK_NUM_W-1:0] writer_lead;
  logic [BLOCK_NUM_W-1:0] complete_lead;
  logic [BLOCK_NUM_W-1:0] block_step;

  // Delay the writer's block to the point the slot check samples it
  always_ff @(posedge clk) begin
    writer_block_q1 <= writer_block;
    writer_block_q2 <= writer_block_q1;
  end

  // Measure block distances
  assign writer_lead = writer_block_q2 - replay_block;
  assign complete_lead = blocks_complete - replay_block;
  assign block_step = block - last_block;

  // Track the last restored round
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_round <= 1'b0;
      last_round <= '0;
      last_block <= '0;
    end else if (restore && !$past(restore)) begin
      seen_round <= 1'b1;
      last_round <= round_index;
      last_block <= block;
    end
  end

  // Age the round in progress
  always_ff @(posedge clk) begin
    if (!rst_n || !in_round || round_done) begin
      round_age <= '0;
    end else if (!(&round_age)) begin
      round_age <= round_age + 1'b1;
    end
  end

  // Check round order
  a_round_order :
  assert property (@(posedge clk) disable iff (!rst_n) restore && !$past(
      restore
  ) && seen_round |-> round_index == ROUND_W'(last_round + 1'b1) && (
      (round_index != '0) ? (block_step == '0) : (block_step != '0 && !block_step[BLOCK_NUM_W-1])));

  // Check controls hold through the restore
  a_restore_stable :
  assert property (@(posedge clk) disable iff (!rst_n) restore && $past(
      restore
  ) |-> $stable(
      round_index
  ) && $stable(
      block
  ) && $stable(
      active
  ) && $stable(
      start
  ) && $stable(
      stop
  ) && $stable(
      coast
  ));

  // Check run follows the restore
  a_run_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n) restore |=> restore || run);

  // Check start, stop and coast
  a_start_active :
  assert property (@(posedge clk) disable iff (!rst_n) restore |-> (start & ~active) == '0);
  a_stop_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) restore |-> (stop & active) == '0);
  a_coast_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    (restore || run) |-> (coast == '0) || (&coast));

  // Check replay requests
  a_replay_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    replay_start |-> !writer_lead[BLOCK_NUM_W-1] && writer_lead < BLOCK_NUM_W'(RING_BLOCKS));
  a_replay_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    replay_start |-> complete_lead != '0 && !complete_lead[BLOCK_NUM_W-1]);
  a_replay_idle :
  assert property (@(posedge clk) disable iff (!rst_n) replay_start |-> !replay_busy);
  a_replay_with_run :
  assert property (@(posedge clk) disable iff (!rst_n) replay_start |-> run && coast == '0);
  a_coast_without_replay :
  assert property (@(posedge clk) disable iff (!rst_n) run && !replay_start |-> &coast);

  // Check every round ends
  a_round_ends :
  assert property (@(posedge clk) disable iff (!rst_n) round_age < 16'(ROUND_LIMIT));

  // Check no needed block is passed over
  // While a channel or a latch needs the blocks, the block moves only as round 7 ends.
  a_block_kept :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      blocks_needed
  ) && (block != $past(
      block
  )) |-> $past(
      round_done && round_index == ROUND_W'(ROUNDS - 1)
  ) && (block == $past(
      block
  ) + 1'b1));

  // Check one idle cycle between blocks
  a_idle_after_block :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      round_done && round_index == ROUND_W'(ROUNDS - 1)
  ) && enable && block_ready |=> in_round);

  // Check shadow hold-off
  a_shadow_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !shadow_ready && $past(
      rst_n
  ) |-> in_round && !restore);

  // Cover coasting, starts and hold-off
  c_coast :
  cover property (@(posedge clk) disable iff (!rst_n) run && coast != '0);
  c_start :
  cover property (@(posedge clk) disable iff (!rst_n) restore && start != '0);
  c_shadow_held :
  cover property (@(posedge clk) disable iff (!rst_n) shadow_valid && !shadow_ready);

endmodule

bind bbp_sched bbp_sched_sva #(
    .NUM_SLICES(NUM_SLICES)
) u_sched_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .restore        (round.restore),
    .run            (round.run),
    .round_index    (round.round),
    .block          (round.block),
    .active         (round.active),
    .start          (round.start),
    .stop           (round.stop),
    .coast          (round.coast),
    .replay_start   (replay.start),
    .replay_block   (replay.block),
    .writer_block   (replay.writer_block),
    .blocks_complete(replay.blocks_complete),
    .replay_busy    (replay.busy),
    .in_round       (state != ST_IDLE),
    .round_done     (round_done),
    .enable         (enable),
    .block_ready    (block_ready),
    .blocks_needed  (blocks_needed),
    .shadow_valid   (shadow.valid),
    .shadow_ready   (shadow.ready)
);
