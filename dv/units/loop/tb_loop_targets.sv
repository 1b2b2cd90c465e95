// Loop-level carrier and code targets

module tb_loop_targets #(
    parameter int  SETTLE_EPOCHS   = 1000,
    parameter int  MEASURE_EPOCHS  = 20000,
    parameter real SIGMA_TOLERANCE = 0.10,
    parameter int  MP_EPOCHS       = 4000,
    parameter int  MP_AVERAGE      = 500,
    parameter int  MP_STRIDE       = 1
);
  import bbp_pkg::*;

  `include "bbp_model_dpi.svh"

  localparam int NUM_SLICES = 4;
  localparam int CHANNEL = 13;
  localparam int SLICE = CHANNEL / CH_PER_SLICE;
  localparam int ROUND = CHANNEL % CH_PER_SLICE;
  localparam int PROFILE = 0;

  // Named seeds
  localparam longint SEED_MODEL = 1301;
  localparam longint SEED_PHASE_45 = 4545;
  localparam longint SEED_SLIP_27 = 2727;

  // Signal and front end
  localparam real FS = 40.92e6;
  localparam real F_RF = 1575.42e6;
  localparam real LIGHT = 299792458.0;
  localparam real CHIP_M = LIGHT / 1.023e6;
  localparam real TWO48 = 281474976710656.0;
  localparam longint FCW_IF = 64'sd28147497671066;  // 4.092 MHz
  localparam int K_BAND = BAND_K_L1E1;
  localparam int CODE_DIV = 1540;
  // Use a 1 ms code
  // Every integration is then exactly one epoch.
  localparam int CODE_LEN = 1023;
  localparam int TAP_PROMPT = 20;
  // Scale to the slice's magnitude
  // The wipe-off table amplitude is 31.
  localparam real NOISE_RMS = 2.0;
  localparam real SUM_SCALE = 31.0;
  localparam real CUTOFF_HZ = 12.0e6;
  localparam real SPACING = 0.05;
  localparam real MP_AMP = 0.5;

  // Loop profile at 1 ms
  // B_PLL is 10 Hz. The DLL coefficient for B_DLL follows from the discriminator slope at start-up.
  localparam int C_PLL_P = 21053;
  localparam int S_PLL_P = 13;
  localparam int C_PLL_I = 16891;
  localparam int S_PLL_I = 7;
  localparam real B_DLL = 1.0;
  localparam int DLL_FIRST = 200;
  localparam int DLL_LAST = 500;
  localparam int AVG_SHIFT = 6;
  localparam int CN0_OFFSET = 7680;
  localparam int CN0_THRESHOLD = 25 * 256;
  localparam int PLI_THRESHOLD = 4096;
  localparam int SLIP_THRESHOLD = 16384;
  localparam real B_PLL = 10.0;

  // Matched CBOC weights
  // V BOC(1,1) - W BOC(6,1) with V^2 + W^2 = 2^30.
  localparam int CBOC_V = 31243;
  localparam int CBOC_W = -9880;
  localparam real CBOC_NOISE_GAIN = 0.99999889;

  // Dynamics
  localparam real DOPPLER_HZ = 1500.0;
  localparam real DOPPLER_RATE = 0.5;
  localparam real START_ERROR_HZ = 5.0;
  localparam real START_PHASE = 0.3;
  localparam real START_CODE_ERROR = 0.02;

  // Slip run C/N0
  // It is the C/N0 of the whole E1 signal, so the correlated prompt sees less.
  localparam real CN0_SLIP = 27.0;

  // Multipath delays in chips
  localparam int MP_DELAYS = 12;
  localparam real MP_DELAY_LIST[MP_DELAYS] = '{
      0.04,
      0.12,
      0.20,
      0.28,
      0.36,
      0.44,
      0.52,
      0.60,
      0.68,
      0.76,
      0.84,
      0.92
  };
  localparam real MP_BOUND_M = 0.02;

  // Exact NCO units
  // One chip or cycle is 2^48, and the code NCO counts in 1/D of that.
  localparam logic signed [127:0] UNIT48 = 128'sd1 <<< 48;
  localparam logic signed [127:0] NOMINAL_STEP = UNIT48 / 4 * K_BAND;
  localparam logic signed [127:0] EPOCH_SPAN = UNIT48 * CODE_LEN * CODE_DIV;
  localparam int SIGNAL_CBOC = 3;

  logic clk;
  logic rst_n;
  logic irq_cmd_done;
  logic irq_loop_late;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end
  always #1 clk = ~clk;

  bbp_regbus_if rb_loop ();
  bbp_regbus_if rb_lock ();
  bbp_dump_if #(.NUM_SLICES(NUM_SLICES)) dumps ();
  bbp_shadow_if shadow ();
  bbp_round_if #(.NUM_SLICES(NUM_SLICES)) rounds ();
  bbp_lock_if lock ();
  bbp_lockq_if query ();
  bbp_record_if #(.NUM_PROD(3)) records ();

  bbp_loop #(
      .NUM_SLICES(NUM_SLICES),
      .PROD_INDEX(0),
      .NUM_PROD  (3)
  ) loop_unit (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs         (rb_loop),
      .dump         (dumps),
      .shadow       (shadow),
      .round        (rounds),
      .lock         (lock),
      .records      (records),
      .irq_cmd_done (irq_cmd_done),
      .irq_loop_late(irq_loop_late)
  );

  bbp_lock #(
      .NUM_SLICES(NUM_SLICES)
  ) lock_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .regs (rb_lock),
      .lock (lock),
      .query(query)
  );

  // Tie off the unused sides
  assign records.ready = '1;
  assign query.req = 1'b0;
  assign query.channel = '0;
  assign query.time_index = '0;
  assign rounds.cfg = '0;
  assign rounds.profile = '0;
  assign rounds.shadow = '0;

  // Loop event counts
  int late_pulses;
  int done_pulses;
  int dump_count;
  int shadow_count;
  shadow_t shadow_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      late_pulses  <= 0;
      done_pulses  <= 0;
      dump_count   <= 0;
      shadow_count <= 0;
    end else begin
      if (irq_loop_late) late_pulses <= late_pulses + 1;
      if (irq_cmd_done) done_pulses <= done_pulses + 1;
      if (dumps.valid[SLICE] && dumps.ready[SLICE]) dump_count <= dump_count + 1;
      if (shadow.valid && shadow.ready && shadow.channel == CHAN_W'(CHANNEL)) begin
        shadow_last  <= shadow.entry;
        shadow_count <= shadow_count + 1;
      end
    end
  end

  chandle model;
  int passed = 0;
  int failed = 0;

  // Emulated scheduler and slice state
  int unsigned block_now = 0;
  bit channel_active = 1'b0;
  int unsigned start_block = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
      $display("PASS %s", what);
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  task automatic harness_error(input string what);
    $display("ERROR %s", what);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "loop targets: run aborted");
  endtask

  // Register bus
  function automatic bit is_lock_address(input logic [REG_ADDR_W-1:0] addr);
    return addr >= REG_CHAN_BASE && addr[8:0] >= 9'(REG_CHAN_STATUS_OFFSET);
  endfunction

  task automatic reg_access(input bit we, input logic [REG_ADDR_W-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata, output logic err);
    bit to_lock = is_lock_address(addr);
    int waited = 0;

    @(negedge clk);
    if (to_lock) begin
      rb_lock.req = 1'b1;
      rb_lock.we = we;
      rb_lock.addr = addr;
      rb_lock.wdata = wdata;
      rb_lock.wstrb = 4'hF;
    end else begin
      rb_loop.req = 1'b1;
      rb_loop.we = we;
      rb_loop.addr = addr;
      rb_loop.wdata = wdata;
      rb_loop.wstrb = 4'hF;
    end
    @(negedge clk);
    rb_lock.req = 1'b0;
    rb_loop.req = 1'b0;

    // Wait for the one-cycle ack
    forever begin
      if (to_lock ? rb_lock.ack : rb_loop.ack) break;
      if (++waited > int'(REGBUS_TIMEOUT)) harness_error($sformatf("no ack at 0x%05h", addr));
      @(negedge clk);
    end
    rdata = to_lock ? rb_lock.rdata : rb_loop.rdata;
    err   = to_lock ? rb_lock.err : rb_loop.err;
  endtask

  task automatic reg_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data);
    logic [31:0] unused_rdata;
    logic err;
    reg_access(1'b1, addr, data, unused_rdata, err);
    if (err) harness_error($sformatf("SLVERR on write to 0x%05h", addr));
  endtask

  task automatic reg_read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data);
    logic err;
    reg_access(1'b0, addr, '0, data, err);
    if (err) harness_error($sformatf("SLVERR on read of 0x%05h", addr));
  endtask

  function automatic logic [REG_ADDR_W-1:0] channel_reg(input int offset);
    return REG_ADDR_W'(int'(REG_CHAN_BASE) + CHANNEL * int'(REG_CHAN_PAGE_BYTES) + offset);
  endfunction

  function automatic logic [REG_ADDR_W-1:0] loop_reg(input int offset);
    return REG_ADDR_W'(int'(REG_LOOP_BASE) + offset);
  endfunction

  // Compressed rounds of one block
  task automatic run_block(input logic dump_due, input dump_t entry);
    for (int r = 0; r < int'(ROUNDS); r++) begin
      // Drop shadow ready for snapshots
      @(negedge clk);
      shadow.ready = 1'b0;
      repeat (6) @(negedge clk);

      // Restore, ready and run
      rounds.round  = ROUND_W'(r);
      rounds.block  = block_now;
      rounds.active = '0;
      rounds.start  = '0;
      rounds.stop   = '0;
      rounds.coast  = '0;
      if (r == ROUND && channel_active && block_now >= start_block) begin
        rounds.active[SLICE] = 1'b1;
        rounds.start[SLICE]  = (block_now == start_block);
      end
      rounds.restore = 1'b1;
      shadow.ready   = 1'b1;
      @(negedge clk);
      rounds.ready = '1;
      @(negedge clk);
      rounds.restore = 1'b0;
      rounds.ready = '0;
      rounds.run = 1'b1;
      @(negedge clk);
      rounds.run   = 1'b0;
      rounds.saved = '1;
      @(negedge clk);
      rounds.saved = '0;

      // Deliver the round's dump
      if (r == ROUND && dump_due) deliver_dump(entry);
    end
    block_now++;
  endtask

  task automatic deliver_dump(input dump_t entry);
    int dumps_before = dump_count;
    int shadows_before = shadow_count;
    int waited = 0;

    dumps.dump[SLICE]  = entry;
    dumps.valid[SLICE] = 1'b1;
    while (dump_count == dumps_before) begin
      @(negedge clk);
      if (++waited > 1000) harness_error("dump not taken");
    end
    dumps.valid[SLICE] = 1'b0;

    // Hold the next restore
    // These rounds are far shorter than real ones, so the update must be written first.
    waited = 0;
    while (shadow_count == shadows_before) begin
      @(negedge clk);
      if (++waited > 5000)
        harness_error($sformatf("no shadow entry after dump at %0d", entry.boundary_time));
    end
  endtask

  task automatic run_idle_blocks(input int count);
    dump_t none = '0;
    repeat (count) run_block(1'b0, none);
  endtask

  // Closed-loop truth and slice emulation
  typedef struct {
    real cn0_total;
    real mp_delay;
    real mp_phase;
    real code_error0;
    bit noise;
    longint seed;
  } scenario_t;

  // Boundary errors
  real phase_error[$];
  real code_error [$];

  function automatic real wide_to_real(input logic signed [127:0] value);
    logic [127:0] magnitude = value[127] ? -value : value;
    real r = 0.0;
    for (int w = 3; w >= 0; w--) r = r * 4294967296.0 + real'(magnitude[32*w+:32]);
    return value[127] ? -r : r;
  endfunction

  function automatic real true_doppler_phase(input real t);
    return DOPPLER_HZ * t + 0.5 * DOPPLER_RATE * t * t;
  endfunction

  function automatic real true_doppler(input real t);
    return DOPPLER_HZ + DOPPLER_RATE * t;
  endfunction

  task automatic start_channel(input real start_fcw_hz, output shadow_t start_entry);
    int count_before;
    int done_before = done_pulses;
    int waited = 0;
    logic [31:0] status;
    logic signed [FCW_W-1:0] fcw = FCW_W'(FCW_IF + longint'(start_fcw_hz / FS * TWO48));

    start_block = block_now + 3;
    reg_write(channel_reg('h100), start_block);
    reg_write(channel_reg('h104), 32'h0);
    reg_write(channel_reg('h108), 32'h0);
    reg_write(channel_reg('h10C), 32'h0);
    reg_write(channel_reg('h110), fcw[31:0]);
    reg_write(channel_reg('h114), {16'h0, fcw[47:32]});
    reg_write(channel_reg('h118), {5'h0, 3'(PROFILE), 6'h0, BAND_L1E1, 4'h0, 12'(CODE_DIV)});
    count_before = shadow_count;
    reg_write(channel_reg('h140), 32'd1);

    // Wait for the start
    while (shadow_count == count_before) begin
      @(negedge clk);
      if (++waited > 5000) harness_error("no start entry");
    end
    reg_read(channel_reg('h144), status);
    if (status[9:8] != 2'd1 || done_pulses != done_before + 1)
      harness_error($sformatf("start not done, CMD_STATUS 0x%08h", status));
    start_entry = shadow_last;
    if (start_entry.kind != SH_START || start_entry.seq != 0 || start_entry.carr_fcw != fcw)
      harness_error("start entry does not match the start arguments");
    channel_active = 1'b1;
  endtask

  // Run one closed-loop scenario
  task automatic track(input scenario_t sc, input int epochs, input string label);
    shadow_t applied, presented;
    logic signed [127:0] phase_acc;  // NCO phase, 2^-48 cycle
    logic signed [127:0] code_acc;  // prompt code phase, 2^-48 / D chip
    logic signed [127:0] advance, span, threshold;
    longint unsigned sample_start, boundary, next_boundary;
    int samples;
    logic [GEN_W-1:0] gen;
    dump_t entry;
    real t_mid, t_end, replica_mid, nco_mid, phase_mid, code_mid, freq_residual;
    longint fcw_applied, fcw_presented;

    phase_error.delete();
    code_error.delete();
    void'(bbp_model_analytic_set(model, "seed", real'(sc.seed)));
    void'(bbp_model_analytic_set(model, "noise", sc.noise ? 1.0 : 0.0));
    void'(bbp_model_analytic_set(model, "cn0_dbhz", sc.cn0_total));
    void'(bbp_model_analytic_set(model, "mp_amp", sc.mp_delay > 0.0 ? MP_AMP : 0.0));
    void'(bbp_model_analytic_set(model, "mp_delay_chips", sc.mp_delay));
    void'(bbp_model_analytic_set(model, "mp_phase_cycles", sc.mp_phase));

    start_channel(DOPPLER_HZ + START_ERROR_HZ, applied);
    presented = applied;
    gen = applied.gen;
    run_idle_blocks(int'(start_block - block_now));

    // Set up the channel
    sample_start = longint'(start_block) * BLOCK_SAMPLES;
    boundary = sample_start;
    phase_acc = '0;
    code_acc = '0;
    threshold = '0;

    for (int k = 0; k < epochs; k++) begin
      // Find the next prompt epoch
      advance = $signed({80'h0, applied.code_rate_int}) * CODE_DIV + 128'(applied.code_rate_rem);
      threshold = threshold + EPOCH_SPAN;
      span = threshold - code_acc;
      samples = int'((span + advance - 1) / advance);
      next_boundary = boundary + longint'(samples);
      fcw_applied = longint'(applied.carr_fcw);
      fcw_presented = longint'(presented.carr_fcw);

      // Mean errors over the integration
      t_mid = (real'(boundary - sample_start) + 0.5 * real'(samples - 1)) / FS;
      nco_mid =
          wide_to_real(phase_acc - $signed(128'(FCW_IF)) * $signed(128'(boundary - sample_start))) /
          TWO48 + real'(fcw_applied - FCW_IF) * 0.5 * real'(samples - 1) / TWO48 +
          real'(fcw_presented - fcw_applied) * real'(TAP_PROMPT * (TAP_PROMPT - 1)) /
          (2.0 * real'(samples)) / TWO48;
      phase_mid = START_PHASE + true_doppler_phase(t_mid) - nco_mid;
      freq_residual = true_doppler(t_mid) - real'(fcw_applied - FCW_IF) / TWO48 * FS;
      replica_mid = wide_to_real(code_acc - NOMINAL_STEP * $signed(128'(boundary - sample_start))) /
          (TWO48 * CODE_DIV) +
          wide_to_real(advance - NOMINAL_STEP) * 0.5 * real'(samples - 1) / (TWO48 * CODE_DIV);
      code_mid = sc.code_error0 + true_doppler_phase(t_mid) / real'(CODE_DIV) - replica_mid;

      // Analytic correlator sums
      void'(bbp_model_analytic_set(model, "samples", real'(samples)));
      void'(bbp_model_analytic_set(model, "phase_cycles", phase_mid));
      void'(bbp_model_analytic_set(model, "freq_hz", freq_residual));
      void'(bbp_model_analytic_set(model, "code_chips", code_mid));
      void'(bbp_model_analytic_run(model));

      // Advance the NCOs
      // The new carrier word applies for the last prompt-tap samples.
      phase_acc = phase_acc + $signed(128'(fcw_applied)) * $signed(128'(samples - TAP_PROMPT)) +
          $signed(128'(fcw_presented)) * TAP_PROMPT;
      code_acc = code_acc + advance * samples;
      boundary = next_boundary;
      if (presented.seq != applied.seq) applied = presented;

      // Record the boundary errors
      t_end = real'(boundary - sample_start) / FS;
      phase_error.push_back(
          START_PHASE + true_doppler_phase(t_end) - wide_to_real(
          phase_acc - $signed(128'(FCW_IF)) * $signed(128'(boundary - sample_start))) / TWO48);
      code_error.push_back(
          sc.code_error0 + true_doppler_phase(t_end) / real'(CODE_DIV) - wide_to_real(
          code_acc - NOMINAL_STEP * $signed(128'(boundary - sample_start))) / (TWO48 * CODE_DIV));

      // Build the dump
      entry = '0;
      entry.channel = CHAN_W'(CHANNEL);
      entry.gen = gen;
      entry.seq = applied.seq;
      entry.boundary_time = boundary;
      entry.epoch = EPOCH_W'(k + 1);
      entry.flags.start = (k == 0);
      for (int c = 0; c < int'(NUM_CORR); c++) begin
        entry.sums[c].i = bbp_model_analytic_sum(model, c, 0);
        entry.sums[c].q = bbp_model_analytic_sum(model, c, 1);
      end

      // Run to the boundary
      while (longint'(block_now) < longint'(boundary / 64'(BLOCK_SAMPLES))) run_idle_blocks(1);
      run_block(1'b1, entry);
      if (shadow_last.kind != SH_UPDATE || shadow_last.gen != gen
          || shadow_last.seq != SEQ_W'(k + 1))
        harness_error($sformatf("%s: unexpected shadow entry after epoch %0d", label, k + 1));
      presented = shadow_last;

      if ((k + 1) % 2000 == 0)
        $display(
            "%s: epoch %0d, phase error %.4f cycle, code error %.6f chip",
            label,
            k + 1,
            phase_error[$],
            code_error[$]
        );
    end
    channel_active = 1'b0;
  endtask

  function automatic real abs_real(input real x);
    return x < 0.0 ? -x : x;
  endfunction

  // Error statistics
  function automatic real mean_of(input real values[$], input int first, input int count);
    real sum = 0.0;
    for (int i = first; i < first + count; i++) sum += values[i];
    return sum / count;
  endfunction

  function automatic real std_of(input real values[$], input int first, input int count);
    real mean = mean_of(values, first, count);
    real sum = 0.0;
    for (int i = first; i < first + count; i++) sum += (values[i] - mean) ** 2;
    return $sqrt(sum / (count - 1));
  endfunction

  // Count slips
  // A slip is taken when the error strays more than half a cycle from its lock point, the atan2
  // discriminator's reach.
  task automatic count_slips(input int first, input int count, output int slips,
                             output real excursion);
    real reference = mean_of(phase_error, first - 100, 100);
    real lock_point = $floor(reference + 0.5);
    slips = 0;
    excursion = 0.0;
    for (int i = first; i < first + count; i++) begin
      if (abs_real(phase_error[i] - reference) > excursion)
        excursion = abs_real(phase_error[i] - reference);
      if (abs_real(phase_error[i] - lock_point) > 0.5) begin
        slips++;
        lock_point = $floor(phase_error[i] + 0.5);
      end
    end
  endtask

  // Read the lock state
  task automatic report_lock(input string label);
    logic [31:0] cn0, lock_bits, counts;
    reg_read(channel_reg('h180), cn0);
    reg_read(channel_reg('h184), lock_bits);
    reg_read(channel_reg('h18C), counts);
    $display("%s: lock engine reads CN0 0x%08h (%.2f dB-Hz), LOCK 0x%08h, COUNTS 0x%08h", label,
             cn0, real'(cn0[15:0]) / 256.0, lock_bits, counts);
  endtask

  // Total C/N0 for a prompt C/N0
  // The phase noise formula sqrt(B / (C/N0)) / 2 pi is compared at the C/N0 of the prompt the PLL
  // correlates, which leaves out the data share and the prompt's CBOC and band-limit losses. The
  // CBOC-matched prompt's noise has the gain CBOC_NOISE_GAIN.
  function automatic real total_for_prompt(input real prompt_dbhz, input bit use_cboc);
    real prompt, cn0_prompt;
    void'(bbp_model_analytic_set(model, "cn0_dbhz", 45.0));
    void'(bbp_model_analytic_set(model, "samples", 40920.0));
    void'(bbp_model_analytic_set(model, "phase_cycles", 0.0));
    void'(bbp_model_analytic_set(model, "freq_hz", 0.0));
    void'(bbp_model_analytic_set(model, "code_chips", 0.0));
    void'(bbp_model_analytic_set(model, "mp_amp", 0.0));
    void'(bbp_model_analytic_run(model));
    prompt = bbp_model_analytic_real(model, int'(CORR_P), 0);
    if (use_cboc) begin
      prompt = (real'(CBOC_V) * prompt + real'(CBOC_W) *
                bbp_model_analytic_real(model, int'(CORR_B61), 0)) / 32768.0 / CBOC_NOISE_GAIN;
    end
    cn0_prompt = (prompt / (SUM_SCALE * NOISE_RMS * 40920.0)) ** 2 * FS / 2.0;
    return prompt_dbhz + 45.0 - 10.0 * $log10(cn0_prompt);
  endfunction

  real sigma_cycles, sigma_formula, sigma_ratio, excursion_45, excursion_27, worst_m;
  int slips_45, slips_27;

  // Select the prompts
  task automatic select_prompt(input bit use_cboc);
    reg_write(loop_reg('h100 + 'h20 * PROFILE), {29'h0, use_cboc, use_cboc, 1'b0});
    reg_write(loop_reg('h200 + 'h4 * PROFILE), {16'(CBOC_W), 16'(CBOC_V)});
  endtask

  // Phase noise and slips
  task automatic carrier_runs(input bit use_cboc, input string name);
    scenario_t sc;
    real total_45, prompt_27;
    string label;
    select_prompt(use_cboc);
    total_45  = total_for_prompt(45.0, use_cboc);
    prompt_27 = 2.0 * CN0_SLIP - total_for_prompt(CN0_SLIP, use_cboc);
    $display("carrier: %s, phase run at %.2f dB-Hz total, 45 dB-Hz at the prompt", name, total_45);
    sc = '{
        cn0_total: total_45,
        mp_delay: 0.0,
        mp_phase: 0.0,
        code_error0: START_CODE_ERROR,
        noise: 1'b1,
        seed: SEED_PHASE_45
    };
    label = $sformatf("phase 45 %s", name);
    track(sc, SETTLE_EPOCHS + MEASURE_EPOCHS, label);
    report_lock(label);
    sigma_cycles  = std_of(phase_error, SETTLE_EPOCHS, MEASURE_EPOCHS);
    sigma_formula = $sqrt(B_PLL / (10.0 ** 4.5)) / (2.0 * 3.14159265358979);
    sigma_ratio   = sigma_cycles / sigma_formula;
    count_slips(SETTLE_EPOCHS, MEASURE_EPOCHS, slips_45, excursion_45);
    $display("%s: std %.5f cycle (%.3f mm), formula (13) %.5f cycle (%.3f mm), ratio %.3f", label,
             sigma_cycles, sigma_cycles * LIGHT / F_RF * 1e3, sigma_formula,
             sigma_formula * LIGHT / F_RF * 1e3, sigma_ratio);
    $display("%s: largest excursion %.3f cycle, %0d slips", label, excursion_45, slips_45);
    $display("%s: formula (13) at the total C/N0 of %.2f dB-Hz gives %.5f cycle, ratio %.3f",
             label, total_45, sigma_formula * 10.0 ** ((45.0 - total_45) / 20.0),
             sigma_ratio * 10.0 ** ((total_45 - 45.0) / 20.0));
    check(sigma_ratio >= 1.0 - SIGMA_TOLERANCE && sigma_ratio <= 1.0 + SIGMA_TOLERANCE, $sformatf(
          "%s: phase std within %.0f%% of formula (13): ratio %.3f over %0d epochs",
          label,
          SIGMA_TOLERANCE * 100.0,
          sigma_ratio,
          MEASURE_EPOCHS
          ));

    sc = '{
        cn0_total: CN0_SLIP,
        mp_delay: 0.0,
        mp_phase: 0.0,
        code_error0: START_CODE_ERROR,
        noise: 1'b1,
        seed: SEED_SLIP_27
    };
    label = $sformatf("slip 27 %s", name);
    $display("%s: signal at %.2f dB-Hz total, %.2f dB-Hz at the prompt, seed %0d", label, CN0_SLIP,
             prompt_27, SEED_SLIP_27);
    track(sc, SETTLE_EPOCHS + MEASURE_EPOCHS, label);
    report_lock(label);
    count_slips(SETTLE_EPOCHS, MEASURE_EPOCHS, slips_27, excursion_27);
    $display("%s: at %.2f dB-Hz total, std %.4f cycle, largest excursion %.3f cycle, %0d slips",
             label, CN0_SLIP, std_of(phase_error, SETTLE_EPOCHS, MEASURE_EPOCHS), excursion_27,
             slips_27);
    check(slips_27 == 0, $sformatf(
          "%s: no cycle slip over %0d epochs at %.2f dB-Hz total (%0d seen)",
          label,
          MEASURE_EPOCHS,
          CN0_SLIP,
          slips_27
          ));
  endtask

  // DLL discriminator slope
  // It comes from the analytic model's noise-free early and late sums.
  function automatic real discriminator_slope();
    real step = 0.002;
    real value[2];
    void'(bbp_model_analytic_set(model, "noise", 0.0));
    void'(bbp_model_analytic_set(model, "cn0_dbhz", 45.0));
    void'(bbp_model_analytic_set(model, "samples", 40920.0));
    void'(bbp_model_analytic_set(model, "phase_cycles", 0.0));
    void'(bbp_model_analytic_set(model, "freq_hz", 0.0));
    void'(bbp_model_analytic_set(model, "mp_amp", 0.0));
    for (int side = 0; side < 2; side++) begin
      real early_i, early_q, late_i, late_q, early, late;
      void'(bbp_model_analytic_set(model, "code_chips", side == 0 ? step : -step));
      void'(bbp_model_analytic_run(model));
      early_i = bbp_model_analytic_real(model, int'(CORR_E), 0);
      early_q = bbp_model_analytic_real(model, int'(CORR_E), 1);
      late_i = bbp_model_analytic_real(model, int'(CORR_L), 0);
      late_q = bbp_model_analytic_real(model, int'(CORR_L), 1);
      early = $sqrt(early_i * early_i + early_q * early_q);
      late = $sqrt(late_i * late_i + late_q * late_q);
      value[side] = (early - late) / (early + late);
    end
    return (value[0] - value[1]) / (2.0 * step);
  endfunction

  // DLL coefficient and shift
  // With e = slope * tau in units of 2^-15 and T(e, c, s) = e c 2^(s - 16) in 2^-48 chip per
  // sample, the loop gain is slope c 2^s fs / 2^49 per second and B is a quarter of it, so c 2^s =
  // 4 B 2^49 / (slope fs).
  task automatic dll_coefficient(input real bandwidth, input real slope, output int coefficient,
                                 output int unsigned shift);
    real gain = 4.0 * bandwidth * (2.0 ** 49) / (slope * FS);
    shift = 0;
    while (gain >= 32767.5) begin
      gain = gain / 2.0;
      shift++;
    end
    coefficient = int'(gain);
  endtask

  initial begin
    scenario_t sc;
    real bias, envelope, diff, drift;
    real slope;
    real measured_bandwidth;
    int c_dll;
    int unsigned s_dll;
    int first, cases;
    string label;

    // Idle bus and interface values
    rb_loop.req = 1'b0;
    rb_loop.we = 1'b0;
    rb_loop.addr = '0;
    rb_loop.wdata = '0;
    rb_loop.wstrb = '0;
    rb_lock.req = 1'b0;
    rb_lock.we = 1'b0;
    rb_lock.addr = '0;
    rb_lock.wdata = '0;
    rb_lock.wstrb = '0;
    dumps.valid = '0;
    dumps.dump = '0;
    shadow.ready = 1'b1;
    rounds.restore = 1'b0;
    rounds.round = '0;
    rounds.block = '0;
    rounds.active = '0;
    rounds.start = '0;
    rounds.stop = '0;
    rounds.coast = '0;
    rounds.run = 1'b0;
    rounds.ready = '0;
    rounds.saved = '0;

    // Reset
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // Model in analytic mode
    model = bbp_model_create(SEED_MODEL, 1);
    void'(bbp_model_analytic_set(model, "kind", real'(SIGNAL_CBOC)));
    void'(bbp_model_analytic_set(model, "noise_rms", NOISE_RMS));
    void'(bbp_model_analytic_set(model, "scale", SUM_SCALE));
    void'(bbp_model_analytic_set(model, "cboc_v", $sqrt(10.0 / 11.0)));
    void'(bbp_model_analytic_set(model, "cboc_w", $sqrt(1.0 / 11.0)));
    void'(bbp_model_analytic_set(model, "pilot_share", 0.5));
    void'(bbp_model_analytic_set(model, "alpha", 0.5));
    void'(bbp_model_analytic_set(model, "spacing_chips", SPACING));
    void'(bbp_model_analytic_set(model, "very_spacing_chips", 0.5));
    void'(bbp_model_analytic_set(model, "cutoff_hz", CUTOFF_HZ));

    // Band and loop profile
    slope = discriminator_slope();
    dll_coefficient(B_DLL, slope, c_dll, s_dll);
    $display(
        "dll: discriminator slope %.4f per chip at %.2f chip spacing, %.2f Hz needs c_dll %0d s_dll %0d",
        slope, SPACING, B_DLL, c_dll, s_dll);
    if (!(slope > 0.5 && slope < 20.0)) harness_error($sformatf("discriminator slope %.4f", slope));
    $display(
        "profile: c_pll_p %0d s_pll_p %0d, c_pll_i %0d s_pll_i %0d, c_fll 0, c_dll %0d s_dll %0d",
        C_PLL_P, S_PLL_P, C_PLL_I, S_PLL_I, c_dll, s_dll);
    reg_write(loop_reg('h000), FCW_IF[31:0]);
    reg_write(loop_reg('h004), {16'h0, FCW_IF[47:32]});
    reg_write(loop_reg('h100 + 'h20 * PROFILE), 32'h0);
    reg_write(loop_reg('h104 + 'h20 * PROFILE), {11'h0, 5'(S_PLL_P), 16'(C_PLL_P)});
    reg_write(loop_reg('h108 + 'h20 * PROFILE), {11'h0, 5'(S_PLL_I), 16'(C_PLL_I)});
    reg_write(loop_reg('h10C + 'h20 * PROFILE), 32'h0);
    reg_write(loop_reg('h110 + 'h20 * PROFILE), {11'h0, 5'(s_dll), 16'(c_dll)});
    reg_write(loop_reg('h114 + 'h20 * PROFILE), {16'(CN0_OFFSET), 12'h0, 4'(AVG_SHIFT)});
    reg_write(loop_reg('h118 + 'h20 * PROFILE), {16'(PLI_THRESHOLD), 16'(CN0_THRESHOLD)});
    reg_write(loop_reg('h11C + 'h20 * PROFILE), {16'h0, 16'(SLIP_THRESHOLD)});
    run_idle_blocks(2);

    // Pilot, then CBOC-matched
    carrier_runs(1'b0, "pilot prompt");
    carrier_runs(1'b1, "CBOC prompt");
    select_prompt(1'b0);

    // DLL bandwidth from a step
    // The decay is measured where the carrier loop has settled and the error is still well above
    // the CORDIC's resolution.
    sc = '{
        cn0_total: 45.0,
        mp_delay: 0.0,
        mp_phase: 0.0,
        code_error0: 0.01,
        noise: 1'b0,
        seed: 1
    };
    track(sc, DLL_LAST + 1, "dll step");
    measured_bandwidth = $ln(code_error[DLL_FIRST] / code_error[DLL_LAST]) /
        (real'(DLL_LAST - DLL_FIRST) * 1.0e-3) / 4.0;
    $display("dll step: code error %.6f chip at epoch %0d, %.6f at %0d, noise bandwidth %.3f Hz",
             code_error[DLL_FIRST], DLL_FIRST, code_error[DLL_LAST], DLL_LAST, measured_bandwidth);
    check(abs_real(measured_bandwidth - B_DLL) <= 0.1 * B_DLL, $sformatf(
          "DLL noise bandwidth %.3f Hz within 10%% of %.2f Hz", measured_bandwidth, B_DLL));

    // Converged DLL bias
    void'(bbp_model_analytic_set(model, "mp_amp", MP_AMP));
    worst_m = 0.0;
    cases   = 0;
    first   = MP_EPOCHS - MP_AVERAGE;
    for (int p = 0; p < 2; p++) begin
      for (int d = 0; d < MP_DELAYS; d += MP_STRIDE) begin
        label = $sformatf("multipath %.2f chip %0d deg", MP_DELAY_LIST[d], 180 * p);
        sc = '{
            cn0_total: 45.0,
            mp_delay: MP_DELAY_LIST[d],
            mp_phase: 0.5 * p,
            code_error0: 0.0,
            noise: 1'b0,
            seed: 1
        };
        track(sc, MP_EPOCHS, label);
        bias = mean_of(code_error, first, MP_AVERAGE);
        drift = mean_of(code_error, first + MP_AVERAGE / 2, MP_AVERAGE / 2) -
            mean_of(code_error, first, MP_AVERAGE / 2);
        void'(bbp_model_analytic_set(model, "mp_amp", MP_AMP));
        envelope = bbp_model_envelope(model, MP_DELAY_LIST[d], 0.5 * p);
        diff = (bias - envelope) * CHIP_M;
        $display("%s: bias %.4f m, envelope %.4f m, difference %.4f m, drift %.5f m", label,
                 bias * CHIP_M, envelope * CHIP_M, diff, drift * CHIP_M);
        if (abs_real(diff) > worst_m) worst_m = abs_real(diff);
        cases++;
      end
    end
    check(worst_m <= MP_BOUND_M, $sformatf(
          "DLL bias within 2 cm of the envelope at %0d cases: worst %.4f m", cases, worst_m));

    // Require on-time updates
    if (late_pulses != 0) harness_error($sformatf("%0d late updates", late_pulses));

    bbp_model_destroy(model);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "loop targets: %0d failed", failed);
    $finish;
  end

endmodule
