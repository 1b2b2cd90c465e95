// Code store checks

module bbp_code_sva
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_REQ = 17,
    parameter int unsigned PORTS   = NUM_REQ + 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [  PORTS-1:0]                  port_req,
    input logic [  PORTS-1:0]                  port_gnt,
    input logic [NUM_REQ-1:0]                  req,
    input logic [NUM_REQ-1:0][CODE_ADDR_W-1:0] addr,
    input logic [NUM_REQ-1:0]                  gnt,
    input logic [NUM_REQ-1:0]                  rvalid
);

  localparam int unsigned WAIT_BOUND = PORTS;

  logic [PORTS-1:0][7:0] waited;

  // Count cycles each port waits for its grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (!port_req[p] || port_gnt[p]) begin
          waited[p] <= '0;
        end else if (!(&waited[p])) begin
          waited[p] <= waited[p] + 1'b1;
        end
      end
    end
  end

  // Check one grant to a requester
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(port_gnt));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (port_gnt & ~port_req) == '0);

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    // Check the grant wait bound
    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_req[p] |-> waited[p] < 8'(WAIT_BOUND));
  end

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_requester
    // Check requests hold until granted
    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n) req[r] && !gnt[r] |=> req[r] && $stable(
        addr[r]
    ));

    // Check the registered grant
    a_gnt_registered :
    assert property (@(posedge clk) disable iff (!rst_n) gnt[r] == $past(port_gnt[r]));
    a_gnt_on_held_req :
    assert property (@(posedge clk) disable iff (!rst_n) gnt[r] |-> req[r]);
    a_no_regrant :
    assert property (@(posedge clk) disable iff (!rst_n) gnt[r] |-> !port_gnt[r]);

    // Check the read latency
    a_rvalid_after_gnt :
    assert property (@(posedge clk) disable iff (!rst_n) gnt[r] |-> ##CODE_RD_LAT rvalid[r]);
    a_rvalid_only_after_gnt :
    assert property (@(posedge clk) disable iff (!rst_n) rvalid[r] |-> $past(gnt[r], CODE_RD_LAT));

    // Cover a waiting requester
    c_wait :
    cover property (@(posedge clk) disable iff (!rst_n) req[r] && waited[r] > 8'd2);
  end

endmodule

bind bbp_code bbp_code_sva #(
    .NUM_REQ(NUM_REQ)
) u_code_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .port_req(port_req),
    .port_gnt(port_gnt),
    .req     (fetch.req),
    .addr    (fetch.addr),
    .gnt     (fetch.gnt),
    .rvalid  (fetch.rvalid)
);
