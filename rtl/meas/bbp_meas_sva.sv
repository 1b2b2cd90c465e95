// Measurement unit checker

module bbp_meas_sva
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned PROD_INDEX = 1,
    parameter int unsigned NUM_PROD   = 3
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  armed,
    input logic      [    TIME_W-1:0]            time_index,
    input logic      [NUM_SLICES-1:0]            snap_valid,
    input snapshot_t [NUM_SLICES-1:0]            snap,
    input logic      [NUM_SLICES-1:0]            snap_ready,
    input logic                                  query_req,
    input logic      [    CHAN_W-1:0]            query_channel,
    input logic      [    TIME_W-1:0]            query_time,
    input logic                                  query_ack,
    input logic      [    TIME_W-1:0]            query_boundary,
    input logic      [  NUM_PROD-1:0]            rec_valid,
    input logic      [  NUM_PROD-1:0][REC_W-1:0] rec_data,
    input logic      [  NUM_PROD-1:0]            rec_last,
    input logic      [  NUM_PROD-1:0]            rec_ready,
    input logic                                  regs_req,
    input logic                                  regs_ack,
    input logic                                  pps_rise,
    input logic                                  mark_capture,
    input logic      [    TIME_W-1:0]            time_now,
    input logic      [    TIME_W-1:0]            time_next
);

  // Hold the latch time while armed
  assert property (@(posedge clk) disable iff (!rst_n) armed && $past(
      armed
  ) |-> $stable(
      time_index
  ));

  // Take snapshots only while armed, one per cycle
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(snap_ready));
  assert property (@(posedge clk) disable iff (!rst_n) (|snap_ready) |-> armed);

  // Leave reset with the grant cleared
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rst_n) |-> snap_ready == '0);

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    // Grant from a register, never twice in a row
    assert property (@(posedge clk) disable iff (!rst_n) snap_ready[s] |-> $past(snap_valid[s]));
    assert property (@(posedge clk) disable iff (!rst_n) snap_ready[s] |=> !snap_ready[s]);

    // Serve every offered snapshot within one turn of the slices
    assert property (@(posedge clk) disable iff (!rst_n)
                     armed && snap_valid[s] && !snap_ready[s] |-> ##[1:NUM_SLICES] snap_ready[s]);

    // Hold each offer until taken
    assert property (@(posedge clk) disable iff (!rst_n)
                     snap_valid[s] && !snap_ready[s] |=> snap_valid[s] && $stable(
        snap[s]
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
                     snap_valid[s] |-> 32'(snap[s].channel) / CH_PER_SLICE == s);
  end

  // Hold lock queries until acknowledged
  assert property (@(posedge clk) disable iff (!rst_n)
                   query_req && !query_ack |=>
                   query_req && $stable(
      query_channel
  ) && $stable(
      query_time
  ));
  assert property (@(posedge clk) disable iff (!rst_n) query_ack |-> query_req);

  // Take each answer the fixed latency after the request rises
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      query_req
  ) |-> !query_ack [* LOCK_QUERY_LATENCY] ##1 query_ack);
  assert property (@(posedge clk) disable iff (!rst_n) query_ack |-> query_boundary <= query_time);

  // Offer records whole
  assert property (@(posedge clk) disable iff (!rst_n)
                   rec_valid[PROD_INDEX] && !(rec_ready[PROD_INDEX] && rec_last[PROD_INDEX]) |=>
                   rec_valid[PROD_INDEX]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   rec_valid[PROD_INDEX] && !rec_ready[PROD_INDEX] |=>
                   $stable(
      rec_data[PROD_INDEX]
  ) && $stable(
      rec_last[PROD_INDEX]
  ));

  // Answer every register request in the next cycle
  assert property (@(posedge clk) disable iff (!rst_n) regs_req |=> regs_ack);

  // PPS and time mark on the first sample of a block
  c_pps_block_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
    pps_rise && (time_now % TIME_W'(BLOCK_SAMPLES)) == '0);

  c_mark_block_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
    mark_capture && (time_next % TIME_W'(BLOCK_SAMPLES)) == '0);

endmodule

bind bbp_meas bbp_meas_sva #(
    .NUM_SLICES(NUM_SLICES),
    .PROD_INDEX(PROD_INDEX),
    .NUM_PROD  (NUM_PROD)
) u_meas_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .armed         (latch.armed),
    .time_index    (latch.time_index),
    .snap_valid    (latch.valid),
    .snap          (latch.snap),
    .snap_ready    (latch.ready),
    .query_req     (query.req),
    .query_channel (query.channel),
    .query_time    (query.time_index),
    .query_ack     (query.ack),
    .query_boundary(query.state.boundary_time),
    .rec_valid     (records.valid),
    .rec_data      (records.data),
    .rec_last      (records.last),
    .rec_ready     (records.ready),
    .regs_req      (regs.req),
    .regs_ack      (regs.ack),
    .pps_rise      (rise_match),
    .mark_capture  (mark_edge && !status_q[ST_MARK_VALID]),
    .time_now      (time_q),
    .time_next     (time_next)
);
