// Raw band FIFO samples

interface bbp_sample_if #(
    parameter int unsigned NUM_BANDS = 3
);
  import bbp_pkg::*;

  logic                       valid;
  rf_sample_t [NUM_BANDS-1:0] sample;
  logic                       discontinuity;

  modport source(output valid, output sample, output discontinuity);
  modport sink(input valid, input sample, input discontinuity);
endinterface
