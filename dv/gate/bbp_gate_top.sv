// Gate-level stand-in for the top

module bbp_top
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_BANDS  = 3,
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned FFT_PATHS  = 2
) (
    input logic clk,
    input logic rst_n,
    input logic clk_sample,
    input logic rst_sample_n,

    input logic [NUM_BANDS-1:0][RF_W-1:0] rf_i,
    input logic [NUM_BANDS-1:0][RF_W-1:0] rf_q,

    input  logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input  logic [           2:0] s_axil_awprot,
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [REG_DATA_W-1:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    output logic [           1:0] s_axil_bresp,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr,
    input  logic [           2:0] s_axil_arprot,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    output logic [REG_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,

    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,

    output logic irq,
    output logic pps_out,
    input  logic time_mark_in
);

  logic rtl_s_axil_awready;
  logic rtl_s_axil_wready;
  logic [1:0] rtl_s_axil_bresp;
  logic rtl_s_axil_bvalid;
  logic rtl_s_axil_arready;
  logic [REG_DATA_W-1:0] rtl_s_axil_rdata;
  logic [1:0] rtl_s_axil_rresp;
  logic rtl_s_axil_rvalid;
  logic [AXI_ADDR_W-1:0] rtl_m_axi_awaddr;
  logic [7:0] rtl_m_axi_awlen;
  logic [2:0] rtl_m_axi_awsize;
  logic [1:0] rtl_m_axi_awburst;
  logic [3:0] rtl_m_axi_awcache;
  logic [2:0] rtl_m_axi_awprot;
  logic rtl_m_axi_awvalid;
  logic [AXI_DATA_W-1:0] rtl_m_axi_wdata;
  logic [AXI_STRB_W-1:0] rtl_m_axi_wstrb;
  logic rtl_m_axi_wlast;
  logic rtl_m_axi_wvalid;
  logic rtl_m_axi_bready;
  logic rtl_irq;
  logic rtl_pps_out;

  // Netlist that drives the ports
  bbp_top_gate u_gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .clk_sample    (clk_sample),
      .rst_sample_n  (rst_sample_n),
      .rf_i          (rf_i),
      .rf_q          (rf_q),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .irq           (irq),
      .pps_out       (pps_out),
      .time_mark_in  (time_mark_in)
  );

  // RTL copy for the monitored links
  // The netlist keeps no names for the round, lock, front-end, dump and shadow links, so their
  // values come from an RTL copy on the same inputs.
  bbp_top_rtl #(
      .NUM_BANDS (NUM_BANDS),
      .NUM_SLICES(NUM_SLICES),
      .FFT_PATHS (FFT_PATHS)
  ) u_rtl (
      .clk           (clk),
      .rst_n         (rst_n),
      .clk_sample    (clk_sample),
      .rst_sample_n  (rst_sample_n),
      .rf_i          (rf_i),
      .rf_q          (rf_q),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(rtl_s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (rtl_s_axil_wready),
      .s_axil_bresp  (rtl_s_axil_bresp),
      .s_axil_bvalid (rtl_s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(rtl_s_axil_arready),
      .s_axil_rdata  (rtl_s_axil_rdata),
      .s_axil_rresp  (rtl_s_axil_rresp),
      .s_axil_rvalid (rtl_s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awaddr  (rtl_m_axi_awaddr),
      .m_axi_awlen   (rtl_m_axi_awlen),
      .m_axi_awsize  (rtl_m_axi_awsize),
      .m_axi_awburst (rtl_m_axi_awburst),
      .m_axi_awcache (rtl_m_axi_awcache),
      .m_axi_awprot  (rtl_m_axi_awprot),
      .m_axi_awvalid (rtl_m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (rtl_m_axi_wdata),
      .m_axi_wstrb   (rtl_m_axi_wstrb),
      .m_axi_wlast   (rtl_m_axi_wlast),
      .m_axi_wvalid  (rtl_m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (rtl_m_axi_bready),
      .irq           (rtl_irq),
      .pps_out       (rtl_pps_out),
      .time_mark_in  (time_mark_in)
  );

  bbp_round_if #(.NUM_SLICES(NUM_SLICES)) round_link ();
  bbp_lock_if lock_link ();
  bbp_fe_if #(.NUM_BANDS(NUM_BANDS)) fe_link ();
  bbp_dump_if #(.NUM_SLICES(NUM_SLICES)) dump_link ();
  bbp_shadow_if shadow_link ();

  assign round_link.run = u_rtl.round_link.run;
  assign round_link.coast = u_rtl.round_link.coast;
  assign round_link.round = u_rtl.round_link.round;
  assign round_link.block = u_rtl.round_link.block;
  assign round_link.restore = u_rtl.round_link.restore;
  assign round_link.active = u_rtl.round_link.active;
  assign round_link.start = u_rtl.round_link.start;
  assign round_link.stop = u_rtl.round_link.stop;
  assign round_link.cfg = u_rtl.round_link.cfg;
  assign round_link.profile = u_rtl.round_link.profile;
  assign round_link.shadow = u_rtl.round_link.shadow;
  assign lock_link.channel = u_rtl.lock_link.channel;
  assign lock_link.valid = u_rtl.lock_link.valid;
  assign lock_link.ready = u_rtl.lock_link.ready;
  assign lock_link.clear = u_rtl.lock_link.clear;
  assign lock_link.late = u_rtl.lock_link.late;
  assign lock_link.boundary_time = u_rtl.lock_link.boundary_time;
  assign fe_link.valid = u_rtl.fe_link.valid;
  assign fe_link.sample = u_rtl.fe_link.sample;
  assign dump_link.valid = u_rtl.dump_link.valid;
  assign dump_link.dump = u_rtl.dump_link.dump;
  assign dump_link.ready = u_rtl.dump_link.ready;
  assign shadow_link.valid = u_rtl.shadow_link.valid;
  assign shadow_link.channel = u_rtl.shadow_link.channel;
  assign shadow_link.entry = u_rtl.shadow_link.entry;
  assign shadow_link.ready = u_rtl.shadow_link.ready;

  // Compare the netlist with the copy
  // Data outputs are compared only while valid is high, because data registers are not reset and
  // start from different random values in the two copies.
  int unsigned mismatches;
  initial mismatches = 0;

  function automatic void compare(string name, logic [127:0] gate_value, logic [127:0] rtl_value);
    if (gate_value !== rtl_value) begin
      mismatches++;
      if (mismatches <= 10) begin
        $display("gate: %t %s netlist %h, RTL %h", $realtime, name, gate_value, rtl_value);
      end
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n === 1'b1 && u_rtl.core_rst_n === 1'b1) begin
      compare("s_axil_awready", 128'(s_axil_awready), 128'(rtl_s_axil_awready));
      compare("s_axil_wready", 128'(s_axil_wready), 128'(rtl_s_axil_wready));
      compare("s_axil_bvalid", 128'(s_axil_bvalid), 128'(rtl_s_axil_bvalid));
      compare("s_axil_arready", 128'(s_axil_arready), 128'(rtl_s_axil_arready));
      compare("s_axil_rvalid", 128'(s_axil_rvalid), 128'(rtl_s_axil_rvalid));
      compare("m_axi_awvalid", 128'(m_axi_awvalid), 128'(rtl_m_axi_awvalid));
      compare("m_axi_wvalid", 128'(m_axi_wvalid), 128'(rtl_m_axi_wvalid));
      compare("m_axi_bready", 128'(m_axi_bready), 128'(rtl_m_axi_bready));
      compare("irq", 128'(irq), 128'(rtl_irq));
      compare("pps_out", 128'(pps_out), 128'(rtl_pps_out));
      if (rtl_s_axil_bvalid) compare("s_axil_bresp", 128'(s_axil_bresp), 128'(rtl_s_axil_bresp));
      if (rtl_s_axil_rvalid) begin
        compare("s_axil_rresp", 128'(s_axil_rresp), 128'(rtl_s_axil_rresp));
        compare("s_axil_rdata", 128'(s_axil_rdata), 128'(rtl_s_axil_rdata));
      end
      if (rtl_m_axi_awvalid) begin
        compare("m_axi_awaddr", 128'(m_axi_awaddr), 128'(rtl_m_axi_awaddr));
        compare("m_axi_aw*", 128'({
                m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot}), 128'({
                rtl_m_axi_awlen,
                rtl_m_axi_awsize,
                rtl_m_axi_awburst,
                rtl_m_axi_awcache,
                rtl_m_axi_awprot
                }));
      end
      if (rtl_m_axi_wvalid) begin
        compare("m_axi_wdata", m_axi_wdata, rtl_m_axi_wdata);
        compare("m_axi_wstrb", 128'({m_axi_wstrb, m_axi_wlast}), 128'({
                rtl_m_axi_wstrb, rtl_m_axi_wlast}));
      end
    end
  end

  // Fail the case on any difference
  final begin
    if (mismatches != 0) begin
      $error("gate: %0d output mismatches between the netlist and the RTL copy", mismatches);
    end else begin
      $display("gate: netlist outputs equal to the RTL copy in every compared cycle");
    end
  end

endmodule
