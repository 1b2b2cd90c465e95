// Lock query checks

module bbp_lock_query_sva
  import bbp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic query_req,
    input logic query_ack,
    input logic query_busy
);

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

endmodule

bind bbp_lock_query bbp_lock_query_sva u_query_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .query_req (query.req),
    .query_ack (query.ack),
    .query_busy(query_load || query_select || query.ack)
);
