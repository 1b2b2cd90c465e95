// Testbench firmware

class firmware;
  tb_env env;

  // Loop profile fields
  typedef struct {
    int unsigned mode;
    int          c_pll_a;
    int unsigned s_pll_a;
    int          c_pll_p;
    int unsigned s_pll_p;
    int          c_pll_i;
    int unsigned s_pll_i;
    int          c_fll;
    int unsigned s_fll;
    int          c_dll;
    int unsigned s_dll;
    int unsigned cn0_shift;
    int          cn0_offset;
    int unsigned cn0_threshold;
    int unsigned pli_threshold;
    int unsigned slip_threshold;
    bit          prompt_pll;
    bit          prompt_cn0;
    int          cboc_v;
    int          cboc_w;
  } loop_profile_t;

  // Synchronization settings
  typedef struct {
    bit          bit_en;
    bit          bit_source;
    bit          sym_en;
    bit          sym_source;
    int unsigned sym_length;
    logic [31:0] pattern;
    int unsigned bit_window;
    int unsigned bit_min;
    int unsigned bit_margin;
    int unsigned sym_window;
    int unsigned sym_min;
    int unsigned sym_margin;
  } sync_t;

  // Channel bookkeeping
  typedef struct {
    bit          configured;
    int unsigned band;
    int unsigned slot;
    int unsigned code_len;
    int unsigned code_div;
    int unsigned rep_profile;
    int unsigned loop_profile;
    int unsigned int_periods;
    int unsigned tap_prompt;
    int          sat;
    longint      start_block;
    longint      carr_fcw;
    real         chips_per_sample;
    int          kind;
    real         doppler_hz;
    real         code_phase;
  } channel_t;

  channel_t channels[MAX_CHANNELS];
  int unsigned tap_prompt_of[REP_PROFILES];
  longint fcw_if[MAX_BANDS];
  real band_if_hz[MAX_BANDS];
  real noise_rms = 2.0;

  function new(tb_env environment);
    env = environment;
  endfunction

  // Model settings
  // Each is checked so that a field the model does not know cannot pass silently.
  function void model_loop_profile_set(int profile, string field, longint value);
    tb_log::check(bbp_model_loop_profile_set(env.model, profile, field, value) >= 0, $sformatf(
                  "model refused loop profile field %s", field));
  endfunction

  function void model_profile_set(int profile, string field, longint value);
    tb_log::check(bbp_model_profile_set(env.model, profile, field, value) >= 0, $sformatf(
                  "model refused replica profile field %s", field));
  endfunction

  function void model_channel_set(int channel, string field, longint value);
    tb_log::check(bbp_model_channel_set(env.model, channel, field, value) >= 0, $sformatf(
                  "model refused channel field %s", field));
  endfunction

  function void model_fe_set(int band, string field, longint value);
    tb_log::check(bbp_model_fe_set(env.model, band, field, value) >= 0, $sformatf(
                  "model refused front-end field %s", field));
  endfunction

  function void model_band_set(int band, string field, real value);
    tb_log::check(bbp_model_band_set(env.model, band, field, value) >= 0, $sformatf(
                  "model refused generator field %s", field));
  endfunction

  function logic [19:0] page(int unsigned channel);
    return 20'(R_CHAN + CHAN_PAGE * channel);
  endfunction

  // Carrier word
  static function longint fcw_of(real hz);
    return longint'(hz / 40.92e6 * 281474976710656.0);
  endfunction

  // Set a band's IF
  task set_fcw_if(int unsigned band, longint fcw);
    logic [47:0] word = 48'(fcw);
    fcw_if[band] = fcw;
    tb_coverage::band_fcw[band] = fcw;
    env.wr(20'(20'h04000 + 8 * band), word[31:0]);
    env.wr(20'(20'h04004 + 8 * band), {16'd0, word[47:32]});
    model_fe_set(int'(band), "fcw_if", fcw);
  endtask

  // Write a loop profile
  task set_loop_profile(int unsigned profile, loop_profile_t lp);
    logic [19:0] base = 20'(20'h04100 + 20'h20 * profile);
    env.wr(base + 20'h00, {
           16'(lp.c_pll_a), 3'd0, 5'(lp.s_pll_a), 5'd0, lp.prompt_cn0, lp.prompt_pll, 1'(lp.mode)});
    env.wr(base + 20'h04, {11'd0, 5'(lp.s_pll_p), 16'(lp.c_pll_p)});
    env.wr(base + 20'h08, {11'd0, 5'(lp.s_pll_i), 16'(lp.c_pll_i)});
    env.wr(base + 20'h0C, {11'd0, 5'(lp.s_fll), 16'(lp.c_fll)});
    env.wr(base + 20'h10, {11'd0, 5'(lp.s_dll), 16'(lp.c_dll)});
    env.wr(base + 20'h14, {16'(lp.cn0_offset), 12'd0, 4'(lp.cn0_shift)});
    env.wr(base + 20'h18, {16'(lp.pli_threshold), 16'(lp.cn0_threshold)});
    env.wr(base + 20'h1C, {16'd0, 16'(lp.slip_threshold)});
    env.wr(20'(R_LOOP_PROF_CBOC + 4 * profile), {16'(lp.cboc_w), 16'(lp.cboc_v)});
    model_loop_profile_set(int'(profile), "mode", lp.mode);
    if (lp.c_pll_a != 0) begin
      model_loop_profile_set(int'(profile), "c_pll_a", lp.c_pll_a);
      model_loop_profile_set(int'(profile), "s_pll_a", lp.s_pll_a);
    end
    model_loop_profile_set(int'(profile), "c_pll_p", lp.c_pll_p);
    model_loop_profile_set(int'(profile), "s_pll_p", lp.s_pll_p);
    model_loop_profile_set(int'(profile), "c_pll_i", lp.c_pll_i);
    model_loop_profile_set(int'(profile), "s_pll_i", lp.s_pll_i);
    model_loop_profile_set(int'(profile), "c_fll", lp.c_fll);
    model_loop_profile_set(int'(profile), "s_fll", lp.s_fll);
    model_loop_profile_set(int'(profile), "c_dll", lp.c_dll);
    model_loop_profile_set(int'(profile), "s_dll", lp.s_dll);
    model_loop_profile_set(int'(profile), "cn0_shift", lp.cn0_shift);
    model_loop_profile_set(int'(profile), "cn0_offset", lp.cn0_offset);
    model_loop_profile_set(int'(profile), "cn0_threshold", lp.cn0_threshold);
    model_loop_profile_set(int'(profile), "pli_threshold", lp.pli_threshold);
    model_loop_profile_set(int'(profile), "slip_threshold", lp.slip_threshold);
    model_loop_profile_set(int'(profile), "prompt_pll", lp.prompt_pll);
    model_loop_profile_set(int'(profile), "prompt_cn0", lp.prompt_cn0);
    model_loop_profile_set(int'(profile), "cboc_v", lp.cboc_v);
    model_loop_profile_set(int'(profile), "cboc_w", lp.cboc_w);
  endtask

  // Loop bandwidths in Hz
  // The PLL narrows with the integration time to keep its update rate well above its bandwidth. The
  // FLL assist stays on while tracking, because it removes a 15 Hz start error in tens of
  // milliseconds. The wider pull-in FLL is used only after acquisition.
  static function real pll_bandwidth(real integration_s);
    return integration_s < 2.0e-3 ? 15.0 : integration_s < 8.0e-3 ? 10.0 : 5.0;
  endfunction

  static function real fll_bandwidth(real integration_s, bit pull_in);
    return pull_in ? 10.0 : integration_s < 8.0e-3 ? 5.0 : 2.0;
  endfunction

  static function real dll_bandwidth();
    return 1.0;
  endfunction

  // Carrier loop noise bandwidth
  // The loop is run on a phase impulse with its one-update delay, because the rates of a dump apply
  // from the boundary after the next.
  static function real pll_noise_bandwidth(real proportional, real integral, real period);
    int unsigned steps = int'(4.0 / period);
    real phase = 0.0;
    real rate_now = 0.0;
    real rate_next = 0.0;
    real accumulated = 0.0;
    real sum = 0.0;
    for (int unsigned k = 0; k < steps; k++) begin
      real error = (k == 0 ? 1.0 : 0.0) - (phase + 0.5 * rate_now * period);
      real written;
      sum += phase * phase;
      accumulated += integral * error;
      written = accumulated + proportional * error;
      phase += rate_now * period;
      rate_now  = rate_next;
      rate_next = written;
    end
    return sum / (2.0 * period);
  endfunction

  // Gain to coefficient and shift
  // The coefficient keeps 15 significant bits, as T(d, c, s) = d c 2^(s - 16) takes them.
  static function void coefficient_of(input real gain, output int c, output int unsigned s);
    int exponent = 0;
    if (gain <= 0.0) begin
      c = 0;
      s = 0;
      return;
    end
    while (gain >= 2.0 ** (exponent + 1)) exponent++;
    while (gain < 2.0 ** exponent) exponent--;
    if (exponent < -2) exponent = -2;
    c = int'(gain * 2.0 ** (14 - exponent));
    s = $unsigned(exponent + 2);
    if (c > 32767) begin
      c = int'(gain * 2.0 ** (13 - exponent));
      s++;
    end
  endfunction

  // Design a loop profile
  // The PLL is second order with a damping of 0.707, its natural frequency found by bisection for
  // the given noise bandwidth of the delayed loop. The FLL assist and the DLL are first order
  // (4 B per second). Once phase is held the FLL term equals a proportional term of the same gain,
  // so it is taken out of the PLL's proportional gain. Gains convert at 2^32 / fs FCW units per
  // hertz and cycle and 2^33 / fs code rate units per chip per second.
  static function loop_profile_t loop_design(real pll_hz, real fll_hz, real dll_hz,
                                             real integration_s, real slope, bit costas);
    loop_profile_t lp;
    real low = 0.5 * pll_hz;
    real high = 3.0 * pll_hz;
    real natural;
    real proportional;
    real integral;
    real fll_gain = 4.0 * fll_hz;
    real fcw_per_hz = 4294967296.0 / 40.92e6;

    // Solve for the natural frequency
    for (int unsigned step = 0; step < 48; step++) begin
      natural = 0.5 * (low + high);
      if (pll_noise_bandwidth(
              $sqrt(2.0) * natural, natural * natural * integration_s, integration_s
          ) > pll_hz)
        high = natural;
      else low = natural;
    end
    natural = 0.5 * (low + high);
    proportional = $sqrt(2.0) * natural - fll_gain;
    integral = natural * natural * integration_s;

    // Convert to coefficients and shifts
    lp.mode = costas ? 1 : 0;
    lp.c_pll_a = 0;
    lp.s_pll_a = 0;
    coefficient_of(proportional * fcw_per_hz, lp.c_pll_p, lp.s_pll_p);
    coefficient_of(integral * fcw_per_hz, lp.c_pll_i, lp.s_pll_i);
    coefficient_of(fll_gain * fcw_per_hz, lp.c_fll, lp.s_fll);
    coefficient_of(4.0 * dll_hz * 2.0 * fcw_per_hz / slope, lp.c_dll, lp.s_dll);

    // Lock detection
    lp.cn0_shift = 3;
    lp.cn0_offset = int'(-10.0 * $log10(integration_s) * 256.0);
    lp.cn0_threshold = 35 * 256;
    lp.pli_threshold = 3000;
    lp.slip_threshold = 8000;
    lp.prompt_pll = 1'b0;
    lp.prompt_cn0 = 1'b0;
    lp.cboc_v = 0;
    lp.cboc_w = 0;
    return lp;
  endfunction

  // DLL discriminator slope
  // The slope per chip is for an ideal peak whose sides fall by a given amount per chip, at an
  // early-to-late spacing in chips.
  static function real code_slope(real side, real spacing);
    return 2.0 * side / (2.0 - side * spacing);
  endfunction

  // E1 pilot profile
  static function loop_profile_t tracking_profile();
    return loop_design(
        pll_bandwidth(
            4.0e-3
        ),
        fll_bandwidth(
            4.0e-3, 1'b0
        ),
        dll_bandwidth(),
        4.0e-3,
        code_slope(
            3.0, 0.2
        ),
        1'b0
    );
  endfunction

  // C/A and L5 Costas profile
  static function loop_profile_t costas_profile();
    return loop_design(
        pll_bandwidth(
            1.0e-3
        ),
        fll_bandwidth(
            1.0e-3, 1'b0
        ),
        dll_bandwidth(),
        1.0e-3,
        code_slope(
            1.0, 0.5
        ),
        1'b1
    );
  endfunction

  // Check against the unit loop
  // The unit testbench's 10 Hz loop at 1 ms (21053 shift 13 and 16891 shift 7) was derived
  // independently.
  static function void check_loop_design();
    loop_profile_t lp = loop_design(10.0, 0.0, 1.0, 1.0e-3, 1.0, 1'b0);
    tb_log::check(lp.c_pll_p == 21053 && lp.s_pll_p == 13 && lp.c_pll_i == 16891 && lp.s_pll_i == 7,
                  $sformatf(
                  "10 Hz loop design gives c_pll_p %0d shift %0d, c_pll_i %0d shift %0d",
                  lp.c_pll_p,
                  lp.s_pll_p,
                  lp.c_pll_i,
                  lp.s_pll_i
                  ));
  endfunction

  // Report a profile's coefficients
  static function void note_profile(int unsigned profile, loop_profile_t lp);
    tb_log::note($sformatf(
                 "loop profile %0d: mode %0d, pll_p %0d<<%0d, pll_i %0d<<%0d, fll %0d<<%0d, dll %0d<<%0d, cn0_offset %0d",
                 profile,
                 lp.mode,
                 lp.c_pll_p,
                 lp.s_pll_p,
                 lp.c_pll_i,
                 lp.s_pll_i,
                 lp.c_fll,
                 lp.s_fll,
                 lp.c_dll,
                 lp.s_dll,
                 lp.cn0_offset
                 ));
  endfunction

  // Write corr_rec_en
  task set_corr_records(int unsigned channel, bit enable);
    env.wr(page(channel) + R_CHAN_CTRL, {31'd0, enable});
  endtask

  // Command aim
  // The argument writes go first, so that only the command write waits.
  typedef enum int {
    AIM_ANY,
    AIM_RESTORE,
    AIM_BURST,
    AIM_COAST
  } aim_e;
  aim_e aim = AIM_ANY;
  int unsigned aim_round;

  // Write a command word
  task automatic command(input int unsigned channel, input int unsigned opcode,
                         output logic [1:0] resp);
    bit ok;
    if (aim == AIM_RESTORE) env.wait_restore(aim_round);
    if (aim == AIM_BURST) env.wait_dump_burst();
    if (aim == AIM_COAST) env.wait_coasting();
    aim = AIM_ANY;
    env.axil.write(page(channel) + R_CMD, 32'(opcode), resp, ok);
  endtask

  // Wait for a command result
  // Polls are quick at first for commands served at once, and slower later for those that wait for
  // the next update.
  task automatic wait_command(input int unsigned channel, input int unsigned max_polls,
                              output int result, output logic [31:0] status);
    result = -1;
    for (int unsigned poll = 0; poll < max_polls; poll++) begin
      env.rd(page(channel) + R_CMD_STATUS, status);
      if (!status[0]) begin
        result = int'(status[9:8]);
        report_command(channel, status);
        return;
      end
      env.cycles(poll < 20 ? 200 : 2000);
    end
  endtask

  // Report a completing update
  task automatic report_command(int unsigned channel, logic [31:0] status);
    logic [31:0] epoch;
    env.rd(page(channel) + R_CMD_EPOCH, epoch);
    void'(bbp_model_command_report(env.model, int'(channel), longint'(status), longint'(epoch)));
  endtask

  // Start a channel
  task automatic start(input int unsigned channel, input longint start_block,
                       input int unsigned code_chip, input longint code_frac,
                       input int unsigned ovl_index, input longint carr_fcw,
                       output logic [1:0] resp);
    logic [19:0] base = page(channel);
    logic [47:0] frac = 48'(code_frac);
    logic [47:0] fcw = 48'(carr_fcw);
    channel_t ch = channels[channel];
    env.wr(base + 20'h100, 32'(start_block));
    env.wr(base + 20'h104, {5'd0, 11'(ovl_index), 2'd0, 14'(code_chip)});
    env.wr(base + 20'h108, frac[31:0]);
    env.wr(base + 20'h10C, {16'd0, frac[47:32]});
    env.wr(base + 20'h110, fcw[31:0]);
    env.wr(base + 20'h114, {16'd0, fcw[47:32]});
    env.wr(base + 20'h118, {5'd0, 3'(ch.loop_profile), 6'd0, 2'(ch.band), 4'd0, 12'(ch.code_div)});
    command(channel, 1, resp);
    if (resp == AXI_RESP_OKAY) begin
      env.feed_monitors();
      tb_log::check(bbp_model_channel_start(
                    env.model,
                    int'(channel),
                    env.time_now(),
                    start_block,
                    int'(code_chip),
                    code_frac,
                    int'(ovl_index),
                    carr_fcw
                    ) >= 0, "model refused a start");
      channels[channel].start_block = start_block;
      channels[channel].carr_fcw = carr_fcw;
    end
  endtask

  task automatic stop(input int unsigned channel, output logic [1:0] resp);
    command(channel, 2, resp);
    if (resp == AXI_RESP_OKAY) begin
      env.feed_monitors();
      tb_log::check(bbp_model_command(env.model, int'(channel), env.time_now(), "stop", 0, 0) >= 0,
                    "model refused a stop");
    end
  endtask

  task automatic retune(input int unsigned channel, input longint carr_fcw,
                        output logic [1:0] resp);
    logic [47:0] fcw = 48'(carr_fcw);
    env.wr(page(channel) + 20'h110, fcw[31:0]);
    env.wr(page(channel) + 20'h114, {16'd0, fcw[47:32]});
    command(channel, 3, resp);
    if (resp == AXI_RESP_OKAY) begin
      env.feed_monitors();
      tb_log::check(bbp_model_command(
                    env.model, int'(channel), env.time_now(), "retune", carr_fcw, 0) >= 0,
                    "model refused a retune");
    end
  endtask

  // Expected overlay index
  task automatic secondary(input int unsigned channel, input longint epoch,
                           input int unsigned index, output logic [1:0] resp,
                           input int unsigned overlay_len = 0);
    channel_t ch = channels[channel];
    int unsigned length = overlay_len != 0 ? overlay_len : ovl_pilot_len(ch.code_len);
    env.wr(page(channel) + R_ARG_EPOCH, 32'(epoch));
    env.wr(page(channel) + R_ARG_CODE, {5'd0, 11'(index), 16'd0});
    env.wr(page(channel) + R_ARG_OVERLAY, {8'd0, 8'(ch.int_periods), 4'd0, 12'(length)});
    command(channel, OP_SECONDARY, resp);
    if (resp == AXI_RESP_OKAY) begin
      env.feed_monitors();
      tb_log::check(bbp_model_command(
                    env.model, int'(channel), env.time_now(), "secondary", epoch, longint'(index)
                    ) >= 0, "model refused a secondary-index command");
    end
  endtask

  // Switch loop profile
  task automatic profile_switch(input int unsigned channel, input int unsigned profile,
                                output logic [1:0] resp);
    channel_t ch = channels[channel];
    env.wr(page(channel) + R_ARG_CONFIG, {
           5'd0, 3'(profile), 6'd0, 2'(ch.band), 4'd0, 12'(ch.code_div)});
    command(channel, OP_PROFILE, resp);
    if (resp == AXI_RESP_OKAY) begin
      env.feed_monitors();
      tb_log::check(bbp_model_command(
                    env.model, int'(channel), env.time_now(), "profile", longint'(profile), 0) >= 0,
                    "model refused a profile switch");
      channels[channel].loop_profile = profile;
      model_channel_set(int'(channel), "loop_profile", profile);
    end
  endtask

  // Settings with both searches off
  static function sync_t sync_off();
    sync_t sync;
    sync.bit_en = 1'b0;
    sync.bit_source = 1'b0;
    sync.sym_en = 1'b0;
    sync.sym_source = 1'b0;
    sync.sym_length = 0;
    sync.pattern = '0;
    sync.bit_window = 0;
    sync.bit_min = 0;
    sync.bit_margin = 0;
    sync.sym_window = 0;
    sync.sym_min = 0;
    sync.sym_margin = 0;
    return sync;
  endfunction

  // Write sync settings
  task automatic set_sync(int unsigned channel, sync_t sync);
    logic [19:0] base = page(channel);
    env.wr(base + R_SYNC_PATTERN, sync.pattern);
    env.wr(base + R_SYNC_BIT, {
           1'b0, 7'(sync.bit_margin), 1'b0, 7'(sync.bit_min), 5'd0, 11'(sync.bit_window)});
    env.wr(base + R_SYNC_SYM_WINDOW, {21'd0, 11'(sync.sym_window)});
    env.wr(base + R_SYNC_SYM_THRESH, {5'd0, 11'(sync.sym_margin), 5'd0, 11'(sync.sym_min)});
    env.wr(
        base + R_SYNC_CTRL, {
        19'd0, 5'(sync.sym_length), 4'd0, sync.sym_source, sync.sym_en, sync.bit_source, sync.bit_en
        });
    model_channel_set(int'(channel), "sync_pattern", longint'(sync.pattern));
    model_channel_set(int'(channel), "bit_window", sync.bit_window);
    model_channel_set(int'(channel), "bit_min", sync.bit_min);
    model_channel_set(int'(channel), "bit_margin", sync.bit_margin);
    model_channel_set(int'(channel), "sym_window", sync.sym_window);
    model_channel_set(int'(channel), "sym_min", sync.sym_min);
    model_channel_set(int'(channel), "sym_margin", sync.sym_margin);
    model_channel_set(int'(channel), "sym_length", sync.sym_length);
    model_channel_set(int'(channel), "bit_source", sync.bit_source);
    model_channel_set(int'(channel), "sym_source", sync.sym_source);
    model_channel_set(int'(channel), "bit_en", sync.bit_en);
    model_channel_set(int'(channel), "sym_en", sync.sym_en);
  endtask

  // Program the measurements
  task measure(int unsigned period_ms, int unsigned offset_blocks, int unsigned offset_sample);
    env.wr(R_MEAS_CTRL, 32'd0);
    env.wr(R_MEAS_PERIOD, 32'(period_ms));
    env.wr(R_MEAS_OFFSET, {16'(offset_blocks), 4'd0, 12'(offset_sample)});
    tb_log::check(bbp_model_meas_set(env.model, "period_ms", period_ms) >= 0,
                  "model refused a measurement setting");
    tb_log::check(bbp_model_meas_set(env.model, "offset_blocks", offset_blocks) >= 0,
                  "model refused a measurement setting");
    tb_log::check(bbp_model_meas_set(env.model, "offset_sample", offset_sample) >= 0,
                  "model refused a measurement setting");
    tb_log::check(bbp_model_meas_set(env.model, "enable_time", env.time_now()) >= 0,
                  "model refused a measurement setting");
    env.wr(R_MEAS_CTRL, 32'd1);
    tb_log::check(bbp_model_meas_set(env.model, "enable", 1) >= 0,
                  "model refused a measurement setting");
  endtask

  // Program the block
  task bring_up(int unsigned band_mask);
    for (int unsigned band = 0; band < env.num_bands; band++) begin
      setup_band(band);
      if (!band_mask[band]) park_band(band);
    end
    check_loop_design();
    note_profile(0, tracking_profile());
    set_loop_profile(0, tracking_profile());
    note_profile(1, costas_profile());
    set_loop_profile(1, costas_profile());
    setup_replica_profiles();
    env.wr(R_SCHED_CTRL, 32'd1);
  endtask

  // Set up a band
  // The registers stay at their reset values, which apply from time index 0.
  task setup_band(int unsigned band);
    band_if_hz[band] = 2.5e6 - 1.0e6 * real'(band);
    model_band_set(int'(band), "noise_rms", noise_rms);
    model_band_set(int'(band), "if_hz", band_if_hz[band]);
    model_fe_set(int'(band), "enable", 1);
    model_fe_set(int'(band), "dc_shift", 10);
    model_fe_set(int'(band), "t1", 8);
    model_fe_set(int'(band), "t2", 24);
    model_fe_set(int'(band), "t3", 40);
    model_fe_set(int'(band), "blank_thresh", 0);
    model_fe_set(int'(band), "blank_hold", 0);
    model_fe_set(int'(band), "window_log2", 12);
    set_fcw_if(band, fcw_of(band_if_hz[band]));
  endtask

  // Disable a band
  // DC removal is off, so enabling it later needs no exact timing.
  task park_band(int unsigned band);
    logic [19:0] ctrl = 20'(R_BAND_CTRL + 'h100 * band);
    env.wr(ctrl, 32'h0000_0001);
    env.cycles(40);
    env.wr(ctrl, 32'h0000_0000);
    model_fe_set(int'(band), "dc_shift", 0);
  endtask

  task enable_band(int unsigned band);
    env.wr(20'(R_BAND_CTRL + 'h100 * band), 32'h0000_0001);
  endtask

  // Set replica profiles 0 to 2
  task setup_replica_profiles();
    rep_profile_t profile;
    profile = '0;
    profile.early_late.mode = SC_NONE;
    profile.prompt.mode = SC_NONE;
    profile.data.mode = SC_NONE;
    profile.tm_period = 6'd1;
    profile.tap_early = 7'd10;
    profile.tap_prompt = 7'd20;
    profile.tap_late = 7'd30;
    profile.tap_very_late = 7'd40;
    write_replica_profile(0, profile);

    profile.early_late.mode = SC_BOC11;
    profile.prompt.mode = SC_BOC11;
    profile.data.mode = SC_BOC11;
    profile.tap_early = 7'd8;
    profile.tap_prompt = 7'd12;
    profile.tap_late = 7'd16;
    profile.tap_very_late = 7'd24;
    write_replica_profile(1, profile);

    profile.early_late.mode = SC_NONE;
    profile.prompt.mode = SC_NONE;
    profile.data.mode = SC_NONE;
    profile.tap_early = 7'd1;
    profile.tap_prompt = 7'd2;
    profile.tap_late = 7'd3;
    profile.tap_very_late = 7'd4;
    write_replica_profile(2, profile);
  endtask

  task write_replica_profile(int unsigned index, rep_profile_t profile);
    logic [19:0] base = 20'(R_SCHED_PROFILE + 16 * index);
    env.wr(base + 20'h0, {
           12'd0,
           profile.data.boc61_neg,
           profile.data.mode,
           4'd0,
           profile.prompt.boc61_neg,
           profile.prompt.mode,
           4'd0,
           profile.early_late.boc61_neg,
           profile.early_late.mode
           });
    env.wr(base + 20'h4, profile.tm_mask[31:0]);
    env.wr(base + 20'h8, {
           8'd0, profile.cboc_w, profile.cboc_v, 2'd0, profile.tm_period, 7'd0, profile.tm_mask[32]
           });
    env.wr(base + 20'hC, {
           1'b0,
           profile.tap_very_late,
           1'b0,
           profile.tap_late,
           1'b0,
           profile.tap_prompt,
           1'b0,
           profile.tap_early
           });

    tap_prompt_of[index] = profile.tap_prompt;
    model_profile_set(int'(index), "early_late_mode", longint'(profile.early_late.mode));
    model_profile_set(int'(index), "early_late_neg", longint'(profile.early_late.boc61_neg));
    model_profile_set(int'(index), "prompt_mode", longint'(profile.prompt.mode));
    model_profile_set(int'(index), "prompt_neg", longint'(profile.prompt.boc61_neg));
    model_profile_set(int'(index), "data_mode", longint'(profile.data.mode));
    model_profile_set(int'(index), "data_neg", longint'(profile.data.boc61_neg));
    model_profile_set(int'(index), "tm_mask", longint'(profile.tm_mask));
    model_profile_set(int'(index), "tm_period", longint'(profile.tm_period));
    model_profile_set(int'(index), "cboc_v", longint'(profile.cboc_v));
    model_profile_set(int'(index), "cboc_w", longint'(profile.cboc_w));
    model_profile_set(int'(index), "tap_early", longint'(profile.tap_early));
    model_profile_set(int'(index), "tap_prompt", longint'(profile.tap_prompt));
    model_profile_set(int'(index), "tap_late", longint'(profile.tap_late));
    model_profile_set(int'(index), "tap_very_late", longint'(profile.tap_very_late));
  endtask

  // Load a slot's codes
  task load_codes(int unsigned slot);
    for (int unsigned word = 0; word < CODE_USED_WORDS; word++) begin
      env.wr(20'(R_CODE_WIN + 'h1000 * slot + 4 * word), bbp_model_code_word(
             env.model, int'(slot), int'(word)));
    end
  endtask

  // Overlay settings
  static function int unsigned ovl_pilot_len(int unsigned code_len);
    return code_len == 4092 ? 25 : code_len == 10230 ? 20 : 0;
  endfunction

  static function int unsigned ovl_data_len(int unsigned code_len);
    return code_len == 10230 ? 10 : 0;
  endfunction

  static function int unsigned ovl_data_base(int unsigned code_len);
    return code_len == 10230 ? 1024 : 0;
  endfunction

  // Configure a channel
  task configure_channel(int unsigned channel);
    channel_t ch = channels[channel];
    logic [19:0] base = page(channel);
    bit data_en = ch.kind != SIG_BPSK1;

    env.wr(base + 20'h000, {
           6'd0,
           1'b1,
           data_en,
           1'b0,
           3'(ch.loop_profile),
           1'b0,
           3'(ch.rep_profile),
           2'd0,
           6'(ch.slot),
           6'd0,
           2'(ch.band)
           });
    env.wr(base + 20'h004, {4'd0, 12'(ch.code_div), 2'd0, 14'(ch.code_len)});
    env.wr(base + 20'h008, {
           4'd0, 12'(ovl_data_len(ch.code_len)), 4'd0, 12'(ovl_pilot_len(ch.code_len))});
    env.wr(base + 20'h00C, {8'd0, 8'(ch.int_periods), 5'd0, 11'(ovl_data_base(ch.code_len))});

    model_channel_set(int'(channel), "band", ch.band);
    model_channel_set(int'(channel), "slot", ch.slot);
    model_channel_set(int'(channel), "code_len", ch.code_len);
    model_channel_set(int'(channel), "data_en", data_en);
    model_channel_set(int'(channel), "ovl_pilot_len", ovl_pilot_len(ch.code_len));
    model_channel_set(int'(channel), "ovl_data_len", ovl_data_len(ch.code_len));
    model_channel_set(int'(channel), "ovl_data_base", ovl_data_base(ch.code_len));
    model_channel_set(int'(channel), "code_div", ch.code_div);
    model_channel_set(int'(channel), "rep_profile", ch.rep_profile);
    model_channel_set(int'(channel), "loop_profile", ch.loop_profile);
    model_channel_set(int'(channel), "int_periods", ch.int_periods);
    model_channel_set(int'(channel), "corr_rec_en", 1);
  endtask

  // Configuration registers
  task region_checks();
    logic [31:0] data;
    logic [19:0] window;

    // Band and sample-path pages
    for (int unsigned band = 0; band < env.num_bands; band++) begin
      check_read(20'(R_BAND_CTRL + 'h100 * band), 32'h0000_0A01, "BAND_CTRL after reset");
      check_read(20'(R_BAND_THRESH + 'h100 * band), 32'h0028_1808, "BAND_THRESH after reset");
    end
    check_read(R_SP_CONFIG, 32'(env.num_bands), "SP_CONFIG");
    check_read(20'h01010, 32'd0, "BAND_BLANK after reset");
    check_read(20'h01018, 32'h0000_000C, "BAND_AGC_CTRL after reset");
    if (env.num_bands < MAX_BANDS) check_error(20'(R_BAND_CTRL + 'h100 * env.num_bands));
    check_error(20'h01034);
    check_error(20'h010FC);
    env.axil.write_expect(R_BAND_THRESH, 32'h0030_2010);
    check_read(R_BAND_THRESH, 32'h0030_2010, "BAND_THRESH after a write");
    env.axil.write_expect(R_BAND_THRESH, 32'h0028_1808);

    // Scheduler
    check_read(R_SCHED_BUILD, {16'd0, 8'(env.num_bands), 8'(env.num_slices)}, "scheduler BUILD");
    env.axil.write_expect(20'(R_SCHED_PROFILE + 16 * 7 + 'hC), 32'h2818_100A);
    check_read(20'(R_SCHED_PROFILE + 16 * 7 + 'hC), 32'h2818_100A, "PROFILE_TAPS of profile 7");
    env.axil.write_expect(20'(R_SCHED_PROFILE + 16 * 7 + 'hC), 32'h1, AXI_RESP_SLVERR, 4'b0001);
    check_read(20'(R_SCHED_PROFILE + 16 * 7 + 'hC), 32'h2818_100A,
               "PROFILE_TAPS after a partial write");
    check_error(20'h03FFC);

    // Code store control and window
    env.rd(R_CODE_STATUS, data);
    tb_log::check(data[15:8] == 8'(env.num_slices + 1) && data[23:16] == 8'd48, $sformatf(
                  "code store STATUS 0x%08h", data));
    window = 20'(R_CODE_WIN + 'h1000 * 47 + 4 * 703);
    env.axil.write_expect(window, 32'h1357_9BDF);
    check_read(window, 32'h1357_9BDF, "last stored word of slot 47");
    env.axil.write_expect(R_CODE_WIN, 32'hFEDC_BA98);
    check_read(R_CODE_WIN, 32'hFEDC_BA98, "first word of slot 0");
    check_error(20'(R_CODE_WIN + 4 * 704));
    check_error(20'(R_CODE_WIN + 'h1000 * 48));
    env.axil.write_expect(R_CODE_WIN, 32'h1, AXI_RESP_SLVERR, 4'b0011);
    check_read(R_CODE_WIN, 32'hFEDC_BA98, "code word after a partial write");
    check_error(20'h07FFC);

    // Last channel's configuration
    env.axil.write_expect(page(env.num_channels - 1) + 20'h004, 32'h0604_03FF);
    check_read(page(env.num_channels - 1) + 20'h004, 32'h0604_03FF, "CFG_CODE");
    env.axil.write_expect(page(0), 32'h0000_0003, AXI_RESP_SLVERR);
    check_read(page(0) + 20'h010, 32'd0, "CHAN_STATE after reset");
  endtask

  task automatic check_read(logic [19:0] addr, logic [31:0] value, string what);
    logic [31:0] data;
    env.rd(addr, data);
    tb_log::check(data === value, $sformatf(
                  "%s (0x%05h) read 0x%08h, expected 0x%08h", what, addr, data, value));
  endtask

  task automatic check_error(logic [19:0] addr);
    logic [31:0] data;
    env.axil.read_expect(addr, data, AXI_RESP_SLVERR);
    tb_log::check(data === 32'd0, $sformatf("SLVERR read of 0x%05h returned 0x%08h", addr, data));
    env.axil.write_expect(addr, 32'h0, AXI_RESP_SLVERR);
  endtask

  // Acquisition mixer word
  static function longint center_of(real hz);
    return longint'(hz / 40.92e6 * 4294967296.0);
  endfunction

  // Point the acquisition engine
  task acq_setup(int unsigned band, int unsigned shift, longint center);
    env.wr(R_ACQ_CONFIG, {24'd0, 4'(shift), 2'd0, 2'(band)});
    env.wr(R_ACQ_CENTER, 32'(center));
  endtask

  task automatic read_time(output longint unsigned time_index);
    logic [31:0] low;
    logic [31:0] high;
    env.rd(R_TIME_LO, low);
    env.rd(R_TIME_HI, high);
    time_index = {high, low};
  endtask

  // Arm a capture
  task automatic acq_capture(output longint unsigned armed_before,
                             output longint unsigned armed_after, output logic [1:0] resp);
    bit ok;
    read_time(armed_before);
    env.axil.write(R_ACQ_CONTROL, 32'd1, resp, ok);
    read_time(armed_after);
  endtask

  task automatic acq_search(input int unsigned slot, input bit boc, input bit short_code,
                            input int first_bin, input int unsigned count, output logic [1:0] resp,
                            input bit surface = 1'b0);
    bit ok;
    env.axil.write(R_ACQ_SEARCH, {8'd0, surface, 7'(count), 8'(first_bin), short_code, boc, 6'(slot)
                   }, resp, ok);
  endtask

  // Poll a STATUS bit
  task automatic acq_wait_status(input int unsigned bit_index, input bit level,
                                 input longint unsigned max_cycles, input int unsigned interval,
                                 output logic [31:0] status, output bit reached);
    longint unsigned waited = 0;
    reached = 1'b0;
    forever begin
      env.rd(R_ACQ_STATUS, status);
      if (status[bit_index] === level) begin
        reached = 1'b1;
        return;
      end
      if (waited >= max_cycles) return;
      env.cycles(interval);
      waited += interval;
      if (waited % 1_841_400 < interval) begin
        tb_log::note($sformatf(
                     "waiting for acquisition STATUS bit %0d, now 0x%08h", bit_index, status));
      end
    end
  endtask

  // Poll the search count
  task automatic acq_wait_completed(input int unsigned count, input longint unsigned max_cycles,
                                    output logic [31:0] status, output bit reached);
    longint unsigned waited = 0;
    reached = 1'b0;
    forever begin
      env.rd(R_ACQ_STATUS, status);
      if (!$isunknown(status) && status[31:16] >= 16'(count)) begin
        reached = 1'b1;
        return;
      end
      if (waited >= max_cycles) return;
      env.cycles(20_000);
      waited += 20_000;
      if (waited % 1_840_000 == 0) begin
        tb_log::note($sformatf("waiting for search %0d, STATUS 0x%08h", count, status));
      end
    end
  endtask
endclass
