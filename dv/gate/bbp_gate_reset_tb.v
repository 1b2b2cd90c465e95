// Gate-level reset from unknown state

`timescale 1ps / 1ps

module bbp_gate_reset_tb;
  parameter NUM_BANDS = 2;
  parameter CHECK_CYCLES = 64;

  // Core clock 368.28 MHz and sample clock 40.92 MHz
  reg clk = 1'b0;
  reg clk_sample = 1'b0;
  always #1357 clk = ~clk;
  always #12219 clk_sample = ~clk_sample;

  reg rst_n = 1'b1;
  reg rst_sample_n = 1'b1;
  reg [NUM_BANDS*4-1:0] rf_i = 0;
  reg [NUM_BANDS*4-1:0] rf_q = 0;
  reg time_mark_in = 1'b0;

  wire s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid;
  wire [1:0] s_axil_bresp, s_axil_rresp;
  wire [31:0] s_axil_rdata;
  wire [39:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize, m_axi_awprot;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire m_axi_awvalid, m_axi_wlast, m_axi_wvalid, m_axi_bready;
  wire [127:0] m_axi_wdata;
  wire [15:0] m_axi_wstrb;
  wire irq, pps_out;

  // Netlist with every request idle and every response ready
  bbp_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .clk_sample    (clk_sample),
      .rst_sample_n  (rst_sample_n),
      .rf_i          (rf_i),
      .rf_q          (rf_q),
      .s_axil_awaddr (20'h0),
      .s_axil_awprot (3'h0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (32'h0),
      .s_axil_wstrb  (4'h0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_araddr (20'h0),
      .s_axil_arprot (3'h0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b1),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b1),
      .m_axi_bresp   (2'b00),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .irq           (irq),
      .pps_out       (pps_out),
      .time_mark_in  (time_mark_in)
  );

  wire [6:0] handshake = {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready,
                          s_axil_rvalid, m_axi_awvalid, m_axi_wvalid};
  integer errors = 0;

  // Check one port and name it when any bit is unknown
  task check_port(input [8*16-1:0] name, input [127:0] value, input integer width);
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
          $display("gate-reset: FAIL %0s bit %0d unknown at %0t", name, bit_index, $time);
          errors = errors + 1;
          bit_index = width;
        end
      end
    end
  endtask

  // Check the handshake and response outputs, then every other output
  task check_outputs(input all_ports);
    begin
      check_port("s_axil_awready", s_axil_awready, 1);
      check_port("s_axil_wready", s_axil_wready, 1);
      check_port("s_axil_bvalid", s_axil_bvalid, 1);
      check_port("s_axil_bresp", s_axil_bresp, 2);
      check_port("s_axil_arready", s_axil_arready, 1);
      check_port("s_axil_rvalid", s_axil_rvalid, 1);
      check_port("s_axil_rresp", s_axil_rresp, 2);
      check_port("m_axi_awvalid", m_axi_awvalid, 1);
      check_port("m_axi_wvalid", m_axi_wvalid, 1);
      check_port("m_axi_bready", m_axi_bready, 1);
      if (all_ports) begin
        check_port("s_axil_rdata", s_axil_rdata, 32);
        check_port("m_axi_awaddr", m_axi_awaddr, 40);
        check_port("m_axi_awlen", m_axi_awlen, 8);
        check_port("m_axi_awsize", m_axi_awsize, 3);
        check_port("m_axi_awburst", m_axi_awburst, 2);
        check_port("m_axi_awcache", m_axi_awcache, 4);
        check_port("m_axi_awprot", m_axi_awprot, 3);
        check_port("m_axi_wdata", m_axi_wdata, 128);
        check_port("m_axi_wstrb", m_axi_wstrb, 16);
        check_port("m_axi_wlast", m_axi_wlast, 1);
        check_port("irq", irq, 1);
        check_port("pps_out", pps_out, 1);
      end
    end
  endtask

  // Pulse the core reset for one clock and check while it is held and after it ends
  // The pin is released just after an edge, so exactly one edge sees it low. The ready and valid
  // outputs must be low from that edge on, and every output must be known once reset has ended.
  task core_reset;
    integer cycle;
    begin
      @(posedge clk) #100 rst_n = 1'b0;
      @(posedge clk) #100 check_outputs(0);
      if (handshake !== 7'h0) begin
        $display("gate-reset: FAIL handshake outputs %b during core reset", handshake);
        errors = errors + 1;
      end
      rst_n = 1'b1;
      repeat (3) @(posedge clk);
      for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
        @(negedge clk) check_outputs(1);
      end
    end
  endtask

  task sample_reset;
    integer cycle;
    begin
      @(posedge clk_sample) #100 rst_sample_n = 1'b0;
      @(posedge clk_sample) #100 rst_sample_n = 1'b1;
      for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
        @(negedge clk) check_outputs(1);
      end
    end
  endtask

  // Run the order named on the command line
  reg [8*16-1:0] order;
  initial begin
    if (!$value$plusargs("order=%s", order)) order = "together";
    repeat (4) @(posedge clk);
    $display("gate-reset: order %0s, reset held for one clock of its domain", order);
    if (order == "together") begin
      @(posedge clk_sample) #100;
      rst_n = 1'b0;
      rst_sample_n = 1'b0;
      @(posedge clk) #100 check_outputs(0);
      if (handshake !== 7'h0) begin
        $display("gate-reset: FAIL handshake outputs %b during reset", handshake);
        errors = errors + 1;
      end
      rst_n = 1'b1;
      @(posedge clk_sample) #100 rst_sample_n = 1'b1;
      repeat (3) @(posedge clk);
      repeat (CHECK_CYCLES) @(negedge clk) check_outputs(1);
    end else begin
      $display("gate-reset: core reset alone");
      core_reset;
      $display("gate-reset: sample reset alone");
      sample_reset;
      $display("gate-reset: core reset alone again");
      core_reset;
    end
    if (errors == 0) $display("gate-reset: PASS every output known after reset, order %0s", order);
    else $display("gate-reset: FAIL %0d unknown outputs, order %0s", errors, order);
    $finish;
  end
endmodule
