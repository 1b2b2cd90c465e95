// Closed carrier loop on model correlator sums

module tb_loop_track;
  import bbp_pkg::*;

  `include "bbp_model_dpi.svh"

  localparam int NUM_SLICES = 1;
  localparam int SEED = 4512;
  localparam int EPOCHS = 20000;
  localparam int SETTLE_EPOCHS = 1000;
  localparam int SAMPLES = 40920;
  localparam real SAMPLE_RATE = 40.92e6;
  localparam real FCW_SCALE = 281474976710656.0;
  localparam real B_PLL = 10.0;
  localparam real PI = 3.14159265358979;
  localparam int WATCHDOG_CYCLES = 30_000_000;
  localparam int CODE_EPOCHS = 400;
  localparam real CHIP_METERS = 299792458.0 / 1.023e6;
  localparam real CODE_BOUND_METERS = 0.02;

  logic   clk;
  logic   rst_n;
  int     passed;
  int     failed;
  chandle model;

  bbp_regbus_if rb_loop ();
  bbp_regbus_if rb_lock ();
  bbp_dump_if #(.NUM_SLICES(NUM_SLICES)) dump ();
  bbp_shadow_if shadow ();
  bbp_round_if #(.NUM_SLICES(NUM_SLICES)) round ();
  bbp_lock_if lock ();
  bbp_lockq_if query ();
  bbp_record_if #(.NUM_PROD(3)) records ();

  logic irq_cmd_done;
  logic irq_loop_late;

  bbp_loop #(
      .NUM_SLICES(NUM_SLICES),
      .PROD_INDEX(0),
      .NUM_PROD  (3)
  ) u_loop (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs         (rb_loop),
      .dump         (dump),
      .shadow       (shadow),
      .round        (round),
      .lock         (lock),
      .records      (records),
      .irq_cmd_done (irq_cmd_done),
      .irq_loop_late(irq_loop_late)
  );

  bbp_lock #(
      .NUM_SLICES(NUM_SLICES)
  ) u_lock (
      .clk  (clk),
      .rst_n(rst_n),
      .regs (rb_lock),
      .lock (lock),
      .query(query)
  );

  shadow_t taken[$];
  logic [CODE_FRAC_W-1:0] last_rate;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Report a check
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // Write a loop register
  task automatic loop_write(input int unsigned address, input logic [31:0] data);
    int waited = 0;
    @(negedge clk);
    rb_loop.req = 1'b1;
    rb_loop.we = 1'b1;
    rb_loop.addr = REG_ADDR_W'(address);
    rb_loop.wdata = data;
    rb_loop.wstrb = 4'hF;
    @(negedge clk);
    rb_loop.req = 1'b0;
    while (!rb_loop.ack && (waited < REGBUS_TIMEOUT)) begin
      @(negedge clk);
      waited++;
    end
    check(rb_loop.ack && !rb_loop.err, $sformatf("loop write 0x%05x", address));
  endtask

  // Take shadow entries and records
  always @(posedge clk) begin
    if (rst_n && shadow.valid && shadow.ready) begin
      taken.push_back(shadow.entry);
    end
  end

  always @(negedge clk) begin
    shadow.ready  <= 1'b1;
    records.ready <= records.valid;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL: watchdog fired after %0d cycles", WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  // Feed a dump, return the DLL term
  task automatic update_code(input int gen, input longint boundary_time,
                             input logic [CODE_FRAC_W-1:0] rate_ref, output longint dll);
    logic [CODE_FRAC_W-1:0] difference;
    longint fcw;
    update(gen, boundary_time, fcw);
    difference = last_rate - rate_ref;
    dll = longint'($signed(difference));
  endtask

  // Feed a dump, return the FCW
  task automatic update(input int gen, input longint boundary_time, output longint fcw);
    dump_t d;
    int waited = 0;
    d = '0;
    d.channel = '0;
    d.gen = GEN_W'(gen);
    d.boundary_time = boundary_time;
    for (int c = 0; c < NUM_CORR; c++) begin
      d.sums[c].i = ACC_W'(bbp_model_analytic_sum(model, c, 0));
      d.sums[c].q = ACC_W'(bbp_model_analytic_sum(model, c, 1));
    end
    @(negedge clk);
    dump.valid[0] = 1'b1;
    dump.dump[0]  = d;
    @(posedge clk);
    while (!dump.ready[0]) @(posedge clk);
    @(negedge clk);
    dump.valid[0] = 1'b0;
    while ((taken.size() == 0) && (waited < 1000)) begin
      @(negedge clk);
      waited++;
    end
    check(taken.size() == 1, "one shadow entry per update");
    fcw = longint'($signed(taken[0].carr_fcw));
    last_rate = taken[0].code_rate_int;
    void'(taken.pop_front());
  endtask

  // Track a carrier
  task automatic track(input real cn0_dbhz, input real doppler_hz, input real start_error_hz,
                       output real sigma_cycles, output int slips);
    longint fcw_start, fcw_active, fcw_pending, fcw_new;
    bit have_pending;
    real residual, residual_mid, freq_error, sum, square;
    int count;
    int gen;

    fcw_start = longint'((doppler_hz + start_error_hz) * FCW_SCALE / SAMPLE_RATE);
    loop_write(int'(REG_CHAN_BASE) + 'h148, 32'd0);
    loop_write(int'(REG_CHAN_BASE) + 'h100, 32'd1000);
    loop_write(int'(REG_CHAN_BASE) + 'h104, 32'd0);
    loop_write(int'(REG_CHAN_BASE) + 'h108, 32'd0);
    loop_write(int'(REG_CHAN_BASE) + 'h10C, 32'd0);
    loop_write(int'(REG_CHAN_BASE) + 'h110, fcw_start[31:0]);
    loop_write(int'(REG_CHAN_BASE) + 'h114, {16'd0, fcw_start[47:32]});
    loop_write(int'(REG_CHAN_BASE) + 'h118, {5'd0, 3'd0, 6'd0, 2'd0, 4'd0, 12'd1540});
    loop_write(int'(REG_CHAN_BASE) + 'h140, 32'd1);
    repeat (300) @(negedge clk);
    check(taken.size() == 1 && taken[0].kind == SH_START, "start entry");
    gen = int'(taken[0].gen);
    void'(taken.pop_front());

    void'(bbp_model_analytic_set(model, "cn0_dbhz", cn0_dbhz));
    fcw_active = fcw_start;
    have_pending = 1'b0;
    fcw_pending = 0;
    residual = 0.1;
    sum = 0.0;
    square = 0.0;
    count = 0;
    slips = 0;
    for (int k = 0; k < EPOCHS; k++) begin
      freq_error   = doppler_hz - real'(fcw_active) * SAMPLE_RATE / FCW_SCALE;
      residual_mid = residual + freq_error * real'(SAMPLES) / SAMPLE_RATE / 2.0;
      void'(bbp_model_analytic_set(model, "phase_cycles", residual_mid));
      void'(bbp_model_analytic_set(model, "freq_hz", freq_error));
      void'(bbp_model_analytic_run(model));
      residual = residual + doppler_hz * real'(SAMPLES) / SAMPLE_RATE -
          real'(fcw_active) * real'(SAMPLES) / FCW_SCALE;
      update(gen, longint'(k + 1) * SAMPLES, fcw_new);

      // Apply the previous update
      if (have_pending) fcw_active = fcw_pending;
      fcw_pending  = fcw_new;
      have_pending = 1'b1;

      if (k >= SETTLE_EPOCHS) begin
        if ((residual > 0.5) || (residual < -0.5)) begin
          slips++;
          residual = residual - real'($rtoi(residual + ((residual > 0) ? 0.5 : -0.5)));
        end
        sum += residual;
        square += residual * residual;
        count++;
      end
      if (k % 5000 == 4999) begin
        $display("  %0.0f dB-Hz: %0d epochs, residual %0.4f cycles, frequency error %0.3f Hz",
                 cn0_dbhz, k + 1, residual, freq_error);
      end
    end
    sigma_cycles = $sqrt(square / real'(count) - (sum / real'(count)) ** 2);
  endtask


  // Close the code loop
  task automatic track_code(input real delay, input real mp_phase, input real start_error,
                            output real code_error);
    longint fcw;
    logic [CODE_FRAC_W-1:0] rate_ref;
    longint dll_active, dll_pending, dll_new;
    bit have_pending;
    real tau, sum;
    int gen;

    loop_write(int'(REG_CHAN_BASE) + 'h110, 32'd0);
    loop_write(int'(REG_CHAN_BASE) + 'h114, 32'd0);
    loop_write(int'(REG_CHAN_BASE) + 'h118, {5'd0, 3'd1, 6'd0, 2'd0, 4'd0, 12'd1540});
    loop_write(int'(REG_CHAN_BASE) + 'h140, 32'd1);
    repeat (300) @(negedge clk);
    check(taken.size() == 1 && taken[0].kind == SH_START, "start entry");
    gen = int'(taken[0].gen);
    rate_ref = taken[0].code_rate_int;
    void'(taken.pop_front());

    void'(bbp_model_analytic_set(model, "mp_delay_chips", delay));
    void'(bbp_model_analytic_set(model, "mp_phase_cycles", mp_phase));
    tau = start_error;
    dll_active = 0;
    dll_pending = 0;
    have_pending = 1'b0;
    sum = 0.0;
    for (int k = 0; k < CODE_EPOCHS; k++) begin
      void'(bbp_model_analytic_set(
          model, "code_chips", tau - real'(dll_active) * real'(SAMPLES) / 2.0 / FCW_SCALE
      ));
      void'(bbp_model_analytic_run(model));
      tau = tau - real'(dll_active) * real'(SAMPLES) / FCW_SCALE;
      update_code(gen, longint'(k + 1) * SAMPLES, rate_ref, dll_new);
      if (have_pending) dll_active = dll_pending;
      dll_pending  = dll_new;
      have_pending = 1'b1;
      if (k >= CODE_EPOCHS - 50) sum += tau;
    end
    code_error = sum / 50.0;
  endtask

  initial begin
    real sigma, expected;
    real envelope, converged, difference_m, worst;
    int slips;

    passed = 0;
    failed = 0;
    void'($urandom(SEED));
    $display("tb_loop_track: seed %0d", SEED);
    model = bbp_model_create(SEED, 1);
    void'(bbp_model_analytic_set(model, "kind", 0));
    void'(bbp_model_analytic_set(model, "samples", SAMPLES));
    void'(bbp_model_analytic_set(model, "noise_rms", 2.0));
    void'(bbp_model_analytic_set(model, "pilot_share", 1.0));
    void'(bbp_model_analytic_set(model, "data_bits", 0));
    void'(bbp_model_analytic_set(model, "noise", 1));
    void'(bbp_model_analytic_set(model, "seed", SEED));
    rst_n = 1'b0;
    rb_loop.req = 1'b0;
    rb_lock.req = 1'b0;
    query.req = 1'b0;
    dump.valid = '0;
    dump.dump = '0;
    round.restore = 1'b0;
    round.round = '0;
    round.block = '0;
    round.run = 1'b0;
    round.active = '0;
    round.start = '0;
    round.stop = '0;
    round.coast = '0;
    round.cfg = '0;
    round.profile = '0;
    round.shadow = '0;
    records.valid[2:1] = '0;
    records.data[2:1] = '0;
    records.last[2:1] = '0;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // 10 Hz PLL profile
    $display("step: program a 10 Hz PLL");
    loop_write(int'(REG_LOOP_BASE) + 'h100, 32'd0);
    loop_write(int'(REG_LOOP_BASE) + 'h104, {11'd0, 5'd13, 16'd22416});
    loop_write(int'(REG_LOOP_BASE) + 'h108, {11'd0, 5'd7, 16'd19133});
    loop_write(int'(REG_LOOP_BASE) + 'h10C, 32'd0);
    loop_write(int'(REG_LOOP_BASE) + 'h110, 32'd0);

    // Compare the phase jitter with theory
    $display("step: 45 dB-Hz, %0d epochs", EPOCHS);
    track(45.0, 1500.3, 2.0, sigma, slips);
    expected = $sqrt(B_PLL / (10.0 ** 4.5)) / (2.0 * PI);
    $display(
        "result: phase standard deviation %0.5f cycles, formula (13) gives %0.5f (ratio %0.3f)",
        sigma, expected, sigma / expected);
    check(slips == 0, $sformatf("no cycle slip at 45 dB-Hz (%0d)", slips));
    check((sigma > 0.9 * expected) && (sigma < 1.1 * expected),
          "phase standard deviation within 10% of formula (13)");

    // Count cycle slips at low C/N0
    $display("step: 27 dB-Hz, %0d epochs", EPOCHS);
    track(27.0, -830.7, 1.0, sigma, slips);
    $display("result: %0d cycle slips at 27 dB-Hz, phase standard deviation %0.4f cycles", slips,
             sigma);
    check(slips == 0, "no cycle slip at 27 dB-Hz");

    // Compare the code error with the envelope
    $display("step: DLL on CBOC with TM6(0.5), one reflection of amplitude 0.5, 12 delays");
    loop_write(int'(REG_LOOP_BASE) + 'h120, 32'd0);
    loop_write(int'(REG_LOOP_BASE) + 'h124, 32'd0);
    loop_write(int'(REG_LOOP_BASE) + 'h128, 32'd0);
    loop_write(int'(REG_LOOP_BASE) + 'h12C, 32'd0);
    loop_write(int'(REG_LOOP_BASE) + 'h130, {11'd0, 5'd16, 16'd3245});
    void'(bbp_model_analytic_set(model, "kind", 3));
    void'(bbp_model_analytic_set(model, "pilot_share", 0.5));
    void'(bbp_model_analytic_set(model, "alpha", 0.5));
    void'(bbp_model_analytic_set(model, "spacing_chips", 0.05));
    void'(bbp_model_analytic_set(model, "noise", 0));
    void'(bbp_model_analytic_set(model, "cn0_dbhz", 80.0));
    void'(bbp_model_analytic_set(model, "phase_cycles", 0.0));
    void'(bbp_model_analytic_set(model, "freq_hz", 0.0));
    void'(bbp_model_analytic_set(model, "mp_amp", 0.5));
    worst = 0.0;
    for (int n = 1; n <= 12; n++) begin
      for (int p = 0; p < 2; p++) begin
        envelope = bbp_model_envelope(model, 0.05 * n, 0.5 * p);
        track_code(0.05 * n, 0.5 * p, envelope + 0.01, converged);
        difference_m = (converged - envelope) * CHIP_METERS;
        if (((difference_m < 0.0) ? -difference_m : difference_m) > worst)
          worst = ((difference_m < 0.0) ? -difference_m : difference_m);
        $display("  delay %0.2f chips, phase %0d deg: envelope %0.3f m, loop %0.3f m, bias %0.4f m",
                 0.05 * n, 180 * p, envelope * CHIP_METERS, converged * CHIP_METERS, difference_m);
        check(((difference_m < 0.0) ? -difference_m : difference_m) <= CODE_BOUND_METERS, $sformatf(
              "DLL bias within 2 cm of the envelope at %0.2f chips, %0d deg", 0.05 * n, 180 * p));
      end
    end
    $display("result: largest DLL bias against the envelope %0.4f m (bound 0.02 m)", worst);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) begin
      $fatal(1, "tb_loop_track failed");
    end
    $finish;
  end

endmodule
