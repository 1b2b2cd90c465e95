// Command events from the loop engine to the loop registers

interface bbp_loop_event_if #(
    parameter int unsigned NUM_SLICES = 16
);
  import bbp_pkg::*;

  localparam int unsigned CH_IDX_W = $clog2(NUM_SLICES * CH_PER_SLICE);

  logic                valid;
  logic [CH_IDX_W-1:0] channel;
  logic                state_we;
  logic [         1:0] state;
  logic                gen_inc;
  logic                complete;
  logic [         1:0] result;
  logic                entry;
  logic                by_update;
  logic [   SEQ_W-1:0] seq;
  logic [ EPOCH_W-1:0] epoch;

  modport engine(
      output valid,
      output channel,
      output state_we,
      output state,
      output gen_inc,
      output complete,
      output result,
      output entry,
      output by_update,
      output seq,
      output epoch
  );

  modport regs(
      input valid,
      input channel,
      input state_we,
      input state,
      input gen_inc,
      input complete,
      input result,
      input entry,
      input by_update,
      input seq,
      input epoch
  );
endinterface
