// Sample path checker

module bbp_frontend_sva
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_BANDS = 3,
    localparam int unsigned FIFO_W = 2 + $bits(rf_sample_t),
    localparam int unsigned NOTCHES = 2
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              clk_sample,
    input logic                              rst_sample_n,
    input logic                              write_ready,
    input logic [NUM_BANDS-1:0]              band_full,
    input logic [NUM_BANDS-1:0]              band_busy,
    input logic                              pop,
    input logic [NUM_BANDS-1:0]              band_empty,
    input logic [NUM_BANDS-1:0][ FIFO_W-1:0] head,
    input logic [NUM_BANDS-1:0]              band_out_valid,
    input logic [NUM_BANDS-1:0]              band_out_mark,
    input logic [NUM_BANDS-1:0][NOTCHES-1:0] notch_settling
);

  logic [NUM_BANDS-1:0] flags_match;

  // Compare gap flags across bands
  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_match
    assign flags_match[band] = head[band][FIFO_W-1-:2] == head[0][FIFO_W-1-:2];
  end

  // Check FIFO writes
  a_write_not_full :
  assert property (@(posedge clk_sample) disable iff (!rst_sample_n)
      write_ready |-> !(|band_full) && !(|band_busy))
  else $error("frontend: band FIFO written while full or busy");

  // Check pops
  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !(|band_empty))
  else $error("frontend: band FIFO popped while empty");

  a_pop_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (&flags_match))
  else $error("frontend: bands popped out of step");

  a_pop_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) pop |=> !pop [* (MIN_CYCLES_PER_SAMPLE - 1)])
  else $error("frontend: pops closer than one sample period");

  // Check delivery
  a_bands_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      (band_out_valid == {NUM_BANDS{band_out_valid[0]}})
      && (!band_out_valid[0] || (band_out_mark == {NUM_BANDS{band_out_mark[0]}})))
  else $error("frontend: bands delivered out of step");

  // Check notch terms settle in time
  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_notch
    a_notch0_ready :
    assert property (@(posedge clk) disable iff (!rst_n) pop |=> !notch_settling[band][0])
    else $error("frontend: band %0d notch 0 used before its terms settled", band);

    a_notch1_ready :
    assert property (@(posedge clk) disable iff (!rst_n) pop |=> ##1 !notch_settling[band][1])
    else $error("frontend: band %0d notch 1 used before its terms settled", band);
  end

endmodule

bind bbp_frontend bbp_frontend_sva #(
    .NUM_BANDS(NUM_BANDS)
) u_frontend_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .clk_sample    (clk_sample),
    .rst_sample_n  (rst_sample_n),
    .write_ready   (write_ready),
    .band_full     (band_full),
    .band_busy     (band_busy),
    .pop           (pop),
    .band_empty    (band_empty),
    .head          (head),
    .band_out_valid(band_out_valid),
    .band_out_mark (band_out_mark),
    .notch_settling(notch_settling)
);
