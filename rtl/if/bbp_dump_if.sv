// Slice dumps to the loop engine

interface bbp_dump_if #(
    parameter int unsigned NUM_SLICES = 16
);
  import bbp_pkg::*;

  logic  [NUM_SLICES-1:0] valid;
  dump_t [NUM_SLICES-1:0] dump;
  logic  [NUM_SLICES-1:0] ready;

  modport slice(output valid, output dump, input ready);
  modport loop(input valid, input dump, output ready);
endinterface
