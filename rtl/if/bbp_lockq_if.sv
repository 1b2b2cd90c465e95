// Lock state query

interface bbp_lockq_if;
  import bbp_pkg::*;

  logic                          req;
  logic        [     CHAN_W-1:0] channel;
  logic        [     TIME_W-1:0] time_index;
  logic                          ack;
  lock_state_t                   state;

  // Every dump with its boundary in a block up to done_block has been processed.
  logic                          done_valid;
  logic        [BLOCK_NUM_W-1:0] done_block;

  modport meas(
      output req,
      output channel,
      output time_index,
      input ack,
      input state,
      input done_valid,
      input done_block
  );
  modport lock(
      input req,
      input channel,
      input time_index,
      output ack,
      output state,
      output done_valid,
      output done_block
  );
endinterface
