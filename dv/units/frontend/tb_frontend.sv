// Front end testbench

module tb_frontend
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_BANDS = 3
);

  localparam int unsigned SEED_RF = 32'h0fe0_0001;
  localparam int unsigned SEED_TEST = 32'h0fe0_0002;
  localparam realtime CLK_HALF = 1.3575;
  // Run the sample clock 0.1% fast
  // The pop pattern then slides across the sample edges.
  localparam realtime SAMPLE_HALF = 12.205;
  localparam realtime FAST_HALF = 8.02 * CLK_HALF;
  localparam realtime OVERFLOW_HALF = 7.9 * CLK_HALF;
  localparam int unsigned RESTART_SAMPLE = 1;
  localparam logic [11:0] LAST_PAGE = 12'((NUM_BANDS - 1) * 256);

  // Register offsets
  localparam logic [11:0] BAND_CTRL = 12'h000;
  localparam logic [11:0] BAND_THRESH = 12'h004;
  localparam logic [11:0] BAND_DC_I = 12'h008;
  localparam logic [11:0] BAND_DC_Q = 12'h00C;
  localparam logic [11:0] BAND_BLANK = 12'h010;
  localparam logic [11:0] BAND_BLANKED = 12'h014;
  localparam logic [11:0] BAND_AGC_CTRL = 12'h018;
  localparam logic [11:0] BAND_AGC_POWER = 12'h01C;
  localparam logic [11:0] BAND_AGC_HIST0 = 12'h020;
  localparam logic [11:0] BAND_AGC_WINDOWS = 12'h030;
  localparam logic [11:0] SP_STATUS = 12'hF00;
  localparam logic [11:0] SP_OVERFLOWS = 12'hF04;
  localparam logic [11:0] SP_DISCONTINUITIES = 12'hF08;
  localparam logic [11:0] SP_SAMPLES = 12'hF0C;
  localparam logic [11:0] SP_CONFIG = 12'hF10;
  localparam logic [11:0] SP_RESTART_SAMPLE = 12'hF14;
  localparam logic [11:0] SP_RESTART_INDEX = 12'hF18;

  typedef struct {
    logic    discontinuity;
    sample_t [NUM_BANDS-1:0] sample;
    longint unsigned index;
  } output_t;

  typedef struct {
    bit          enable;
    int unsigned shift;
    int unsigned thresh[3];
    int unsigned blank_thresh;
    int unsigned blank_hold;
    int unsigned window_log2;
  } band_config_t;

  typedef struct {
    longint      dc_i;
    longint      dc_q;
    int unsigned hold;
    int unsigned blanked;
    int unsigned window_count;
    int unsigned power_acc;
    int unsigned hist_acc[4];
    int unsigned power;
    int unsigned hist[4];
    int unsigned windows;
  } band_state_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clk_sample = 1'b0;
  logic rst_sample_n = 1'b0;
  logic sample_run = 1'b1;
  realtime sample_half = SAMPLE_HALF;
  logic [NUM_BANDS-1:0][RF_W-1:0] rf_i = '0;
  logic [NUM_BANDS-1:0][RF_W-1:0] rf_q = '0;
  logic irq_disc;

  bbp_regbus_if regs ();
  bbp_fe_if #(.NUM_BANDS(NUM_BANDS)) fe ();

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned rng_rf = SEED_RF;
  int unsigned rng_test = SEED_TEST;

  // Stimulus log
  logic [2*NUM_BANDS*RF_W-1:0] rf_log[longint unsigned];
  int unsigned sample_epoch = 0;
  int unsigned sample_number = 0;
  bit rst_sample_seen = 1'b0;

  // Model state
  band_config_t config_model[NUM_BANDS];
  band_state_t state_model[NUM_BANDS];
  int unsigned expect_epoch = 0;
  int unsigned expect_number = 0;
  int unsigned core_reset_number = 0;
  int unsigned last_reset_cycles = 0;
  int unsigned restart_seen_min = '1;
  int unsigned restart_seen_max = 0;
  bit first_after_core_reset = 1'b1;
  longint unsigned delivered = 0;
  int unsigned flagged = 0;
  int unsigned irq_count = 0;
  int unsigned sample_resets = 0;
  int unsigned overflow_breaks = 0;
  int unsigned flagged_cleared = 0;
  int unsigned overflows_cleared = 0;
  int unsigned since_valid = 0;
  int unsigned strobe_gap_min = '1;
  bit phase_covered[CYCLES_PER_SAMPLE];
  output_t out_queue[$];
  bit bus_busy = 1'b0;
  bit in_core_reset = 1'b1;

  function automatic int unsigned next_random(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic longint unsigned log_key(int unsigned epoch, int unsigned number);
    return {32'(epoch), 32'(number)};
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
    #(sample_half * 1ns);
    if (sample_run || clk_sample) clk_sample = !clk_sample;
  end

  // Drive and log RF samples
  always @(posedge clk_sample) begin
    if (rst_sample_n) begin
      sample_number++;
      rf_log[log_key(sample_epoch, sample_number)] = {rf_i, rf_q};
    end
    if (!rst_sample_n && !rst_sample_seen) begin
      phase_covered[since_valid%CYCLES_PER_SAMPLE] = 1'b1;
    end
    rst_sample_seen <= !rst_sample_n;
    for (int band = 0; band < NUM_BANDS; band++) begin
      rf_i[band] <= RF_W'(next_random(rng_rf));
      rf_q[band] <= RF_W'(next_random(rng_rf) >> 7);
    end
  end

  // Collect delivered samples
  always @(posedge clk) begin
    since_valid <= fe.valid ? 0 : since_valid + 1;
    if (rst_n && fe.valid && !first_after_core_reset && since_valid + 1 < strobe_gap_min) begin
      strobe_gap_min = since_valid + 1;
    end
    if (rst_n && fe.valid) begin
      out_queue.push_back('{discontinuity: fe.discontinuity, sample : fe.sample, index: delivered
                          });
      delivered++;
    end
    if (rst_n && irq_disc) irq_count++;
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
    check(!regs.ack, $sformatf("ack longer than one cycle at offset %03h", offset));
    bus_busy = 1'b0;
  endtask

  task automatic reg_read(input logic [11:0] offset, output logic [31:0] rdata);
    logic err;
    bus(1'b0, offset, '0, '0, rdata, err);
    check(!err, $sformatf("read error at offset %03h", offset));
  endtask

  task automatic reg_write(input logic [11:0] offset, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic err;
    bus(1'b1, offset, wdata, 4'hF, rdata, err);
    check(!err, $sformatf("write error at offset %03h", offset));
  endtask

  task automatic expect_read(input logic [11:0] offset, input logic [31:0] expected,
                             input string name);
    logic [31:0] value;
    reg_read(offset, value);
    check(value == expected, $sformatf("%s reads %08h, expected %08h", name, value, expected));
  endtask

  // Behavioural front end
  function automatic int requantize(input longint y, input band_config_t cfg);
    longint magnitude;
    int level;
    magnitude = (y < 0) ? -y : y;
    level = 0;
    for (int index = 0; index < 3; index++) begin
      if (magnitude >= longint'(cfg.thresh[index])) level++;
    end
    return level;
  endfunction

  function automatic sample_t model_sample(input int x_i, input int x_q, ref band_state_t st,
                                           input band_config_t cfg);
    sample_t result;
    longint y_i;
    longint y_q;
    int level_i;
    int level_q;
    bit hit;
    bit blanked;
    int unsigned window;

    result = '0;
    if (!cfg.enable) return result;

    // Blank pulses
    hit = (cfg.blank_thresh != 0) && ((x_i < 0 ? -x_i : x_i) >= int'(cfg.blank_thresh) ||
                                      (x_q < 0 ? -x_q : x_q) >= int'(cfg.blank_thresh));
    blanked = hit || (st.hold != 0);
    if (hit) st.hold = cfg.blank_hold;
    else if (st.hold != 0) st.hold--;

    // Remove DC and requantize
    level_i = 0;
    level_q = 0;
    if (blanked) begin
      st.blanked++;
    end else begin
      y_i = 16 * x_i - ((st.dc_i + 2048) >>> 12);
      y_q = 16 * x_q - ((st.dc_q + 2048) >>> 12);
      if (cfg.shift == 0) begin
        st.dc_i = 0;
        st.dc_q = 0;
      end else begin
        st.dc_i = st.dc_i + ((longint'(x_i) * 65536 - st.dc_i) >>> cfg.shift);
        st.dc_q = st.dc_q + ((longint'(x_q) * 65536 - st.dc_q) >>> cfg.shift);
      end
      level_i  = requantize(y_i, cfg);
      level_q  = requantize(y_q, cfg);
      result.i = SAMPLE_W'((y_i < 0) ? -level_i : level_i);
      result.q = SAMPLE_W'((y_q < 0) ? -level_q : level_q);
    end

    // Gather statistics
    st.power_acc += x_i * x_i + x_q * x_q;
    st.hist_acc[level_i]++;
    st.hist_acc[level_q]++;
    st.window_count++;
    window = 1 << ((cfg.window_log2 > 20) ? 20 : cfg.window_log2);
    if (st.window_count >= window) begin
      st.power = st.power_acc;
      st.hist  = st.hist_acc;
      st.windows++;
      st.power_acc = 0;
      st.hist_acc = '{0, 0, 0, 0};
      st.window_count = 0;
    end
    return result;
  endfunction

  task automatic model_reset();
    for (int band = 0; band < NUM_BANDS; band++) begin
      config_model[band] = '{
          enable: 1'b1,
          shift: 10,
          thresh: '{8, 24, 40},
          blank_thresh: 0,
          blank_hold: 0,
          window_log2: 12
      };
      state_model[band] = '{
          dc_i: 0,
          dc_q: 0,
          hold: 0,
          blanked: 0,
          window_count: 0,
          power_acc: 0,
          hist_acc: '{0, 0, 0, 0},
          power: 0,
          hist: '{0, 0, 0, 0},
          windows: 0
      };
    end
  endtask

  // Compare delivered samples with the model
  task automatic check_output(input output_t out);
    logic [2*NUM_BANDS*RF_W-1:0] raw;
    logic [NUM_BANDS-1:0][RF_W-1:0] raw_i;
    logic [NUM_BANDS-1:0][RF_W-1:0] raw_q;
    logic [31:0] restart;
    bit mismatch;

    if (out.discontinuity) flagged++;
    if (first_after_core_reset) begin
      check(!out.discontinuity, "first sample after core reset flagged");
    end

    // Follow a break or reset
    if (out.discontinuity || first_after_core_reset) begin
      reg_read(SP_RESTART_SAMPLE, restart);
      if (out.discontinuity) begin
        expect_read(SP_RESTART_INDEX, 32'(out.index), "restart index");
      end
      if (first_after_core_reset) begin
        check(restart > core_reset_number, $sformatf(
              "first sample after core reset is number %0d, captured before %0d",
              restart,
              core_reset_number
              ));
        expect_epoch = sample_epoch;
      end else if (expect_epoch != sample_epoch) begin
        check(restart == RESTART_SAMPLE, $sformatf(
              "first sample after sample reset is number %0d", restart));
        $display("  restart sample %0d after a reset of %0d edges", restart, last_reset_cycles);
        if (restart < restart_seen_min) restart_seen_min = restart;
        if (restart > restart_seen_max) restart_seen_max = restart;
        expect_epoch = sample_epoch;
      end else begin
        check(restart > expect_number, $sformatf(
              "break at %0d does not skip samples after %0d", restart, expect_number));
        overflow_breaks++;
      end
      expect_number = restart;
      first_after_core_reset = 1'b0;
    end else begin
      expect_number++;
    end

    // Compare with the model
    check(rf_log.exists(log_key(expect_epoch, expect_number)), $sformatf(
          "sample %0d of epoch %0d was never driven", expect_number, expect_epoch));
    raw = rf_log[log_key(expect_epoch, expect_number)];
    {raw_i, raw_q} = raw;
    mismatch = 1'b0;
    for (int band = 0; band < NUM_BANDS; band++) begin
      sample_t expected;
      expected = model_sample(
          int'($signed(
              raw_i[band]
          )),
          int'($signed(
              raw_q[band]
          )),
          state_model[band],
          config_model[band]
      );
      if (expected != out.sample[band]) begin
        mismatch = 1'b1;
        if (failed < 40)
          $display(
              "  band %0d sample %0d raw %h/%h: got %h expected %h",
              band,
              expect_number,
              raw_i[band],
              raw_q[band],
              out.sample[band],
              expected
          );
      end
    end
    check(!mismatch, $sformatf("output %0d differs from the model", out.index));
  endtask

  always begin
    @(posedge clk);
    while (out_queue.size() != 0 && !in_core_reset) begin
      check_output(out_queue.pop_front());
    end
  end

  // Wait for delivered samples to be checked
  task automatic run_samples(input int unsigned count);
    longint unsigned target;
    target = delivered + longint'(count);
    while (delivered < target) @(posedge clk);
    while (out_queue.size() != 0) @(posedge clk);
  endtask

  // Stop, drain and reconfigure
  task automatic reconfigure(input int unsigned band, input band_config_t cfg);
    if (band >= NUM_BANDS) return;
    sample_run = 1'b0;
    repeat (20 * CYCLES_PER_SAMPLE) @(posedge clk);
    while (out_queue.size() != 0) @(posedge clk);
    reg_write(BAND_CTRL + 12'(band * 256), {20'd0, 4'(cfg.shift), 7'd0, cfg.enable});
    reg_write(BAND_THRESH + 12'(band * 256), {
              8'd0, 8'(cfg.thresh[2]), 8'(cfg.thresh[1]), 8'(cfg.thresh[0])});
    reg_write(BAND_BLANK + 12'(band * 256), {16'd0, 8'(cfg.blank_hold), 4'd0, 4'(cfg.blank_thresh)
              });
    reg_write(BAND_AGC_CTRL + 12'(band * 256), 32'(cfg.window_log2));
    config_model[band] = cfg;
    sample_run = 1'b1;
  endtask

  // Compare the DC estimates
  task automatic check_dc();
    sample_run = 1'b0;
    repeat (20 * CYCLES_PER_SAMPLE) @(posedge clk);
    while (out_queue.size() != 0) @(posedge clk);
    for (int band = 0; band < NUM_BANDS; band++) begin
      logic [11:0] page;
      page = 12'(band * 256);
      expect_read(BAND_DC_I + page, 32'(state_model[band].dc_i), "DC estimate I");
      expect_read(BAND_DC_Q + page, 32'(state_model[band].dc_q), "DC estimate Q");
      expect_read(BAND_BLANKED + page, state_model[band].blanked, "blanked count");
      expect_read(BAND_AGC_POWER + page, state_model[band].power, "AGC power");
      for (int level = 0; level < 4; level++) begin
        expect_read(BAND_AGC_HIST0 + page + 12'(4 * level), state_model[band].hist[level],
                    $sformatf("AGC histogram %0d", level));
      end
      expect_read(BAND_AGC_WINDOWS + page, state_model[band].windows, "AGC windows");
    end
    sample_run = 1'b1;
  endtask

  // Reset the sample domain
  task automatic sample_reset(input int unsigned cycles);
    @(posedge clk_sample);
    rst_sample_n <= 1'b0;
    last_reset_cycles = cycles;
    repeat (cycles) @(posedge clk_sample);
    sample_epoch++;
    sample_number = 0;
    sample_resets++;
    rst_sample_n <= 1'b1;
  endtask

  // Reset the core in traffic
  task automatic core_reset(input int unsigned cycles);
    logic [31:0] value;
    while (bus_busy) @(posedge clk);
    in_core_reset = 1'b1;
    core_reset_number = sample_number;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    out_queue.delete();
    model_reset();
    first_after_core_reset = 1'b1;
    delivered = 0;
    flagged = 0;
    irq_count = 0;
    sample_resets = 0;
    overflow_breaks = 0;
    flagged_cleared = 0;
    overflows_cleared = 0;
    rst_n <= 1'b1;
    in_core_reset = 1'b0;
    reg_read(SP_CONFIG, value);
    check(value == NUM_BANDS, "first access after core reset");
  endtask

  // Compare status and counters
  task automatic check_counters(input string name);
    logic [31:0] value;
    sample_run = 1'b0;
    repeat (20 * CYCLES_PER_SAMPLE) @(posedge clk);
    while (out_queue.size() != 0) @(posedge clk);
    expect_read(SP_SAMPLES, 32'(delivered), {name, ": sample count"});
    expect_read(SP_DISCONTINUITIES, flagged, {name, ": discontinuity count"});
    expect_read(SP_OVERFLOWS, overflow_breaks, {name, ": overflow count"});
    check(irq_count == flagged, $sformatf(
          "%s: %0d interrupts for %0d breaks", name, irq_count, flagged));
    check(flagged == sample_resets + overflow_breaks, $sformatf(
          "%s: %0d flags for %0d resets and %0d overflows",
          name,
          flagged,
          sample_resets,
          overflow_breaks
          ));
    reg_read(SP_STATUS, value);
    check(value[1] == (flagged != flagged_cleared), {name, ": discontinuity status"});
    check(value[0] == (overflow_breaks != overflows_cleared), {name, ": overflow status"});
    reg_write(SP_STATUS, 32'h3);
    flagged_cleared   = flagged;
    overflows_cleared = overflow_breaks;
    expect_read(SP_STATUS, 32'h0, {name, ": status after clear"});
    sample_run = 1'b1;
    $display("%s: %0d samples, %0d breaks (%0d resets, %0d overflows), %0d passed, %0d failed",
             name, delivered, flagged, sample_resets, overflow_breaks, passed, failed);
  endtask

  // Check register access
  task automatic check_registers();
    logic [31:0] value;
    logic err;
    sample_run = 1'b0;
    repeat (20 * CYCLES_PER_SAMPLE) @(posedge clk);
    while (out_queue.size() != 0) @(posedge clk);
    for (int band = 0; band < NUM_BANDS; band++) begin
      expect_read(BAND_CTRL + 12'(band * 256), 32'h0000_0A01, "BAND_CTRL reset value");
      expect_read(BAND_THRESH + 12'(band * 256), 32'h0028_1808, "BAND_THRESH reset value");
      expect_read(BAND_BLANK + 12'(band * 256), 32'h0000_0000, "BAND_BLANK reset value");
      expect_read(BAND_AGC_CTRL + 12'(band * 256), 32'h0000_000C, "BAND_AGC_CTRL reset value");
    end
    expect_read(SP_CONFIG, NUM_BANDS, "SP_CONFIG");
    bus(1'b0, 12'(NUM_BANDS * 256), '0, '0, value, err);
    check(err, "band page beyond the build answers an error");
    bus(1'b0, 12'h034, '0, '0, value, err);
    check(err, "unused band offset answers an error");
    bus(1'b1, 12'hE00, 32'h1, 4'hF, value, err);
    check(err, "unused page answers an error");
    bus(1'b1, SP_SAMPLES, 32'h1234, 4'hF, value, err);
    check(!err, "write to a read-only register is accepted");
    bus(1'b1, BAND_THRESH + LAST_PAGE, 32'hFFFF_FFFF, 4'h2, value, err);
    expect_read(BAND_THRESH + LAST_PAGE, 32'h0028_FF08, "byte-strobed threshold write");
    reg_write(BAND_THRESH + LAST_PAGE, 32'h0028_1808);
    sample_run = 1'b1;
    $display("registers: %0d passed, %0d failed", passed, failed);
  endtask

  initial begin
    $display("tb_frontend: seeds %08h %08h", SEED_RF, SEED_TEST);
    regs.req = 1'b0;
    regs.we = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    regs.wstrb = '0;
    model_reset();

    // Leave reset, sample domain first
    repeat (10) @(posedge clk_sample);
    rst_sample_n <= 1'b1;
    repeat (30) @(posedge clk);
    rst_n <= 1'b1;
    in_core_reset = 1'b0;

    check_registers();

    // Default configuration
    run_samples(3000);
    check_dc();
    $display("default configuration: %0d samples, %0d passed, %0d failed", delivered, passed,
             failed);

    // Other settings and a disabled band
    reconfigure(0,
                '{
                    enable: 1'b1,
                    shift: 0,
                    thresh: '{8, 24, 40},
                    blank_thresh: 0,
                    blank_hold: 0,
                    window_log2: 8
                });
    reconfigure(1,
                '{
                    enable: 1'b1,
                    shift: 3,
                    thresh: '{4, 12, 20},
                    blank_thresh: 0,
                    blank_hold: 0,
                    window_log2: 0
                });
    reconfigure(2,
                '{
                    enable: 1'b0,
                    shift: 6,
                    thresh: '{16, 32, 64},
                    blank_thresh: 0,
                    blank_hold: 0,
                    window_log2: 25
                });
    run_samples(2000);
    reconfigure(2,
                '{
                    enable: 1'b1,
                    shift: 15,
                    thresh: '{1, 2, 255},
                    blank_thresh: 0,
                    blank_hold: 0,
                    window_log2: 5
                });
    run_samples(2000);
    check_dc();
    $display("reconfigured: %0d samples, %0d passed, %0d failed", delivered, passed, failed);

    // Pulse blanking with and without hold
    reconfigure(0,
                '{
                    enable: 1'b1,
                    shift: 8,
                    thresh: '{8, 24, 40},
                    blank_thresh: 7,
                    blank_hold: 3,
                    window_log2: 6
                });
    reconfigure(1,
                '{
                    enable: 1'b1,
                    shift: 10,
                    thresh: '{8, 24, 40},
                    blank_thresh: 8,
                    blank_hold: 0,
                    window_log2: 7
                });
    reconfigure(2,
                '{
                    enable: 1'b1,
                    shift: 10,
                    thresh: '{8, 24, 40},
                    blank_thresh: 1,
                    blank_hold: 200,
                    window_log2: 4
                });
    run_samples(3000);
    check_dc();
    $display("blanking: %0d samples, %0d blanked on band 0, %0d passed, %0d failed", delivered,
             state_model[0].blanked, passed, failed);

    // Reset at every pop phase
    // Pops follow the writes closely, so the sample period steps from 9 to 17 cycles to move the
    // reset across the cycles between two deliveries.
    for (int round = 0; round < 3; round++) begin
      for (int period = 9; period < 18; period++) begin
        sample_half = (real'(period) + 0.31 * real'(round)) * CLK_HALF;
        run_samples(20);
        sample_reset(1 + next_random(rng_test) % 24);
        run_samples(150 + next_random(rng_test) % 300);
      end
    end
    sample_half = SAMPLE_HALF;
    for (int phase = 0; phase < int'(CYCLES_PER_SAMPLE); phase++) begin
      check(phase_covered[phase], $sformatf("no sample reset at pop phase %0d", phase));
    end
    check_counters("sample resets");
    $display("first sample after a sample reset: numbers %0d to %0d", restart_seen_min,
             restart_seen_max);

    // Run inside the rate limit
    sample_half = FAST_HALF;
    $display("fast clock: %0.2f cycles per sample", FAST_HALF / CLK_HALF);
    run_samples(16000);
    check_counters("fast clock");
    check(overflow_breaks == 0, "overflow inside the rate limit");

    // Run beyond the limit for overflows
    sample_half = OVERFLOW_HALF;
    $display("overflow run: %0.2f cycles per sample", OVERFLOW_HALF / CLK_HALF);
    run_samples(16000);
    check_counters("overflow run");
    check(overflow_breaks != 0, "no overflow beyond the rate limit");
    $display("closest strobes %0d cycles apart", strobe_gap_min);
    check(strobe_gap_min == MIN_CYCLES_PER_SAMPLE, $sformatf(
          "closest strobes %0d cycles apart", strobe_gap_min));
    sample_half = SAMPLE_HALF;

    // Core resets in mid-traffic
    for (int round = 0; round < 4; round++) begin
      core_reset(1 + next_random(rng_test) % 40);
      run_samples(500);
      check_registers();
    end
    check_dc();
    check_counters("core resets");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_frontend failed");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(20ms);
    $fatal(1, "tb_frontend watchdog");
  end

endmodule
