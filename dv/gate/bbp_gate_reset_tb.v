// Gate-level reset from unknown state

`timescale 1ps / 1ps

module bbp_gate_reset_tb;
  parameter NUM_BANDS = 2;
  parameter CHECK_CYCLES = 64;

  // Core and sample clocks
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
  wire [ 7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize, m_axi_awprot;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire m_axi_awvalid, m_axi_wlast, m_axi_wvalid, m_axi_bready;
  wire [127:0] m_axi_wdata;
  wire [ 15:0] m_axi_wstrb;
  wire irq, pps_out;

  // Netlist with idle requests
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

  wire [6:0] handshake = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid
  };
  wire [3:0] ready_after = {s_axil_awready, s_axil_wready, s_axil_arready, m_axi_bready};
  wire [3:0] valid_after = {s_axil_bvalid, s_axil_rvalid, m_axi_awvalid, m_axi_wvalid};
  integer errors = 0;
  integer checks = 0;
  reg [8*24-1:0] phase = "start";
  reg [31:0] reported = 0;

  // Check one port for unknowns
  task check_port(input integer id, input [8*16-1:0] name, input [127:0] value,
                  input integer width);
    integer bit_index;
    reg known;
    begin
      known  = 1'b1;
      checks = checks + 1;
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        if (known && value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
          known  = 1'b0;
          errors = errors + 1;
          if (!reported[id]) begin
            $display("gate-reset: FAIL %0s: %0s bit %0d unknown at %0t ps", phase, name, bit_index,
                     $time);
          end
          reported[id] = 1'b1;
        end
      end
    end
  endtask

  // Check every output
  task check_outputs(input all_ports);
    begin
      check_port(0, "s_axil_awready", s_axil_awready, 1);
      check_port(1, "s_axil_wready", s_axil_wready, 1);
      check_port(2, "s_axil_bvalid", s_axil_bvalid, 1);
      check_port(3, "s_axil_bresp", s_axil_bresp, 2);
      check_port(4, "s_axil_arready", s_axil_arready, 1);
      check_port(5, "s_axil_rvalid", s_axil_rvalid, 1);
      check_port(6, "s_axil_rresp", s_axil_rresp, 2);
      check_port(7, "m_axi_awvalid", m_axi_awvalid, 1);
      check_port(8, "m_axi_wvalid", m_axi_wvalid, 1);
      check_port(9, "m_axi_bready", m_axi_bready, 1);
      if (all_ports) begin
        check_port(10, "s_axil_rdata", s_axil_rdata, 32);
        check_port(11, "m_axi_awaddr", m_axi_awaddr, 40);
        check_port(12, "m_axi_awlen", m_axi_awlen, 8);
        check_port(13, "m_axi_awsize", m_axi_awsize, 3);
        check_port(14, "m_axi_awburst", m_axi_awburst, 2);
        check_port(15, "m_axi_awcache", m_axi_awcache, 4);
        check_port(16, "m_axi_awprot", m_axi_awprot, 3);
        check_port(17, "m_axi_wdata", m_axi_wdata, 128);
        check_port(18, "m_axi_wstrb", m_axi_wstrb, 16);
        check_port(19, "m_axi_wlast", m_axi_wlast, 1);
        check_port(20, "irq", irq, 1);
        check_port(21, "pps_out", pps_out, 1);
      end
    end
  endtask

  // Check the stated values
  task check_value(input integer id, input [8*24-1:0] name, input [7:0] value,
                   input [7:0] expected);
    begin
      checks = checks + 1;
      if (value !== expected) begin
        errors = errors + 1;
        if (!reported[id]) begin
          $display("gate-reset: FAIL %0s: %0s %b, expected %b at %0t ps", phase, name, value,
                   expected, $time);
        end
        reported[id] = 1'b1;
      end
    end
  endtask

  task begin_phase(input [8*24-1:0] name);
    begin
      phase = name;
      reported = 0;
      $display("gate-reset: %0s at %0t ps", phase, $time);
    end
  endtask

  // Check a one-edge core reset
  // The pin falls and rises 100 ps after an edge, so exactly one edge sees it low. The reset ends
  // at edge 2 after the release, so ready and valid are low through edge 2, every output is known
  // by edge 2, and the ready outputs and BREADY are high from edge 3.
  task core_release_checks;
    integer cycle;
    begin
      for (cycle = 1; cycle <= 2; cycle = cycle + 1) begin
        @(posedge clk) #100 check_outputs(cycle == 2);
        check_value(24, "handshake outputs", handshake, 7'h0);
      end
      @(posedge clk) #100 check_outputs(1);
      check_value(25, "ready outputs and BREADY", ready_after, 4'hF);
      check_value(26, "valid outputs", valid_after, 4'h0);
      for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
        @(negedge clk) check_outputs(1);
        check_value(26, "valid outputs", valid_after, 4'h0);
      end
    end
  endtask

  task core_reset;
    begin
      @(posedge clk) #100 rst_n = 1'b0;
      @(posedge clk) #100 check_outputs(0);
      check_value(24, "handshake outputs", handshake, 7'h0);
      rst_n = 1'b1;
      core_release_checks;
    end
  endtask

  // Check a one-edge sample reset
  task sample_reset;
    integer cycle;
    begin
      @(posedge clk_sample) #100 rst_sample_n = 1'b0;
      fork
        begin
          @(posedge clk_sample) #100 rst_sample_n = 1'b1;
        end
        begin
          for (cycle = 0; cycle < 2 * CHECK_CYCLES; cycle = cycle + 1) begin
            @(negedge clk) check_outputs(1);
            check_value(25, "ready outputs and BREADY", ready_after, 4'hF);
            check_value(26, "valid outputs", valid_after, 4'h0);
          end
        end
      join
    end
  endtask

  // Run the named order
  reg [8*16-1:0] order;
  initial begin
    if (!$value$plusargs("order=%s", order)) order = "together";
    repeat (4) @(posedge clk);
    $display("gate-reset: order %0s, each reset held for one edge of its own clock", order);
    if (order == "together") begin
      begin_phase("both resets");
      @(posedge clk_sample) #100;
      rst_n = 1'b0;
      rst_sample_n = 1'b0;
      @(posedge clk) #100 check_outputs(0);
      check_value(24, "handshake outputs", handshake, 7'h0);
      rst_n = 1'b1;
      fork
        begin
          @(posedge clk_sample) #100 rst_sample_n = 1'b1;
        end
        core_release_checks;
      join
    end else if (order == "apart") begin
      begin_phase("core reset alone");
      core_reset;
      begin_phase("sample reset alone");
      sample_reset;
      begin_phase("core reset alone again");
      core_reset;
    end else begin
      $display("gate-reset: FAIL unknown order %0s", order);
      errors = errors + 1;
    end
    if (errors == 0 && checks > 0) begin
      $display("gate-reset: PASS every output known after reset, %0d checks, order %0s", checks,
               order);
    end else begin
      $display("gate-reset: FAIL %0d of %0d checks, order %0s", errors, checks, order);
    end
    $finish;
  end
endmodule
