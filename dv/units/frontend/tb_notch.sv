// Notch filter testbench

module tb_notch
  import bbp_pkg::*;
;

  localparam int unsigned NUM_BANDS = 3;
  localparam int unsigned NOTCHES = 2;
  localparam int unsigned JAMMERS = 2;
  localparam int unsigned SEED_BAND[NUM_BANDS] = '{32'h0a0f_0101, 32'h0a0f_0202, 32'h0a0f_0303};
  localparam realtime CLK_HALF = 1.3575;
  // Run at the rate limit
  // Most samples are popped 8 cycles apart and meet the notch terms just in time.
  localparam realtime SAMPLE_HALF = 8.02 * CLK_HALF;
  localparam int unsigned PHASE_SAMPLES = 16000;
  localparam real TWO_PI = 6.283185307179586;

  // Acceptance limits
  localparam real MIN_SUPPRESSION_DB = 20.0;
  localparam real MAX_SIGNAL_LOSS_DB = 1.0;
  localparam real MAX_POWER_CHANGE_DB = 0.5;
  localparam real MAX_FREQUENCY_ERROR = 0.002;

  // Register offsets
  localparam logic [11:0] BAND_CTRL = 12'h000;
  localparam logic [11:0] BAND_BLANK = 12'h010;
  localparam logic [11:0] BAND_NOTCH_CTRL = 12'h040;
  localparam logic [11:0] BAND_NOTCH_ZERO = 12'h044;
  localparam logic [11:0] SP_RESTART_SAMPLE = 12'hF14;
  localparam logic [31:0] NOTCH_CTRL_RESET = 32'h000A_0500;

  typedef struct {
    real amplitude;
    real frequency;
    real drift;
    real phase;
  } jammer_t;

  typedef struct {
    jammer_t     jammer[JAMMERS];
    real         noise;
    real         signal;
    int unsigned rng;
  } scene_t;

  typedef struct {
    int  x_i;
    int  x_q;
    int  clean_i;
    int  clean_q;
    real phase[JAMMERS];
    int  chip_i;
    int  chip_q;
  } entry_t;

  typedef struct {
    bit          enable;
    int unsigned dc_shift;
    int unsigned blank_thresh;
    int unsigned blank_hold;
    bit          notch_enable[NOTCHES];
    int unsigned pole_shift[NOTCHES];
    int unsigned step_shift[NOTCHES];
  } config_t;

  typedef struct {
    longint      zero_re;
    longint      zero_im;
    longint      state_i;
    longint      state_q;
    int unsigned count;
    longint      in_sum;
    longint      out_sum;
    bit          lock;
  } notch_t;

  typedef struct {
    longint      dc_i;
    longint      dc_q;
    int unsigned hold;
    notch_t      notch[NOTCHES];
  } model_t;

  typedef sample_t [NUM_BANDS-1:0] delivered_t;

  typedef struct {
    real tone_re[JAMMERS];
    real tone_im[JAMMERS];
    real tone_off_re[JAMMERS];
    real tone_off_im[JAMMERS];
    real signal_re;
    real signal_im;
    real clean_re;
    real clean_im;
    real power;
    real power_off;
  } measure_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clk_sample = 1'b0;
  logic rst_sample_n = 1'b0;
  logic sample_run = 1'b1;
  logic [NUM_BANDS-1:0][RF_W-1:0] rf_i;
  logic [NUM_BANDS-1:0][RF_W-1:0] rf_q;
  logic irq_disc;

  bbp_regbus_if regs ();
  bbp_fe_if #(.NUM_BANDS(NUM_BANDS)) fe ();

  int unsigned passed = 0;
  int unsigned failed = 0;

  scene_t scene[NUM_BANDS];
  entry_t pending[NUM_BANDS];
  entry_t sample_log[int unsigned][NUM_BANDS];
  int unsigned sample_number = 0;

  config_t config_model[NUM_BANDS];
  model_t model_main[NUM_BANDS];
  model_t model_off[NUM_BANDS];
  model_t model_clean[NUM_BANDS];
  measure_t measure[NUM_BANDS];
  int unsigned expect_number = 0;
  bit first_sample = 1'b1;
  longint unsigned delivered = 0;
  int unsigned breaks = 0;
  int unsigned phase_count = 0;
  int unsigned phase_length = 0;
  delivered_t out_queue[$];
  bit bus_busy = 1'b0;
  bit in_core_reset = 1'b1;

  function automatic int unsigned next_random(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic real gaussian(ref int unsigned state);
    real u1;
    real u2;
    u1 = (real'(next_random(state)) + 1.0) / 4294967296.0;
    u2 = real'(next_random(state)) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  function automatic int quantize_rf(real value);
    int level;
    level = int'($floor(value + 0.5));
    if (level > 7) level = 7;
    if (level < -8) level = -8;
    return level;
  endfunction

  task automatic check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("FAIL %0t: %s", $realtime, message);
    end
  endtask

  bbp_frontend #(
      .NUM_BANDS(NUM_BANDS)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clk_sample  (clk_sample),
      .rst_sample_n(rst_sample_n),
      .rf_i        (rf_i),
      .rf_q        (rf_q),
      .regs        (regs.unit),
      .fe_out      (fe.source),
      .irq_disc    (irq_disc)
  );

  // Clocks
  always #(CLK_HALF * 1ns) clk = !clk;

  always begin
    #(SAMPLE_HALF * 1ns);
    if (sample_run || clk_sample) clk_sample = !clk_sample;
  end

  // Generate an RF sample
  function automatic entry_t generate_entry(ref scene_t sc);
    entry_t entry;
    real jam_i;
    real jam_q;
    real base_i;
    real base_q;
    jam_i = 0.0;
    jam_q = 0.0;
    for (int j = 0; j < JAMMERS; j++) begin
      entry.phase[j] = sc.jammer[j].phase;
      jam_i += sc.jammer[j].amplitude * $cos(TWO_PI * sc.jammer[j].phase);
      jam_q += sc.jammer[j].amplitude * $sin(TWO_PI * sc.jammer[j].phase);
      sc.jammer[j].phase += sc.jammer[j].frequency;
      sc.jammer[j].phase -= $floor(sc.jammer[j].phase);
      sc.jammer[j].frequency += sc.jammer[j].drift;
    end
    entry.chip_i = (next_random(sc.rng) & 32'h0001_0000) != 0 ? 1 : -1;
    entry.chip_q = (next_random(sc.rng) & 32'h0001_0000) != 0 ? 1 : -1;
    base_i = sc.signal * entry.chip_i + sc.noise * gaussian(sc.rng);
    base_q = sc.signal * entry.chip_q + sc.noise * gaussian(sc.rng);
    entry.x_i = quantize_rf(base_i + jam_i);
    entry.x_q = quantize_rf(base_q + jam_q);
    entry.clean_i = quantize_rf(base_i);
    entry.clean_q = quantize_rf(base_q);
    return entry;
  endfunction

  // Drive and log RF samples
  always @(posedge clk_sample) begin
    if (rst_sample_n) begin
      sample_number++;
      sample_log[sample_number] = pending;
    end
    for (int band = 0; band < NUM_BANDS; band++) begin
      pending[band] = generate_entry(scene[band]);
      rf_i[band] <= RF_W'(pending[band].x_i);
      rf_q[band] <= RF_W'(pending[band].x_q);
    end
  end

  // Collect delivered samples
  always @(posedge clk) begin
    if (rst_n && fe.valid) begin
      out_queue.push_back(fe.sample);
      delivered++;
    end
    if (rst_n && (irq_disc || (fe.valid && fe.discontinuity))) breaks++;
  end

  // Register bus access, one at a time
  task automatic bus(input bit we, input logic [11:0] offset, input logic [31:0] wdata,
                     input logic [3:0] wstrb, output logic [31:0] rdata, output logic err);
    int unsigned waited;
    while (bus_busy) @(posedge clk);
    bus_busy = 1'b1;
    regs.req   <= 1'b1;
    regs.we    <= we;
    regs.addr  <= REG_BAND_BASE | REG_ADDR_W'(offset);
    regs.wdata <= wdata;
    regs.wstrb <= wstrb;
    @(posedge clk);
    regs.req <= 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!regs.ack && waited < REGBUS_TIMEOUT);
    check(regs.ack, $sformatf("no ack at offset %03h", offset));
    rdata = regs.rdata;
    err   = regs.err;
    @(posedge clk);
    bus_busy = 1'b0;
  endtask

  task automatic reg_read(input logic [11:0] offset, output logic [31:0] rdata);
    logic err;
    bus(1'b0, offset, '0, '0, rdata, err);
    check(!err, $sformatf("read error at offset %03h", offset));
  endtask

  task automatic reg_write(input logic [11:0] offset, input logic [31:0] wdata,
                           input logic [3:0] wstrb = 4'hF);
    logic [31:0] rdata;
    logic err;
    bus(1'b1, offset, wdata, wstrb, rdata, err);
    check(!err, $sformatf("write error at offset %03h", offset));
  endtask

  function automatic logic [11:0] notch_offset(int unsigned band, int unsigned notch,
                                               logic [11:0] offset);
    return 12'(band * 256 + notch * 8) + offset;
  endfunction

  // Behavioural notch filter
  function automatic longint clip(longint value, longint low, longint high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic longint sign_of(longint value);
    return (value > 0) ? 1 : (value < 0) ? -1 : 0;
  endfunction

  function automatic longint magnitude(longint value);
    return (value < 0) ? -value : value;
  endfunction

  task automatic notch_clear(ref notch_t st);
    st.state_i = 0;
    st.state_q = 0;
    st.count = 0;
    st.in_sum = 0;
    st.out_sum = 0;
    st.lock = 1'b0;
  endtask

  task automatic notch_step(ref notch_t st, input bit enable, input int unsigned pole,
                            input int unsigned step, input longint x_i, input longint x_q,
                            output longint y_i, output longint y_q);
    longint a;
    longint b;
    longint feedback_i;
    longint feedback_q;
    longint cancel_i;
    longint cancel_q;
    longint d_re;
    longint d_im;
    if (!enable) begin
      y_i = x_i;
      y_q = x_q;
      return;
    end

    // Terms from the state before this sample
    a = st.zero_re * st.state_i - st.zero_im * st.state_q;
    b = st.zero_re * st.state_q + st.zero_im * st.state_i;
    feedback_i = (a + 8192) >>> 14;
    feedback_q = (b + 8192) >>> 14;
    cancel_i = (a + (longint'(1) <<< (13 + pole))) >>> (14 + pole);
    cancel_q = (b + (longint'(1) <<< (13 + pole))) >>> (14 + pole);

    // Output
    y_i = clip(x_i - cancel_i, -512, 511);
    y_q = clip(x_q - cancel_q, -512, 511);

    // Sign-sign zero step
    if (step <= 13) begin
      d_re = sign_of(y_i) * sign_of(st.state_i) + sign_of(y_q) * sign_of(st.state_q);
      d_im = sign_of(y_q) * sign_of(st.state_i) - sign_of(y_i) * sign_of(st.state_q);
      st.zero_re = clip(st.zero_re + d_re * (longint'(1) <<< (13 - step)), -32768, 32767);
      st.zero_im = clip(st.zero_im + d_im * (longint'(1) <<< (13 - step)), -32768, 32767);
    end

    // State
    st.state_i = clip(y_i + feedback_i, -32768, 32767);
    st.state_q = clip(y_q + feedback_q, -32768, 32767);

    // Lock window
    st.in_sum += magnitude(x_i) + magnitude(x_q);
    st.out_sum += magnitude(y_i) + magnitude(y_q);
    st.count++;
    if (st.count == 4096) begin
      st.lock = st.out_sum < (st.in_sum - (st.in_sum >>> 2));
      st.count = 0;
      st.in_sum = 0;
      st.out_sum = 0;
    end
  endtask

  // Behavioural band front end
  function automatic int requantize(longint y);
    int level;
    level = int'(magnitude(y) >= 8) + int'(magnitude(y) >= 24) + int'(magnitude(y) >= 40);
    return (y < 0) ? -level : level;
  endfunction

  task automatic band_step(ref model_t st, input config_t cfg, input bit notches_on, input int x_i,
                           input int x_q, output int out_i, output int out_q);
    longint y_i;
    longint y_q;
    bit hit;
    bit blanked;
    out_i = 0;
    out_q = 0;
    if (!cfg.enable) return;

    // Blank pulses
    hit = (cfg.blank_thresh != 0) && ((magnitude(longint'(x_i)) >= longint'(cfg.blank_thresh)) ||
                                      (magnitude(longint'(x_q)) >= longint'(cfg.blank_thresh)));
    blanked = hit || (st.hold != 0);
    if (hit) st.hold = cfg.blank_hold;
    else if (st.hold != 0) st.hold--;
    if (blanked) return;

    // Remove DC
    y_i = 16 * x_i - ((st.dc_i + 2048) >>> 12);
    y_q = 16 * x_q - ((st.dc_q + 2048) >>> 12);
    if (cfg.dc_shift == 0) begin
      st.dc_i = 0;
      st.dc_q = 0;
    end else begin
      st.dc_i = st.dc_i + ((longint'(x_i) * 65536 - st.dc_i) >>> cfg.dc_shift);
      st.dc_q = st.dc_q + ((longint'(x_q) * 65536 - st.dc_q) >>> cfg.dc_shift);
    end

    // Cascade the notches and requantize
    for (int notch = 0; notch < NOTCHES; notch++) begin
      notch_step(st.notch[notch], notches_on && cfg.notch_enable[notch], cfg.pole_shift[notch],
                 cfg.step_shift[notch], y_i, y_q, y_i, y_q);
    end
    out_i = requantize(y_i);
    out_q = requantize(y_q);
  endtask

  task automatic model_reset();
    for (int band = 0; band < NUM_BANDS; band++) begin
      config_model[band].enable = 1'b1;
      config_model[band].dc_shift = 10;
      config_model[band].blank_thresh = 0;
      config_model[band].blank_hold = 0;
      for (int notch = 0; notch < NOTCHES; notch++) begin
        config_model[band].notch_enable[notch] = 1'b0;
        config_model[band].pole_shift[notch]   = 5;
        config_model[band].step_shift[notch]   = 10;
      end
      model_main[band].dc_i = 0;
      model_main[band].dc_q = 0;
      model_main[band].hold = 0;
      for (int notch = 0; notch < NOTCHES; notch++) begin
        model_main[band].notch[notch].zero_re = 0;
        model_main[band].notch[notch].zero_im = 0;
        notch_clear(model_main[band].notch[notch]);
      end
      model_off[band]   = model_main[band];
      model_clean[band] = model_main[band];
    end
  endtask

  // Check the output and measure
  task automatic check_output(input delivered_t out);
    logic [31:0] restart;
    bit measuring;
    if (first_sample) begin
      reg_read(SP_RESTART_SAMPLE, restart);
      expect_number = restart;
      first_sample  = 1'b0;
    end else begin
      expect_number++;
    end
    check(sample_log.exists(expect_number), $sformatf("sample %0d was never driven", expect_number
          ));
    measuring = phase_count >= phase_length / 2;
    for (int band = 0; band < NUM_BANDS; band++) begin
      entry_t entry;
      int expected_i;
      int expected_q;
      int off_i;
      int off_q;
      int clean_i;
      int clean_q;
      int got_i;
      int got_q;

      // Run the three models
      entry = sample_log[expect_number][band];
      band_step(model_main[band], config_model[band], 1'b1, entry.x_i, entry.x_q, expected_i,
                expected_q);
      band_step(model_off[band], config_model[band], 1'b0, entry.x_i, entry.x_q, off_i, off_q);
      band_step(model_clean[band], config_model[band], 1'b0, entry.clean_i, entry.clean_q, clean_i,
                clean_q);

      // Compare with the model
      got_i = int'(out[band].i);
      got_q = int'(out[band].q);
      if (got_i != expected_i || got_q != expected_q) begin
        check(1'b0, $sformatf(
              "band %0d sample %0d: got %0d/%0d expected %0d/%0d",
              band,
              expect_number,
              got_i,
              got_q,
              expected_i,
              expected_q
              ));
      end else begin
        passed++;
      end

      // Correlate with tones and signal
      if (measuring) begin
        for (int j = 0; j < JAMMERS; j++) begin
          real c;
          real s;
          c = $cos(TWO_PI * entry.phase[j]);
          s = $sin(TWO_PI * entry.phase[j]);
          measure[band].tone_re[j] += got_i * c + got_q * s;
          measure[band].tone_im[j] += got_q * c - got_i * s;
          measure[band].tone_off_re[j] += off_i * c + off_q * s;
          measure[band].tone_off_im[j] += off_q * c - off_i * s;
        end
        measure[band].signal_re += got_i * entry.chip_i + got_q * entry.chip_q;
        measure[band].signal_im += got_q * entry.chip_i - got_i * entry.chip_q;
        measure[band].clean_re += clean_i * entry.chip_i + clean_q * entry.chip_q;
        measure[band].clean_im += clean_q * entry.chip_i - clean_i * entry.chip_q;
        measure[band].power += got_i * got_i + got_q * got_q;
        measure[band].power_off += off_i * off_i + off_q * off_q;
      end
    end
    phase_count++;
  endtask

  always begin
    @(posedge clk);
    while (out_queue.size() != 0 && !in_core_reset) begin
      check_output(out_queue.pop_front());
    end
  end

  // Run a checked phase
  task automatic run_phase(input int unsigned count);
    longint unsigned target;
    phase_count  = 0;
    phase_length = count;
    for (int band = 0; band < NUM_BANDS; band++) begin
      for (int j = 0; j < JAMMERS; j++) begin
        measure[band].tone_re[j] = 0.0;
        measure[band].tone_im[j] = 0.0;
        measure[band].tone_off_re[j] = 0.0;
        measure[band].tone_off_im[j] = 0.0;
      end
      measure[band].signal_re = 0.0;
      measure[band].signal_im = 0.0;
      measure[band].clean_re = 0.0;
      measure[band].clean_im = 0.0;
      measure[band].power = 0.0;
      measure[band].power_off = 0.0;
    end
    target = delivered + longint'(count);
    while (delivered < target) @(posedge clk);
    while (out_queue.size() != 0) @(posedge clk);
  endtask

  // Stop and drain
  task automatic pause_samples();
    sample_run = 1'b0;
    repeat (20 * CYCLES_PER_SAMPLE) @(posedge clk);
    while (out_queue.size() != 0) @(posedge clk);
  endtask

  task automatic write_config(input int unsigned band, input config_t cfg);
    reg_write(BAND_CTRL + 12'(band * 256), {20'd0, 4'(cfg.dc_shift), 7'd0, cfg.enable});
    reg_write(BAND_BLANK + 12'(band * 256), {16'd0, 8'(cfg.blank_hold), 4'd0, 4'(cfg.blank_thresh)
              });
    for (int notch = 0; notch < NOTCHES; notch++) begin
      reg_write(notch_offset(band, notch, BAND_NOTCH_CTRL), {
                12'd0,
                4'(cfg.step_shift[notch]),
                5'd0,
                3'(cfg.pole_shift[notch]),
                7'd0,
                cfg.notch_enable[notch]
                });
      if (!cfg.notch_enable[notch]) notch_clear(model_main[band].notch[notch]);
    end
    config_model[band] = cfg;
  endtask

  task automatic write_zero(input int unsigned band, input int unsigned notch,
                            input logic [31:0] value, input logic [3:0] wstrb);
    notch_t st;
    logic [31:0] merged;
    st = model_main[band].notch[notch];
    merged = {16'(st.zero_im), 16'(st.zero_re)};
    for (int index = 0; index < 4; index++) begin
      if (wstrb[index]) merged[8*index+:8] = value[8*index+:8];
    end
    reg_write(notch_offset(band, notch, BAND_NOTCH_ZERO), value, wstrb);
    model_main[band].notch[notch].zero_re = longint'($signed(merged[15:0]));
    model_main[band].notch[notch].zero_im = longint'($signed(merged[31:16]));
  endtask

  // Compare zeros and lock bits
  task automatic check_notches(input string name);
    logic [31:0] value;
    for (int band = 0; band < NUM_BANDS; band++) begin
      for (int notch = 0; notch < NOTCHES; notch++) begin
        notch_t st;
        st = model_main[band].notch[notch];
        reg_read(notch_offset(band, notch, BAND_NOTCH_ZERO), value);
        check(value == {16'(st.zero_im), 16'(st.zero_re)}, $sformatf(
              "%s: band %0d notch %0d zero %08h, model %04h_%04h",
              name,
              band,
              notch,
              value,
              16'(st.zero_im),
              16'(st.zero_re)
              ));
        reg_read(notch_offset(band, notch, BAND_NOTCH_CTRL), value);
        check(value[24] == st.lock, $sformatf(
              "%s: band %0d notch %0d lock %0d, model %0d", name, band, notch, value[24], st.lock));
      end
    end
  endtask

  function automatic real to_db(real ratio);
    return 10.0 * $log10((ratio > 1.0e-12) ? ratio : 1.0e-12);
  endfunction

  function automatic real zero_frequency(int unsigned band, int unsigned notch);
    notch_t st;
    st = model_main[band].notch[notch];
    return $atan2(real'(st.zero_im), real'(st.zero_re)) / TWO_PI;
  endfunction

  function automatic real zero_magnitude(int unsigned band, int unsigned notch);
    notch_t st;
    st = model_main[band].notch[notch];
    return $sqrt(real'(st.zero_re) ** 2 + real'(st.zero_im) ** 2) / 16384.0;
  endfunction

  function automatic real frequency_error(real estimate, real truth);
    real error;
    error = estimate - truth;
    return error - $floor(error + 0.5);
  endfunction

  // Check a band's measurements
  task automatic check_suppression(input string name, input int unsigned band,
                                   input int unsigned jammers);
    for (int j = 0; j < int'(jammers); j++) begin
      real on;
      real off;
      real suppression;
      on = measure[band].tone_re[j] ** 2 + measure[band].tone_im[j] ** 2;
      off = measure[band].tone_off_re[j] ** 2 + measure[band].tone_off_im[j] ** 2;
      suppression = to_db(off / ((on > 0.0) ? on : 1.0e-3));
      $display("  %s band %0d jammer %0d: tone power down %.1f dB, output power %.3f", name, band,
               j, suppression, 2.0 * measure[band].power / real'(phase_length));
      check(suppression >= MIN_SUPPRESSION_DB, $sformatf(
            "%s band %0d jammer %0d suppressed by %.1f dB only", name, band, j, suppression));
    end
  endtask

  task automatic check_signal(input string name, input int unsigned band);
    real with_notch;
    real clean;
    real loss;
    with_notch = measure[band].signal_re ** 2 + measure[band].signal_im ** 2;
    clean = measure[band].clean_re ** 2 + measure[band].clean_im ** 2;
    loss = to_db(clean / with_notch);
    $display("  %s band %0d: wideband signal loss %.2f dB against the jammer-free path", name,
             band, loss);
    check(loss <= MAX_SIGNAL_LOSS_DB, $sformatf(
          "%s band %0d loses %.2f dB of the wideband signal", name, band, loss));
  endtask

  task automatic check_frequency(input string name, input int unsigned band,
                                 input int unsigned notch, input real truth);
    real estimate;
    real error;
    estimate = zero_frequency(band, notch);
    error = frequency_error(estimate, truth);
    $display("  %s band %0d notch %0d: estimate %.4f, jammer %.4f cycles per sample", name, band,
             notch, estimate, truth);
    check((error < MAX_FREQUENCY_ERROR) && (error > -MAX_FREQUENCY_ERROR), $sformatf(
          "%s band %0d notch %0d estimate %.4f, jammer %.4f", name, band, notch, estimate, truth));
  endtask

  function automatic config_t notch_config(input int unsigned pole, input int unsigned step,
                                           input bit second);
    config_t cfg;
    cfg.enable = 1'b1;
    cfg.dc_shift = 10;
    cfg.blank_thresh = 0;
    cfg.blank_hold = 0;
    cfg.notch_enable = '{1'b1, second};
    cfg.pole_shift = '{pole, pole};
    cfg.step_shift = '{step, step};
    return cfg;
  endfunction

  function automatic jammer_t tone(input real amplitude, input real frequency,
                                   input real drift = 0.0);
    return '{amplitude: amplitude, frequency: frequency, drift: drift, phase: 0.0};
  endfunction

  // Check register reset values and access
  task automatic check_registers();
    logic [31:0] value;
    logic err;
    for (int band = 0; band < NUM_BANDS; band++) begin
      for (int notch = 0; notch < NOTCHES; notch++) begin
        reg_read(notch_offset(band, notch, BAND_NOTCH_CTRL), value);
        check(value == NOTCH_CTRL_RESET, $sformatf("notch control reset value %08h", value));
        reg_read(notch_offset(band, notch, BAND_NOTCH_ZERO), value);
        check(value == 32'h0, $sformatf("notch zero reset value %08h", value));
      end
    end
    bus(1'b0, 12'h050, '0, '0, value, err);
    check(err, "offset after the notch registers answers an error");
    bus(1'b0, 12'h03C, '0, '0, value, err);
    check(err, "offset before the notch registers answers an error");
  endtask

  initial begin
    $display("tb_notch: seeds %08h %08h %08h", SEED_BAND[0], SEED_BAND[1], SEED_BAND[2]);
    regs.req = 1'b0;
    regs.we = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    regs.wstrb = '0;
    for (int band = 0; band < NUM_BANDS; band++) begin
      scene[band] = '{
          jammer: '{tone(5.0, 0.05), tone(0.0, 0.0)},
          noise: 1.5,
          signal: 1.0,
          rng: SEED_BAND[band]
      };
    end
    model_reset();

    // Leave reset, sample domain first
    repeat (10) @(posedge clk_sample);
    rst_sample_n <= 1'b1;
    repeat (30) @(posedge clk);
    rst_n <= 1'b1;
    in_core_reset = 1'b0;
    check_registers();

    // Jammer with notches off
    run_phase(3000);
    pause_samples();
    check_notches("reset state");
    $display("reset state: %0d samples, %0d passed, %0d failed", delivered, passed, failed);

    // Fixed jammers, with and without noise
    write_config(0, notch_config(5, 10, 1'b1));
    write_config(1, notch_config(4, 10, 1'b1));
    write_config(2, notch_config(6, 9, 1'b1));
    scene[0].jammer[0] = tone(5.0, 0.05);
    scene[0].noise = 0.0;
    scene[0].signal = 0.0;
    scene[1].jammer[0] = tone(5.0, -0.17);
    scene[1].noise = 2.0;
    scene[2].jammer[0] = tone(4.0, 0.31);
    sample_run = 1'b1;
    run_phase(PHASE_SAMPLES);
    pause_samples();
    check_notches("fixed jammers");
    for (int band = 0; band < NUM_BANDS; band++) begin
      check_suppression("fixed", band, 1);
      check(model_main[band].notch[0].lock, $sformatf("fixed band %0d: notch 0 not locked", band));
    end
    check_signal("fixed", 1);
    check_signal("fixed", 2);
    check_frequency("fixed", 0, 0, 0.05);
    check_frequency("fixed", 1, 0, -0.17);
    check_frequency("fixed", 2, 0, 0.31);
    $display("fixed jammers: %0d samples, %0d passed, %0d failed", delivered, passed, failed);

    // Sweeping, hopping and paired jammers
    scene[0].jammer[0] = tone(5.0, 0.02, 4.0e-6);
    scene[0].noise = 1.0;
    scene[0].signal = 1.0;
    scene[1].jammer[0].frequency = 0.23;
    scene[2].jammer[0] = tone(4.0, 0.11);
    scene[2].jammer[1] = tone(3.0, -0.27);
    write_config(2, notch_config(5, 10, 1'b1));
    sample_run = 1'b1;
    run_phase(PHASE_SAMPLES);
    pause_samples();
    check_notches("moving jammers");
    check_suppression("sweep", 0, 1);
    check_suppression("hop", 1, 1);
    check_suppression("pair", 2, 2);
    for (int band = 0; band < NUM_BANDS; band++) check_signal("moving", band);
    check_frequency("sweep", 0, 0, scene[0].jammer[0].frequency);
    check_frequency("hop", 1, 0, 0.23);
    if ($atan2(
            real'(model_main[2].notch[0].zero_im), real'(model_main[2].notch[0].zero_re)
        ) > 0.0) begin
      check_frequency("pair", 2, 0, 0.11);
      check_frequency("pair", 2, 1, -0.27);
    end else begin
      check_frequency("pair", 2, 0, -0.27);
      check_frequency("pair", 2, 1, 0.11);
    end
    $display("moving jammers: %0d samples, %0d passed, %0d failed", delivered, passed, failed);

    // Wideband signal and noise alone
    for (int band = 0; band < NUM_BANDS; band++) begin
      scene[band].jammer = '{tone(0.0, 0.0), tone(0.0, 0.0)};
      scene[band].noise  = 1.5 + 0.5 * band;
      scene[band].signal = 1.0;
    end
    sample_run = 1'b1;
    run_phase(PHASE_SAMPLES);
    pause_samples();
    check_notches("no jammer");
    for (int band = 0; band < NUM_BANDS; band++) begin
      real change;
      change = to_db(measure[band].power / measure[band].power_off);
      $display("  no jammer band %0d: output power change %.3f dB, zero magnitudes %.3f %.3f",
               band, change, zero_magnitude(band, 0), zero_magnitude(band, 1));
      check((change <= MAX_POWER_CHANGE_DB) && (change >= -MAX_POWER_CHANGE_DB), $sformatf(
            "no jammer band %0d: output power changes by %.2f dB", band, change));
      check_signal("no jammer", band);
      check(!model_main[band].notch[0].lock && !model_main[band].notch[1].lock, $sformatf(
            "no jammer band %0d: a notch reports lock", band));
    end
    $display("no jammer: %0d samples, %0d passed, %0d failed", delivered, passed, failed);

    // Seeds, extremes and blanking
    begin
      config_t cfg;
      cfg = notch_config(0, 8, 1'b0);
      write_config(0, cfg);
      write_zero(0, 0, 32'h0000_4000, 4'b0011);
      write_zero(0, 1, 32'h1234_5678, 4'b1100);
      cfg = notch_config(7, 14, 1'b1);
      cfg.step_shift[1] = 13;
      write_config(1, cfg);
      write_zero(1, 0, {
                 16'(int'(16384.0 * $sin(TWO_PI * 0.13))), 16'(int'(16384.0 * $cos(TWO_PI * 0.13)))
                 }, 4'hF);
      cfg = notch_config(3, 11, 1'b1);
      cfg.blank_thresh = 8;
      cfg.blank_hold = 2;
      write_config(2, cfg);
      check_notches("after seeds");
    end
    scene[0].jammer[0] = tone(6.0, -0.08);
    scene[0].noise = 1.0;
    scene[1].jammer[0] = tone(5.0, 0.13);
    scene[1].noise = 1.5;
    scene[2].jammer[0] = tone(7.0, -0.41);
    scene[2].noise = 1.5;
    sample_run = 1'b1;
    run_phase(PHASE_SAMPLES / 2);
    pause_samples();
    check_notches("seeds");
    check_suppression("seeded", 1, 1);
    check_frequency("frozen", 1, 0, 0.13);
    $display("seeds and settings: %0d samples, %0d passed, %0d failed", delivered, passed, failed);

    // Toggle the notches, then reset
    begin
      config_t cfg;
      cfg = notch_config(5, 10, 1'b0);
      cfg.notch_enable[0] = 1'b0;
      write_config(1, cfg);
      write_config(1, notch_config(5, 10, 1'b1));
    end
    sample_run = 1'b1;
    run_phase(4000);
    pause_samples();
    check_notches("re-enabled");
    in_core_reset = 1'b1;
    rst_n <= 1'b0;
    sample_run = 1'b1;
    repeat (25) @(posedge clk);
    out_queue.delete();
    model_reset();
    first_sample = 1'b1;
    rst_n <= 1'b1;
    in_core_reset = 1'b0;
    check_registers();
    run_phase(3000);
    pause_samples();
    check_notches("core reset");
    $display("core reset: %0d samples, %0d passed, %0d failed", delivered, passed, failed);

    check(breaks == 0, $sformatf("%0d breaks in a stream without gaps", breaks));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_notch failed");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(20ms);
    $fatal(1, "tb_notch watchdog");
  end

endmodule
