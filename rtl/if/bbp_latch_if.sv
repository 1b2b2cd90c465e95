// Measurement latch and snapshots

interface bbp_latch_if #(
    parameter int unsigned NUM_SLICES = 16
);
  import bbp_pkg::*;

  logic                       armed;
  logic      [    TIME_W-1:0] time_index;

  logic      [NUM_SLICES-1:0] valid;
  snapshot_t [NUM_SLICES-1:0] snap;
  logic      [NUM_SLICES-1:0] ready;

  modport meas(output armed, output time_index, input valid, input snap, output ready);
  modport slice(input armed, input time_index, output valid, output snap, input ready);
  modport sched(input armed);
endinterface
