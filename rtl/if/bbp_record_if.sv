// Record stream to the host

interface bbp_record_if #(
    parameter int unsigned NUM_PROD = 3
);
  import bbp_pkg::*;

  logic [NUM_PROD-1:0]            valid;
  logic [NUM_PROD-1:0][REC_W-1:0] data;
  logic [NUM_PROD-1:0]            last;
  logic [NUM_PROD-1:0]            ready;

  modport producer(output valid, output data, output last, input ready);
  modport host(input valid, input data, input last, output ready);
endinterface
