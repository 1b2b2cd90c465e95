// Shadow entry writes from the loop engine to the scheduler

interface bbp_shadow_if;
  import bbp_pkg::*;

  logic                 valid;
  logic    [CHAN_W-1:0] channel;
  shadow_t              entry;
  logic                 ready;

  modport loop(output valid, output channel, output entry, input ready);
  modport sched(input valid, input channel, input entry, output ready);
endinterface
