// Bobr-BBP top-level testbench

module bbp_tb_top
  import bbp_pkg::*;
  import bbp_tb_pkg::*;
#(
    parameter int unsigned NUM_BANDS  = 1,
    parameter int unsigned NUM_SLICES = 1,
    parameter int unsigned FFT_PATHS  = 1
);
  timeunit 1ps; timeprecision 1fs;

  // Clocks
  // The sample clock is 40.92 MHz unless +sample_mhz says otherwise, and a case can scale its
  // period through pins.sample_period_scale.
  localparam realtime CORE_HALF_PERIOD = 1357.6626;
  realtime sample_half_period;
  realtime sample_phase;

  bbp_tb_pins_if pins ();
  bbp_tb_axil_if axil (.clk(pins.clk));
  bbp_tb_axi_if axi (.clk(pins.clk));

  // Generate the clocks
  // The half periods are computed at run time and are never zero.
  /* verilator lint_off ZERODLY */
  initial begin
    real sample_mhz;
    if (!$value$plusargs("sample_mhz=%f", sample_mhz)) sample_mhz = 40.92;
    sample_half_period = 1.0e6 / sample_mhz / 2.0;
    sample_phase = real'($urandom_range(24437)) + 0.5;
    pins.clk = 1'b0;
    pins.clk_sample = 1'b0;
    fork
      forever #(CORE_HALF_PERIOD) pins.clk = ~pins.clk;
      begin
        #(sample_phase);
        forever #(sample_half_period * pins.sample_period_scale) pins.clk_sample = ~pins.clk_sample;
      end
    join_none
  end

  // Count cycles and sample edges
  initial begin
    pins.cycle = 0;
    pins.sample_edge = 0;
  end
  always @(posedge pins.clk) pins.cycle <= pins.cycle + 1;
  always @(posedge pins.clk_sample) begin
    pins.sample_edge <= pins.sample_edge + 1;
    pins.sample_edge_time = $realtime;
  end

  // Device under test
  bbp_top #(
      .NUM_BANDS (NUM_BANDS),
      .NUM_SLICES(NUM_SLICES),
      .FFT_PATHS (FFT_PATHS)
  ) dut (
      .clk           (pins.clk),
      .rst_n         (pins.rst_n),
      .clk_sample    (pins.clk_sample),
      .rst_sample_n  (pins.rst_sample_n),
      .rf_i          (pins.rf_i[NUM_BANDS-1:0]),
      .rf_q          (pins.rf_q[NUM_BANDS-1:0]),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awprot (axil.awprot),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arprot (axil.arprot),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .m_axi_awaddr  (axi.awaddr),
      .m_axi_awlen   (axi.awlen),
      .m_axi_awsize  (axi.awsize),
      .m_axi_awburst (axi.awburst),
      .m_axi_awcache (axi.awcache),
      .m_axi_awprot  (axi.awprot),
      .m_axi_awvalid (axi.awvalid),
      .m_axi_awready (axi.awready),
      .m_axi_wdata   (axi.wdata),
      .m_axi_wstrb   (axi.wstrb),
      .m_axi_wlast   (axi.wlast),
      .m_axi_wvalid  (axi.wvalid),
      .m_axi_wready  (axi.wready),
      .m_axi_bresp   (axi.bresp),
      .m_axi_bvalid  (axi.bvalid),
      .m_axi_bready  (axi.bready),
      .irq           (pins.irq),
      .pps_out       (pins.pps_out),
      .time_mark_in  (pins.time_mark_in)
  );

  // Record coasted rounds
  // The scheduler decides a coast from the ring writer's position in the run cycle, which the model
  // cannot predict, so the decision is read here and passed on.
  initial pins.coasts = 0;
  always @(posedge pins.clk) begin
    if (pins.rst_n === 1'b1 && dut.round_link.run === 1'b1 && |dut.round_link.coast === 1'b1) begin
      pins.coast_round[pins.coasts%256] <= 32'(dut.round_link.round);
      pins.coast_block[pins.coasts%256] <= 64'(dut.round_link.block);
      pins.coast_slices[pins.coasts%256] <= MAX_SLICES'(dut.round_link.coast);
      pins.coasts <= pins.coasts + 1;
      tb_coverage::current.coast_seen(64'(dut.round_link.block));
    end
  end

  // Record every round run
  // A case can then check that no block was passed over.
  initial pins.runs = 0;
  always @(posedge pins.clk) begin
    if (pins.rst_n === 1'b1 && dut.round_link.run === 1'b1) begin
      pins.run_round[pins.runs%pins.RUN_KEEP] <= 32'(dut.round_link.round);
      pins.run_block[pins.runs%pins.RUN_KEEP] <= 64'(dut.round_link.block);
      pins.run_coasted[pins.runs%pins.RUN_KEEP] <= |dut.round_link.coast === 1'b1;
      pins.runs <= pins.runs + 1;
    end
  end

  // Record restores
  // The fields are stable from the rise of restore. Restores are counted from the last core reset.
  logic restore_before;
  initial begin
    pins.restores = 0;
    pins.stop_events = 0;
    foreach (pins.starts[c]) pins.starts[c] = 0;
  end
  always @(posedge pins.clk) begin
    int unsigned events;
    int unsigned channel;
    events = pins.stop_events;
    restore_before <= pins.rst_n === 1'b1 && dut.round_link.restore === 1'b1;
    if (pins.rst_n !== 1'b1) begin
      pins.restores <= 0;
    end else if (dut.round_link.restore === 1'b1 && !restore_before) begin
      pins.restore_round <= 32'(dut.round_link.round);
      pins.restore_block <= 64'(dut.round_link.block);
      pins.restores <= pins.restores + 1;
      for (int s = 0; s < NUM_SLICES; s++) begin
        channel = CH_PER_SLICE * s + int'(dut.round_link.round);
        if (dut.round_link.start[s] === 1'b1) begin
          pins.start_block[channel] <= 64'(dut.round_link.block);
          pins.starts[channel] <= pins.starts[channel] + 1;
          tb_coverage::current.start_seen(channel, dut.round_link.cfg[s],
                                          dut.round_link.profile[s]);
        end
        if (dut.round_link.active[s] === 1'b1) begin
          tb_coverage::current.entry_seen(channel, int'(dut.round_link.cfg[s].band),
                                          longint'(dut.round_link.shadow[s].carr_fcw));
        end
        if (dut.round_link.stop[s] === 1'b1) begin
          pins.stop_channel[events%256] <= channel;
          pins.stop_block[events%256]   <= 64'(dut.round_link.block);
          events++;
        end
      end
      pins.stop_events <= events;
    end
  end

  // Count dumps and stop entries
  // A case can then aim a command write at a dump burst, a stop in flight or a coasted round.
  initial begin
    pins.dumps = 0;
    pins.stop_entries = 0;
    pins.coasting = 1'b0;
  end
  always @(posedge pins.clk) begin
    pins.coasting <= pins.rst_n === 1'b1 && |dut.round_link.coast === 1'b1;
    if (pins.rst_n === 1'b1) begin
      if ((dut.dump_link.valid & dut.dump_link.ready) != '0) begin
        pins.dump_cycle[pins.dumps%4] <= pins.cycle;
        pins.dumps <= pins.dumps + 1;
      end
      if (dut.shadow_link.valid === 1'b1 && dut.shadow_link.ready === 1'b1 &&
          dut.shadow_link.entry.kind == SH_STOP) begin
        pins.stop_entry_channel <= int'(dut.shadow_link.channel);
        pins.stop_entries <= pins.stop_entries + 1;
      end
    end
  end

  // Record lock engine updates
  // The model takes a full update only once the design has passed it on, so a command written in
  // between sees exactly the updates made after the write.
  initial begin
    foreach (pins.updates[c]) pins.updates[c] = 0;
  end
  always @(posedge pins.clk) begin
    int unsigned channel;
    channel = int'(dut.lock_link.channel);
    if (pins.rst_n === 1'b1 && dut.lock_link.valid === 1'b1 && dut.lock_link.ready === 1'b1 &&
        dut.lock_link.clear !== 1'b1 && channel < MAX_CHANNELS) begin
      pins.update_time[channel][pins.updates[channel]%pins.UPDATE_KEEP] <=
          64'(dut.lock_link.boundary_time);
      pins.updates[channel] <= pins.updates[channel] + 1;

      // Fail on a late update
      // The scheduler cannot restore a round before its updates at top-level rates, so the model is
      // never told of one.
      if (dut.lock_link.late !== 1'b0) begin
        tb_log::fail($sformatf(
                     "channel %0d: late update at boundary %0d passed to the lock engine",
                     channel,
                     dut.lock_link.boundary_time
                     ));
      end
    end
  end

  // Count front-end strobes
  initial begin
    pins.fe_trace_band = 0;
    pins.fe_trace_from = '1;
    pins.fe_index = 0;
  end
  always @(posedge pins.clk) begin
    if (pins.rst_n !== 1'b1) begin
      pins.fe_index <= 0;
    end else if (dut.fe_link.valid === 1'b1) begin
      if (pins.fe_index >= pins.fe_trace_from &&
          pins.fe_index - pins.fe_trace_from < longint'(pins.FE_TRACE_SAMPLES)) begin
        pins.fe_trace[20'(pins.fe_index-pins.fe_trace_from)] <=
            dut.fe_link.sample[pins.fe_trace_band % NUM_BANDS];
      end
      pins.fe_index <= pins.fe_index + 1;
    end
  end

  // Run the named scenario
  initial begin
    tb_env   env;
    tb_cases cases;
    $timeformat(-6, 3, " us", 12);
    env   = new(pins, axil, axi, NUM_BANDS, NUM_SLICES, FFT_PATHS);
    cases = new(env);
    cases.run();
  end
endmodule
