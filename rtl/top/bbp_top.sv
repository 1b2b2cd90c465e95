// Bobr-BBP top level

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

  localparam int unsigned NUM_REQ = NUM_SLICES + 1;
  localparam int unsigned NUM_PROD = 3;

  logic core_rst_n;
  logic sample_rst_n;
  logic [IRQ_CAUSES-1:0] irq_event;

  // Synchronize resets
  bbp_rst_sync u_core_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(core_rst_n)
  );

  bbp_rst_sync u_sample_rst_sync (
      .clk      (clk_sample),
      .rst_in_n (rst_sample_n),
      .rst_out_n(sample_rst_n)
  );

  // Unit links
  bbp_regbus_if rb_fe ();
  bbp_regbus_if rb_time ();
  bbp_regbus_if rb_sched ();
  bbp_regbus_if rb_loop ();
  bbp_regbus_if rb_lock ();
  bbp_regbus_if rb_code ();
  bbp_regbus_if rb_acq ();
  bbp_fe_if #(.NUM_BANDS(NUM_BANDS)) fe_link ();
  bbp_replay_if #(.NUM_BANDS(NUM_BANDS)) replay_link ();
  bbp_round_if #(.NUM_SLICES(NUM_SLICES)) round_link ();
  bbp_code_if #(.NUM_REQ(NUM_REQ)) code_link ();
  bbp_dump_if #(.NUM_SLICES(NUM_SLICES)) dump_link ();
  bbp_shadow_if shadow_link ();
  bbp_latch_if #(.NUM_SLICES(NUM_SLICES)) latch_link ();
  bbp_lock_if lock_link ();
  bbp_lockq_if lockq_link ();
  bbp_record_if #(.NUM_PROD(NUM_PROD)) record_link ();

  // Sample path and front end
  bbp_frontend #(
      .NUM_BANDS(NUM_BANDS)
  ) u_frontend (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .clk_sample  (clk_sample),
      .rst_sample_n(sample_rst_n),
      .rf_i        (rf_i),
      .rf_q        (rf_q),
      .regs        (rb_fe),
      .fe_out      (fe_link),
      .irq_disc    (irq_event[IRQ_SAMPLE_DISC])
  );

  // Sample rings
  bbp_ring_bank #(
      .NUM_BANDS(NUM_BANDS)
  ) u_ring (
      .clk   (clk),
      .rst_n (core_rst_n),
      .fe_in (fe_link),
      .replay(replay_link)
  );

  // Scheduler
  bbp_sched #(
      .NUM_BANDS (NUM_BANDS),
      .NUM_SLICES(NUM_SLICES)
  ) u_sched (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .regs          (rb_sched),
      .replay        (replay_link),
      .round         (round_link),
      .shadow        (shadow_link),
      .latch         (latch_link),
      .irq_overrun   (irq_event[IRQ_RING_OVERRUN]),
      .irq_start_late(irq_event[IRQ_START_LATE])
  );

  // Correlator slices
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    bbp_slice #(
        .SLICE_INDEX(slice),
        .NUM_BANDS  (NUM_BANDS),
        .NUM_SLICES (NUM_SLICES),
        .NUM_REQ    (NUM_REQ)
    ) u_slice (
        .clk   (clk),
        .rst_n (core_rst_n),
        .round (round_link),
        .replay(replay_link),
        .code  (code_link),
        .dump  (dump_link),
        .latch (latch_link)
    );
  end

  // Code store
  bbp_code #(
      .NUM_REQ(NUM_REQ)
  ) u_code (
      .clk  (clk),
      .rst_n(core_rst_n),
      .regs (rb_code),
      .fetch(code_link)
  );

  // Loop engine
  bbp_loop #(
      .NUM_SLICES(NUM_SLICES),
      .PROD_INDEX(0),
      .NUM_PROD  (NUM_PROD)
  ) u_loop (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .regs         (rb_loop),
      .dump         (dump_link),
      .shadow       (shadow_link),
      .round        (round_link),
      .lock         (lock_link),
      .records      (record_link),
      .irq_cmd_done (irq_event[IRQ_CMD_DONE]),
      .irq_loop_late(irq_event[IRQ_LOOP_LATE])
  );

  // Lock engine
  bbp_lock #(
      .NUM_SLICES(NUM_SLICES)
  ) u_lock (
      .clk  (clk),
      .rst_n(core_rst_n),
      .regs (rb_lock),
      .lock (lock_link),
      .query(lockq_link)
  );

  // Time base, latch and PPS
  bbp_meas #(
      .NUM_SLICES(NUM_SLICES),
      .PROD_INDEX(1),
      .NUM_PROD  (NUM_PROD)
  ) u_meas (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .regs         (rb_time),
      .fe_in        (fe_link),
      .latch        (latch_link),
      .query        (lockq_link),
      .records      (record_link),
      .pps_out      (pps_out),
      .time_mark_in (time_mark_in),
      .irq_meas_set (irq_event[IRQ_MEAS_SET]),
      .irq_pps      (irq_event[IRQ_PPS]),
      .irq_time_mark(irq_event[IRQ_TIME_MARK])
  );

  // Acquisition
  bbp_acq #(
      .FFT_PATHS (FFT_PATHS),
      .NUM_BANDS (NUM_BANDS),
      .PROD_INDEX(2),
      .NUM_PROD  (NUM_PROD),
      .NUM_REQ   (NUM_REQ)
  ) u_acq (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .regs        (rb_acq),
      .fe_in       (fe_link),
      .code        (code_link),
      .records     (record_link),
      .irq_acq_done(irq_event[IRQ_ACQ_DONE])
  );

  // Registers, records, DMA and interrupts
  bbp_host #(
      .NUM_BANDS (NUM_BANDS),
      .NUM_SLICES(NUM_SLICES),
      .FFT_PATHS (FFT_PATHS),
      .NUM_PROD  (NUM_PROD)
  ) u_host (
      .clk           (clk),
      .rst_n         (core_rst_n),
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
      .rb_fe         (rb_fe),
      .rb_time       (rb_time),
      .rb_sched      (rb_sched),
      .rb_loop       (rb_loop),
      .rb_lock       (rb_lock),
      .rb_code       (rb_code),
      .rb_acq        (rb_acq),
      .records       (record_link),
      .irq_event     (irq_event),
      .irq           (irq)
  );

  // Record and DMA causes are raised inside the host
  assign irq_event[IRQ_RECORDS]   = 1'b0;
  assign irq_event[IRQ_DMA_ERROR] = 1'b0;
  assign irq_event[IRQ_DMA_DROP]  = 1'b0;

endmodule
