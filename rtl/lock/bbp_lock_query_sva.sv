// Lock query checks

module bbp_lock_query_sva
  import bbp_pkg::*;
#(
    parameter  int unsigned NUM_CH   = 64,
    localparam int unsigned CH_IDX_W = $clog2(NUM_CH)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            query_req,
    input logic                            query_ack,
    input logic                            query_busy,
    input logic        [CH_IDX_W-1:0]      query_channel,
    input lock_state_t                     query_state,
    input logic                            clear,
    input logic        [CH_IDX_W-1:0]      clear_channel,
    input logic        [  NUM_CH-1:0]      started,
    input logic        [  NUM_CH-1:0][7:0] reported_slips
);

  logic                          started_now;
  logic                          restart_now;
  logic [LOCK_QUERY_LATENCY-2:0] restart_history;

  // Follow the queried channel, which is held from req until ack
  assign started_now = started[query_channel];
  assign restart_now = clear && (clear_channel == query_channel);

  // Remember starts of the queried channel from the read cycle on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_history <= '0;
    end else begin
      restart_history <= {restart_history[LOCK_QUERY_LATENCY-3:0], restart_now};
    end
  end

  // Every accepted query is answered after the fixed latency
  a_query_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (query_req && !query_busy) |-> !query_ack [* LOCK_QUERY_LATENCY] ##1 query_ack);

  a_ack_has_query :
  assert property (@(posedge clk) disable iff (!rst_n) query_ack |-> $past(
      query_req, LOCK_QUERY_LATENCY
  ));

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) query_ack |=> !query_ack);

  // Answer from the flags of the read cycle, even when a start lands during the query
  a_unstarted_answer :
  assert property (@(posedge clk) disable iff (!rst_n) (query_ack && !$past(
      started_now, LOCK_QUERY_LATENCY - 1
  )) |-> (query_state == '0));

  // Keep the zero count of a start during the query past its answer
  a_restart_keeps_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (query_ack && (restart_history != '0)) |-> (reported_slips[query_channel] == '0));

endmodule

bind bbp_lock_query bbp_lock_query_sva #(
    .NUM_CH(NUM_CH)
) u_query_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .query_req     (query.req),
    .query_ack     (query.ack),
    .query_busy    (query_accept || query_load || query_select || query.ack),
    .query_channel (CH_IDX_W'(query.channel)),
    .query_state   (query.state),
    .clear         (clear),
    .clear_channel (pair_waddr),
    .started       (started),
    .reported_slips(reported_slips)
);
