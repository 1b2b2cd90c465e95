// Ring replay port

interface bbp_replay_if #(
    parameter int unsigned NUM_BANDS = 3
);
  import bbp_pkg::*;

  // Scheduler to ring
  logic                      start;
  logic    [BLOCK_NUM_W-1:0] block;

  // Ring to scheduler
  logic    [BLOCK_NUM_W-1:0] blocks_complete;
  logic    [BLOCK_NUM_W-1:0] writer_block;
  logic                      busy;

  // Ring to slices
  logic                      valid;
  logic    [BLOCK_POS_W-1:0] pos;
  sample_t [  NUM_BANDS-1:0] sample;
  logic                      discontinuity;
  logic                      last;

  modport ring(
      input start,
      input block,
      output blocks_complete,
      output writer_block,
      output busy,
      output valid,
      output pos,
      output sample,
      output discontinuity,
      output last
  );

  modport sched(
      output start,
      output block,
      input blocks_complete,
      input writer_block,
      input busy,
      input valid,
      input pos,
      input last
  );

  modport slice(input valid, input pos, input sample, input discontinuity, input last);
endinterface
