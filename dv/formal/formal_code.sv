// Code store arbiter proof

module formal_code
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_REQ = 3
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [   NUM_REQ-1:0]                  req,
    input logic [   NUM_REQ-1:0][CODE_ADDR_W-1:0] addr,
    input logic                                   reg_req,
    input logic                                   reg_we,
    input logic [REG_ADDR_W-1:0]                  reg_addr,
    input logic [REG_DATA_W-1:0]                  reg_wdata,
    input logic [           3:0]                  reg_wstrb
);

  localparam int unsigned PORTS = NUM_REQ + 1;
  localparam int unsigned PORT_W = $clog2(PORTS);
  localparam int unsigned WAIT_W = 6;
  localparam int unsigned ANSWER_BOUND = NUM_REQ + 4;

  bbp_code_if #(.NUM_REQ(NUM_REQ)) fetch ();
  bbp_regbus_if regs ();

  logic                                started;
  logic                                rst_n_q;
  logic                                reg_busy;
  logic [NUM_REQ-1:0]                  req_held;
  logic [NUM_REQ-1:0][CODE_ADDR_W-1:0] addr_held;
  logic [NUM_REQ-1:0]                  grant_1;
  logic [NUM_REQ-1:0]                  grant_2;
  logic [NUM_REQ-1:0][     WAIT_W-1:0] waited;
  logic [ WAIT_W-1:0]                  reg_waited;
  logic [  PORTS-1:0]                  port_req;
  logic [  PORTS-1:0]                  port_gnt;
  logic [        3:0]                  host_stage;

  // Drive the unit
  assign fetch.req  = req;
  assign fetch.addr = addr;
  assign regs.req   = reg_req;
  assign regs.we    = reg_we;
  assign regs.addr  = reg_addr;
  assign regs.wdata = reg_wdata;
  assign regs.wstrb = reg_wstrb;

  bbp_code #(
      .NUM_REQ(NUM_REQ)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .regs (regs),
      .fetch(fetch)
  );

  assign port_req = dut.port_req;
  assign port_gnt = dut.port_gnt;

  // Locate the host access inside the unit
  assign host_stage = {
    dut.host_req,
    dut.access_valid && (dut.access_port == PORT_W'(PORTS - 1)),
    dut.read_valid && (dut.read_port == PORT_W'(PORTS - 1)),
    dut.ack_q
  };

  // Start in reset
  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    rst_n_q <= rst_n;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Hold each request until its grant
  always_ff @(posedge clk) begin
    req_held  <= rst_n ? (req & ~fetch.gnt) : '0;
    addr_held <= addr;
  end

  always_comb begin
    if (started) begin
      for (int r = 0; r < NUM_REQ; r++) begin
        if (req_held[r] && rst_n) begin
          assume (req[r] && addr[r] == addr_held[r]);
        end
      end
    end
  end

  // Issue one register access at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_busy <= 1'b0;
    end else if (reg_req) begin
      reg_busy <= 1'b1;
    end else if (regs.ack) begin
      reg_busy <= 1'b0;
    end
  end

  always_comb begin
    if (!rst_n || reg_busy || !started) begin
      assume (!reg_req);
    end
  end

  // Follow each grant to its data
  always_ff @(posedge clk) begin
    grant_1 <= rst_n ? fetch.gnt : '0;
    grant_2 <= rst_n ? grant_1 : '0;
  end

  // Count waits
  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_REQ; r++) begin
      if (!rst_n || !req[r] || fetch.gnt[r]) begin
        waited[r] <= '0;
      end else if (!(&waited[r])) begin
        waited[r] <= waited[r] + 1'b1;
      end
    end
    if (!rst_n || regs.ack || !(reg_req || reg_busy)) begin
      reg_waited <= '0;
    end else if ((reg_req || reg_busy) && !(&reg_waited)) begin
      reg_waited <= reg_waited + 1'b1;
    end
  end

  // Check grants and returns
  always_ff @(posedge clk) begin
    if (started) begin
      a_one_grant : assert ((port_gnt & (port_gnt - 1'b1)) == '0);
      a_grant_requested : assert ((port_gnt & ~port_req) == '0);
      a_grant_held : assert (!rst_n || (fetch.gnt & ~req) == '0);
      a_grant_when_requested : assert (!(rst_n && rst_n_q) || port_req == '0 || port_gnt != '0);
      a_rvalid_after_grant : assert (fetch.rvalid == grant_2);
      a_reg_answer : assert (!rst_n || reg_waited <= WAIT_W'(ANSWER_BOUND));
      a_reg_ack_requested : assert (!regs.ack || reg_busy);
      a_host_stage : assert (reg_busy == (host_stage != '0));
      a_host_single : assert ((host_stage & (host_stage - 1'b1)) == '0);
    end
  end

`ifdef RESET_GRANT
  // Check that reset holds off grants
  // The registered grant can still show the last pick in the first cycle of reset.
  always_ff @(posedge clk) begin
    if (started) begin
      a_no_grant_in_reset : assert (rst_n || port_gnt == '0);
      a_no_fetch_grant_after_reset : assert (rst_n_q || fetch.gnt == '0);
    end
  end
`endif

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_requester
    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        a_wait_bound : assert (!req[r] || waited[r] <= WAIT_W'(NUM_REQ + 1));
      end
    end
  end

  // Cover the antecedents
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      c_all_waiting : cover (&req && dut.host_req);
      c_longest_wait : cover (req[0] && waited[0] == WAIT_W'(NUM_REQ + 1));
      c_back_to_back : cover (fetch.rvalid[1] && fetch.gnt[1]);
      c_reg_answer : cover (regs.ack && reg_waited == WAIT_W'(ANSWER_BOUND));
    end
  end

endmodule
