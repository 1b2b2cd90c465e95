// Signal and sample-path scenarios

  // Dispatch the signal cases
  task signal_cases(output bit handled);
    handled = 1'b1;
    case (env.scenario)
      "sig_l1ca": sig_l1ca();
      "sig_e1_cboc": sig_e1_cboc();
      "sig_l1c_tmboc": sig_l1c_tmboc();
      "sig_l5": sig_l5();
      "sig_l2": sig_l2();
      "sig_mixed": sig_mixed();
      "corner_rollover": corner_rollover();
      "corner_doppler_zero": corner_doppler_zero();
      "corner_blank_block": corner_blank_block();
      "corner_jammer": corner_jammer();
      "corner_three_breaks": corner_three_breaks();
      "corner_drift": corner_drift();
      "corner_overrun": corner_overrun();
      default: handled = 1'b0;
    endcase
  endtask

  // One signal
  typedef struct {
    string       name;
    int          kind;
    int unsigned band;
    int unsigned code_len;
    int unsigned code_div;
    int unsigned ovl_pilot_len;
    int unsigned ovl_data_len;
    int unsigned ovl_data_base;
    int unsigned rep_profile;
    int unsigned loop_profile;
    bit          data_en;
  } signal_t;

  signal_t signals[MAX_CHANNELS];
  int unsigned sat_ovl[MAX_CHANNELS];

  // Early front-end words
  logic [31:0] early_blank[MAX_BANDS];
  logic [31:0] early_notch_ctrl[MAX_BANDS][2];
  bit early_writes;

  // Start errors and C/N0
  real start_code_error = 0.05;
  real signal_cn0 = 45.0;

  // Prompt power per profile
  real prompt_power[REP_PROFILES];

  // Look up a signal
  function signal_t signal_named(string name);
    signal_t sig;
    sig.name = name;
    sig.ovl_pilot_len = 0;
    sig.ovl_data_len = 0;
    sig.ovl_data_base = 0;
    sig.data_en = 1'b0;
    sig.loop_profile = 0;
    case (name)
      "l1ca": begin
        sig.kind = SIG_BPSK1;
        sig.band = 0;
        sig.code_len = 1023;
        sig.code_div = 10 * band_k(0);
        sig.rep_profile = 0;
        sig.loop_profile = 1;
      end
      "e1": begin
        sig.kind = SIG_CBOC;
        sig.band = 0;
        sig.code_len = 4092;
        sig.code_div = 10 * band_k(0);
        sig.ovl_pilot_len = 25;
        sig.rep_profile = 3;
        sig.data_en = 1'b1;
      end
      "l1c": begin
        sig.kind = SIG_TMBOC;
        sig.band = 0;
        sig.code_len = 10230;
        sig.code_div = 10 * band_k(0);
        sig.ovl_pilot_len = 1800;
        sig.rep_profile = 4;
        sig.data_en = 1'b1;
      end
      "l5", "l2bpsk10": begin
        sig.kind = SIG_BPSK10;
        sig.band = name == "l5" ? 1 : 2;
        sig.code_len = 10230;
        sig.code_div = band_k(sig.band);
        sig.ovl_pilot_len = 20;
        sig.ovl_data_len = 10;
        sig.ovl_data_base = 1024;
        sig.rep_profile = 2;
        sig.data_en = 1'b1;
      end
      "l2cm": begin
        sig.kind = SIG_L2CM;
        sig.band = 2;
        sig.code_len = 10230;
        sig.code_div = 20 * band_k(2);
        sig.rep_profile = 5;
        sig.loop_profile = 3;
      end
      "l2ca": begin
        sig.kind = SIG_BPSK1;
        sig.band = 2;
        sig.code_len = 1023;
        sig.code_div = 10 * band_k(2);
        sig.rep_profile = 0;
        sig.loop_profile = 1;
      end
      default: tb_log::fail($sformatf("no signal named %s", name));
    endcase
    return sig;
  endfunction

  static function firmware::loop_profile_t l2cm_loop_profile();
    return firmware::loop_design(firmware::pll_bandwidth(20.0e-3),
                                 firmware::fll_bandwidth(20.0e-3, 1'b0),
                                 firmware::dll_bandwidth(), 20.0e-3,
                                 firmware::code_slope(2.0, 0.25), 1'b1);
  endfunction

  // Add the E1, L1C and L2C profiles
  task setup_signal_profiles();
    rep_profile_t profile;

    // L2 CM Costas loop
    // The gated replica gives a peak of half a CM chip.
    firmware::note_profile(3, l2cm_loop_profile());
    fw.set_loop_profile(3, l2cm_loop_profile());

    // E1 replica profile
    profile = '0;
    profile.early_late.mode = SC_TMUX;
    profile.early_late.boc61_neg = 1'b1;
    profile.prompt.mode = SC_BOC11;
    profile.data.mode = SC_CBOC;
    profile.tm_mask = 33'h1;
    profile.tm_period = 6'd2;
    profile.cboc_v = 4'd10;
    profile.cboc_w = 4'd3;
    profile.tap_early = 7'd8;
    profile.tap_prompt = 7'd12;
    profile.tap_late = 7'd16;
    profile.tap_very_late = 7'd24;
    fw.write_replica_profile(3, profile);

    // L1C replica profile
    profile = '0;
    profile.early_late.mode = SC_TMUX;
    profile.prompt.mode = SC_TMUX;
    profile.data.mode = SC_BOC11;
    profile.tm_mask = 33'h0000_0000 | (33'd1 << 0) | (33'd1 << 4) | (33'd1 << 6) | (33'd1 << 29);
    profile.tm_period = 6'd33;
    profile.tap_early = 7'd8;
    profile.tap_prompt = 7'd12;
    profile.tap_late = 7'd16;
    profile.tap_very_late = 7'd24;
    fw.write_replica_profile(4, profile);

    // L2C CM replica profile
    profile = '0;
    profile.early_late.mode = SC_HALF_GATE;
    profile.prompt.mode = SC_HALF_GATE;
    profile.data.mode = SC_HALF_GATE;
    profile.tm_period = 6'd1;
    profile.tap_early = 7'd10;
    profile.tap_prompt = 7'd20;
    profile.tap_late = 7'd30;
    profile.tap_very_late = 7'd40;
    fw.write_replica_profile(5, profile);

    foreach (prompt_power[p]) prompt_power[p] = 1.0;
    prompt_power[5] = 0.5;
  endtask

  // Reset with early front-end words
  task reset_with_front_end(int unsigned core_cycles = 20);
    env.pins.rst_n = 1'b1;
    env.pins.rst_sample_n = 1'b1;
    #1ps;
    env.pins.rst_n = 1'b0;
    env.pins.rst_sample_n = 1'b0;
    env.pins.time_mark_in = 1'b0;
    env.mem.reset_hold = 1'b1;
    env.axil.idle_pins();
    env.cycles(core_cycles);
    env.pins.rst_n = 1'b1;
    env.mem.reset_hold = 1'b0;
    env.cycles(8);

    // Write the band words
    if (early_writes) begin
      for (int unsigned band = 0; band < env.num_bands; band++) begin
        logic [19:0] page = 20'('h100 * band);
        env.wr(R_BAND_BLANK + page, early_blank[band]);
        for (int unsigned n = 0; n < 2; n++) begin
          env.wr(20'(R_BAND_NOTCH_CTRL + page + 8 * n), early_notch_ctrl[band][n]);
        end
      end
    end

    env.cycles(60);
    @(negedge env.pins.clk_sample);
    env.pins.rst_sample_n = 1'b1;
    env.release_edge = env.pins.sample_edge;
  endtask

  // Give the model the early words
  task mirror_front_end();
    if (!early_writes) return;
    for (int unsigned band = 0; band < env.num_bands; band++) begin
      fw.model_fe_set(int'(band), "band_blank", longint'(early_blank[band]));
      fw.model_fe_set(int'(band), "notch0_ctrl", longint'(early_notch_ctrl[band][0]));
      fw.model_fe_set(int'(band), "notch1_ctrl", longint'(early_notch_ctrl[band][1]));
    end
  endtask

  // Bring up every band
  // Every band stays enabled so that each has AGC windows to compare.
  task signal_bring_up(longint unsigned buffer_bytes = 128 * 1024);
    reset_with_front_end();
    env.align_time();
    fw.bring_up((1 << env.num_bands) - 1);
    mirror_front_end();
    setup_signal_profiles();
    env.dma_start(40'h00_8000_0000, buffer_bytes);
    env.dma_polling = 1'b1;
  endtask

  // Add a signal
  task automatic add_signal(input int unsigned channel, input string name, input int unsigned slot,
                            input real cn0, input real doppler_hz, input real code_phase,
                            input int unsigned ovl_at_gen0 = 0, input bit load_codes = 1'b1);
    signal_t sig = signal_named(name);
    firmware::channel_t ch;
    int sat;
    int unsigned k = band_k(sig.band);

    // Load the codes
    tb_log::check(bbp_model_slot_codes(env.model, int'(slot), int'(sig.code_len), int'(sig.code_len),
                                       int'(sig.ovl_pilot_len), int'(sig.ovl_data_len),
                                       int'(sig.ovl_data_base)) >= 0, "model refused the codes");

    // Satellite in the generator
    sat = bbp_model_sat_add(env.model, int'(sig.band), int'(slot), sig.kind, cn0);
    tb_log::check(sat >= 0, $sformatf("model refused a %s satellite on slot %0d", name, slot));
    tb_log::check(bbp_model_sat_set(env.model, sat, "doppler_hz", doppler_hz) >= 0,
                  "model refused a satellite setting");
    tb_log::check(bbp_model_sat_set(env.model, sat, "code_phase_chips", code_phase) >= 0,
                  "model refused a satellite setting");
    tb_log::check(bbp_model_sat_set(env.model, sat, "ovl_index", real'(ovl_at_gen0)) >= 0,
                  "model refused a satellite setting");
    tb_log::check(bbp_model_sat_set(
                  env.model, sat, "carrier_phase_cycles", real'($urandom_range(999)) / 1000.0) >= 0,
                  "model refused a satellite setting");

    // Channel bookkeeping
    ch.configured = 1'b1;
    ch.band = sig.band;
    ch.slot = slot;
    ch.kind = sig.kind;
    ch.code_len = sig.code_len;
    ch.code_div = sig.code_div;
    ch.rep_profile = sig.rep_profile;
    ch.loop_profile = sig.loop_profile;
    ch.int_periods = 1;
    ch.tap_prompt = fw.tap_prompt_of[sig.rep_profile];
    ch.sat = sat;
    ch.doppler_hz = doppler_hz;
    ch.code_phase = code_phase;
    ch.chips_per_sample = (10.23e6 * real'(k) / real'(sig.code_div)) *
        (1.0 + doppler_hz / (real'(k) * 10.23e6)) / 40.92e6;
    fw.channels[channel] = ch;
    signals[channel] = sig;
    sat_ovl[channel] = ovl_at_gen0;

    if (load_codes) fw.load_codes(slot);
    configure_signal(channel);
    fw.set_corr_records(channel, 1'b1);
  endtask

  // Configure a channel
  task configure_signal(int unsigned channel);
    signal_t sig = signals[channel];
    firmware::channel_t ch = fw.channels[channel];
    logic [19:0] base = fw.page(channel);

    env.wr(base + 20'h000, {
           6'd0,
           1'b1,
           sig.data_en,
           1'b0,
           3'(sig.loop_profile),
           1'b0,
           3'(sig.rep_profile),
           2'd0,
           6'(ch.slot),
           6'd0,
           2'(sig.band)
           });
    env.wr(base + 20'h004, {4'd0, 12'(sig.code_div), 2'd0, 14'(sig.code_len)});
    env.wr(base + 20'h008, {4'd0, 12'(sig.ovl_data_len), 4'd0, 12'(sig.ovl_pilot_len)});
    env.wr(base + 20'h00C, {8'd0, 8'(ch.int_periods), 5'd0, 11'(sig.ovl_data_base)});

    fw.model_channel_set(int'(channel), "band", sig.band);
    fw.model_channel_set(int'(channel), "slot", ch.slot);
    fw.model_channel_set(int'(channel), "code_len", sig.code_len);
    fw.model_channel_set(int'(channel), "data_en", sig.data_en);
    fw.model_channel_set(int'(channel), "ovl_pilot_len", sig.ovl_pilot_len);
    fw.model_channel_set(int'(channel), "ovl_data_len", sig.ovl_data_len);
    fw.model_channel_set(int'(channel), "ovl_data_base", sig.ovl_data_base);
    fw.model_channel_set(int'(channel), "code_div", sig.code_div);
    fw.model_channel_set(int'(channel), "rep_profile", sig.rep_profile);
    fw.model_channel_set(int'(channel), "loop_profile", sig.loop_profile);
    fw.model_channel_set(int'(channel), "int_periods", ch.int_periods);
    fw.model_channel_set(int'(channel), "corr_rec_en", 1);
  endtask

  // Start near the truth
  task automatic start_signal(input int unsigned channel, input longint start_block,
                              input real code_error = 0.05, input real doppler_error = 15.0);
    firmware::channel_t ch = fw.channels[channel];
    signal_t sig = signals[channel];
    real phase = true_code_phase(channel, 4092 * start_block) + code_error;
    real periods = $floor(phase / real'(ch.code_len));
    real in_code = phase - periods * real'(ch.code_len);
    int unsigned chip = int'($floor(in_code));
    longint frac = longint'((in_code - $floor(in_code)) * 281474976710656.0);
    int unsigned ovl = 0;
    logic [1:0] resp;

    if (sig.ovl_pilot_len != 0) begin
      ovl = (int'(periods) + sat_ovl[channel]) % sig.ovl_pilot_len;
    end
    start_periods[channel] = longint'(periods);
    fw.start(channel, start_block, chip, frac, ovl, firmware::fcw_of(
             fw.band_if_hz[ch.band] + ch.doppler_hz + doppler_error), resp);
    tb_log::check(resp == AXI_RESP_OKAY, $sformatf(
                  "start of channel %0d (%s) answered %0d", channel, sig.name, resp));
    expect_result(channel, 1, $sformatf("start of %s at block %0d", sig.name, start_block));
  endtask

  // Start on a given boundary
  // The code phase follows from the start rate of the code-carrier aiding, with the remainder at 0.
  task automatic start_exact(input int unsigned channel, input longint start_block,
                             input longint boundary, input int unsigned ovl_index,
                             input real doppler_error = 0.0);
    firmware::channel_t ch = fw.channels[channel];
    signal_t sig = signals[channel];
    longint fcw = firmware::fcw_of(fw.band_if_hz[ch.band] + ch.doppler_hz + doppler_error);
    logic [53:0] rate_word;
    logic [127:0] rate;
    logic [127:0] period;
    logic [127:0] phase;
    longint span = boundary - 4092 * start_block;
    int unsigned chip;
    longint frac;
    logic [1:0] resp;

    // Place the epoch
    rate_word = (54'(band_k(ch.band)) << 46) + 54'(fcw) - 54'(fw.fcw_if[ch.band]);
    rate = 128'(rate_word);
    period = (128'(sig.code_len) * 128'(sig.code_div)) << 48;
    tb_log::check(span > 0 && 128'(span) * rate < period, $sformatf(
                  "channel %0d: boundary %0d is not within one code period of block %0d",
                  channel,
                  boundary,
                  start_block
                  ));
    phase = (period - 128'(span) * rate + (rate >> 1)) / 128'(sig.code_div);
    chip = int'(phase >> 48);
    frac = longint'(phase[47:0]);

    fw.start(channel, start_block, chip, frac, ovl_index, fcw, resp);
    tb_log::check(resp == AXI_RESP_OKAY, $sformatf(
                  "start of channel %0d (%s) answered %0d", channel, sig.name, resp));
    expect_result(channel, 1, $sformatf("start of %s at block %0d", sig.name, start_block));
  endtask

  // Correlator sums
  static function void record_sum(record_board::record_t record, int unsigned corr,
                                  output real sum_i, output real sum_q);
    logic [127:0] beat = record.beats[1+corr/2];
    int unsigned low = 64 * (corr % 2);
    sum_i = real'($signed(beat[low+:32]));
    sum_q = real'($signed(beat[low+32+:32]));
  endfunction

  static function real record_power(record_board::record_t record, int unsigned corr);
    real sum_i;
    real sum_q;
    record_sum(record, corr, sum_i, sum_q);
    return sum_i * sum_i + sum_q * sum_q;
  endfunction

  // Correlator power over noise
  function real power_over_noise(int unsigned channel, int unsigned corr, real replica_power,
                                 output int unsigned used, input longint after = 0);
    record_board::record_t list[$];
    longint start_sample = 4092 * fw.channels[channel].start_block;
    real power = 0.0;
    real noise = 0.0;
    used = 0;
    check.corr_records(channel, list);
    foreach (list[k]) begin
      if (longint'(list[k].time_stamp) <= start_sample || list[k].flags[3:1] != 3'b000) continue;
      if (longint'(list[k].time_stamp) <= after) continue;
      power += record_power(list[k], corr) / replica_power;
      noise += record_power(list[k], CORR_N);
      used++;
    end
    return noise > 0.0 ? power / noise : 0.0;
  endfunction

  // Check every channel tracks
  // Channels with 1 ms codes are judged after their first 2 ms.
  task check_tracking(int unsigned list[$], longint after = 0);
    foreach (list[k]) begin
      int unsigned channel = list[k];
      real replica_power = prompt_power[fw.channels[channel].rep_profile];
      longint settled = after;
      int unsigned used_all;
      int unsigned used;
      real ratio_all;
      real ratio;

      if (integration_samples(channel) < 41000.0) begin
        longint pulled_in = 4092 * fw.channels[channel].start_block + 2 * 40920;
        if (pulled_in > settled) settled = pulled_in;
      end
      ratio_all = power_over_noise(channel, CORR_P, replica_power, used_all, after);
      ratio = power_over_noise(channel, CORR_P, replica_power, used, settled);
      tb_log::note($sformatf(
                   "channel %0d (%s): prompt %0.1f times the noise correlator over %0d records, %0.1f over all %0d",
                   channel,
                   signals[channel].name,
                   ratio,
                   used,
                   ratio_all,
                   used_all
                   ));
      tb_log::check(used > 0, $sformatf("channel %0d: no clean correlation record", channel));
      tb_log::check(ratio > 3.0, $sformatf(
                    "channel %0d (%s): prompt power only %0.2f times the noise correlator",
                    channel,
                    signals[channel].name,
                    ratio
                    ));
      if (ratio <= 3.0) show_prompt_history(channel);
    end
  endtask

  // Print prompt and noise power
  task show_prompt_history(int unsigned channel);
    record_board::record_t history[$];
    check.corr_records(channel, history);
    foreach (history[k]) begin
      tb_log::note($sformatf("channel %0d at %0d: flags 0x%02h, prompt %0.3g, noise %0.3g", channel,
                             history[k].time_stamp, history[k].flags, record_power(
                             history[k], CORR_P), record_power(history[k], CORR_N)));
    end
  endtask

  // Run the invariants
  task check_list_invariants(int unsigned list[$], int unsigned active_min);
    int unsigned sets;
    int unsigned ranges = 0;
    int unsigned skipped_total = 0;
    invariants_run = 1'b1;
    foreach (list[k]) begin
      int unsigned skipped;
      void'(check.check_tiling(list[k], integration_samples(list[k]), 1'b1));
      ranges += check.check_delta_range(list[k], skipped);
      skipped_total += skipped;
    end
    sets = check.check_common_latch(meas_period_ms, meas_offset_blocks, meas_offset_sample,
                                    active_min);
    tb_log::note($sformatf(
                 "invariants: %0d sets, %0d delta-range steps checked, %0d skipped",
                 sets,
                 ranges,
                 skipped_total
                 ));
    tb_log::check(sets > 0, "no measurement set to check");
    tb_log::check(ranges > 0, "no delta-range step to check");
  endtask

  // Enable the measurements
  task measure_from(longint start_block);
    env.wait_time(4092 * start_block);
    fw.measure(meas_period_ms, meas_offset_blocks, meas_offset_sample);
  endtask

  // Spread channels over slices
  // The large build keeps the diagonal 9 * index for the first eight, and a smaller build wraps the
  // slices while the rounds stay apart.
  function int unsigned spread_channel(int unsigned index);
    if (index >= CH_PER_SLICE) tb_log::fail($sformatf("no spread channel for signal %0d", index));
    return CH_PER_SLICE * (index % env.num_slices) + index % CH_PER_SLICE;
  endfunction

  // Start a list of signals
  task run_signal_list(string names[$], int unsigned min_ms, output int unsigned list[$]);
    longint start_block;
    int unsigned ms = env.duration_ms < min_ms ? min_ms : env.duration_ms;

    signal_bring_up();
    list.delete();
    foreach (names[k]) begin
      int unsigned channel = spread_channel(k);
      signal_t sig = signal_named(names[k]);
      add_signal(channel, names[k], k, signal_cn0, random_doppler(),
                 real'($urandom_range(sig.code_len - 1)) + 0.37,
                 sig.ovl_pilot_len == 0 ? 0 : $urandom_range(sig.ovl_pilot_len - 1));
      list.push_back(channel);
    end
    meas_period_ms = 1;

    start_block = env.time_now() / 4092 + 4;
    tb_log::note($sformatf("starting %0d channels at block %0d", list.size(), start_block));
    foreach (list[k]) start_signal(list[k], start_block, start_code_error);
    measure_from(start_block);

    env.wait_time(3 * 4096);
    report_front_end();
    run_for_ms(ms);
    report_front_end();
    finish_records(1'b0);
    check_list_invariants(list, list.size());
    check_tracking(list);
  endtask

  task sig_l1ca();
    int unsigned list[$];
    string names[$];
    names = '{"l1ca", "l1ca", "l1ca", "l1ca", "l1ca", "l1ca"};
    run_signal_list(names, 2, list);
  endtask

  // E1 pilot and data
  task sig_e1_cboc();
    int unsigned list[$];
    string names[$];
    names = '{"e1", "e1", "e1", "e1"};
    run_signal_list(names, 2, list);
    foreach (list[k]) begin
      int unsigned used;
      real data_ratio;
      data_ratio = power_over_noise(list[k], CORR_DP, 109.0, used);
      tb_log::note($sformatf("channel %0d: data prompt %0.1f times the noise correlator", list[k],
                             data_ratio));
      tb_log::check(data_ratio > 3.0, $sformatf(
                    "channel %0d: CBOC data prompt only %0.2f times the noise correlator",
                    list[k],
                    data_ratio
                    ));
    end
  endtask

  task sig_l1c_tmboc();
    int unsigned list[$];
    string names[$];
    names = '{"l1c", "l1c", "l1c", "l1c"};
    run_signal_list(names, 2, list);
  endtask

  task sig_l5();
    int unsigned list[$];
    string names[$];
    names = '{"l5", "l5", "l5", "l5", "l5", "l5"};
    run_signal_list(names, 2, list);
    check_data_symbols(list, 10);
  endtask

  // Check the data symbol signs
  // The sign stays put only while the replica's data overlay bit follows the generator's.
  task check_data_symbols(int unsigned list[$], int unsigned symbol_epochs, longint after = 0);
    int unsigned pairs = 0;
    int unsigned flips = 0;
    foreach (list[k]) begin
      int unsigned channel = list[k];
      record_board::record_t records[$];
      longint previous_epoch = -1;
      longint previous_symbol = -1;
      bit previous_sign = 1'b0;
      check.corr_records(channel, records);
      foreach (records[j]) begin
        real pilot_i;
        real pilot_q;
        real data_i;
        real data_q;
        longint epoch = longint'(records[j].word1);
        longint symbol = (longint'(sat_ovl[channel]) + start_periods[channel] + epoch - 1) /
            longint'(symbol_epochs);
        bit sign;

        // Skip unclean integrations
        if (records[j].flags[3:0] != 4'd0 || epoch <= after) begin
          previous_epoch = -1;
          continue;
        end
        record_sum(records[j], CORR_P, pilot_i, pilot_q);
        record_sum(records[j], CORR_DP, data_i, data_q);
        sign = data_q * pilot_i - data_i * pilot_q < 0.0;
        if (previous_epoch == epoch - 1 && previous_symbol == symbol) begin
          pairs++;
          if (sign != previous_sign) begin
            flips++;
            tb_log::note($sformatf(
                         "channel %0d: data prompt turned against the pilot at epoch %0d inside a symbol",
                         channel,
                         epoch
                         ));
          end
        end
        previous_epoch = epoch;
        previous_symbol = symbol;
        previous_sign = sign;
      end
    end
    tb_log::note($sformatf("data symbols: %0d record pairs inside a symbol, %0d sign changes", pairs,
                           flips));
    tb_log::check(pairs >= 3 * list.size(), $sformatf(
                  "only %0d record pairs inside a data symbol", pairs));
    tb_log::check(flips == 0, $sformatf(
                  "the data prompt changed sign against the pilot %0d times inside a symbol", flips));
  endtask

  // L2C with CL chips
  task sig_l2();
    int unsigned list[$];
    string names[$];
    if (env.num_bands < 3) begin
      tb_log::fail("this case needs the three-band build");
      return;
    end
    names = '{"l2cm", "l2cm", "l2ca", "l2ca", "l2bpsk10", "l2bpsk10"};
    run_signal_list(names, 2, list);
  endtask

  // Tail of F(2n, 2n)
  // U = F / (1 + F) follows Beta(n, n), whose upper tail at u is the binomial sum of C(2n-1, k) u^k
  // (1-u)^(2n-1-k) over k below n.
  static function real noise_ratio_tail(real ratio, int unsigned n);
    real u = ratio / (1.0 + ratio);
    real log_choose = 0.0;
    real sum = 0.0;
    for (int unsigned k = 0; k < n; k++) begin
      sum += $exp(log_choose + real'(k) * $ln(u) + real'(2 * n - 1 - k) * $ln(1.0 - u));
      log_choose += $ln(real'(2 * n - 1 - k)) - $ln(real'(k + 1));
    end
    return sum;
  endfunction

  // Invert the F tail
  static function real noise_ratio_bound(int unsigned n, real tail);
    real low = 1.0;
    real high = 1000.0;
    if (n == 0) return 0.0;
    for (int unsigned step = 0; step < 60; step++) begin
      real middle = 0.5 * (low + high);
      if (noise_ratio_tail(middle, n) > tail) low = middle;
      else high = middle;
    end
    return high;
  endfunction

  // BOC(6,1) prompt and noise correlator
  task sig_mixed();
    int unsigned list[$];
    string names[$];
    int unsigned used;
    real ratio;
    real noise_total = 0.0;
    int unsigned records = 0;
    real second_moment;
    real bound;

    // Start on the true code phase
    // The BOC(6,1) peak is only 1/12 chip wide and the slow DLL would not remove a start error
    // within the run.
    start_code_error = 0.0;
    signal_cn0 = 50.0;
    names = '{"l1ca", "e1", "l1c", "l5", "l2cm", "l2ca"};
    run_signal_list(names, 2,
                    list);

    // Expect BOC(6,1) power on E1
    ratio = power_over_noise(list[1], CORR_B61, 1.0, used);
    tb_log::note($sformatf("E1 channel: BOC(6,1) prompt %0.2f times the noise correlator", ratio));
    tb_log::check(ratio > 2.0, $sformatf(
                  "E1 channel: BOC(6,1)-only prompt %0.2f times the noise correlator", ratio));

    // Expect noise only on C/A
    // The C/A channel's BOC(6,1) prompt and the noise correlator are sums of independent noise of
    // equal variance, so their ratio over n records follows F(2n, 2n). The E1 and L1C satellites
    // leak in through cross-correlation at about 1% of the noise.
    ratio = power_over_noise(list[0], CORR_B61, 1.0, used);
    bound = noise_ratio_bound(used, 5.0e-5);
    tb_log::note($sformatf(
                 "C/A channel: BOC(6,1) prompt %0.2f times the noise correlator over %0d records, bound %0.2f",
                 ratio,
                 used,
                 bound
                 ));
    tb_log::check(used >= 4 && ratio < bound, $sformatf(
                  "C/A channel: BOC(6,1)-only prompt %0.2f times the noise correlator over %0d records, bound %0.2f",
                  ratio,
                  used,
                  bound
                  ));

    // Expected noise correlator power
    // The noise correlator integrates the wiped samples with a random sign, so its mean power is
    // the sample power times the mean squared table amplitude (964).
    for (int unsigned band = 0; band < env.num_bands; band++) begin
      output_second_moment(band, second_moment);
      foreach (list[k]) begin
        record_board::record_t history[$];
        if (fw.channels[list[k]].band != band) continue;
        check.corr_records(list[k], history);
        for (int j = 1; j < history.size(); j++) begin
          longint length = longint'(history[j].time_stamp) - longint'(history[j-1].time_stamp);
          if (history[j].flags[3:1] != 3'b000) continue;
          noise_total += record_power(history[j], CORR_N) /
              (real'(length) * 964.0 * second_moment);
          records++;
        end
      end
    end
    ratio = records > 0 ? noise_total / real'(records) : 0.0;
    tb_log::note($sformatf(
                 "noise correlator: %0d records, power %0.3f of the prediction from the AGC bins",
                 records,
                 ratio
                 ));
    tb_log::check(records >= 20 && ratio > 0.6 && ratio < 1.4, $sformatf(
                  "noise correlator power %0.3f of the prediction over %0d records", ratio, records
                  ));
  endtask

  // Model requantizer power
  task automatic output_second_moment(input int unsigned band, output real moment);
    logic [31:0] windows;
    real weighted = 0.0;
    real count = 0.0;
    env.rd(20'(R_BAND_AGC_WINDOWS + 'h100 * band), windows);
    for (int j = 0; j < 4; j++) begin
      longint value = bbp_model_fe_stat(env.model, int'(band), longint'(windows) - 1, $sformatf(
                                        "hist%0d", j));
      tb_log::check(value >= 0, $sformatf("band %0d: model has no AGC window %0d", band,
                                          windows - 1));
      weighted += real'(j * j) * real'(value);
      count += real'(value);
    end
    moment = count > 0.0 ? 2.0 * weighted / count : 0.0;
  endtask

  // Epoch on a secondary wrap
  task automatic place_epoch(input int unsigned channel_band, input string name,
                             input real doppler_hz, input longint epoch_time, output real phase,
                             output int unsigned ovl_at_gen0);
    signal_t sig = signal_named(name);
    int unsigned k = band_k(channel_band);
    real rate = (10.23e6 * real'(k) / real'(sig.code_div)) * (1.0 + doppler_hz / (real'(k) * 10.23e6)) /
        40.92e6;
    longint epochs;
    phase = phase_for_epoch(channel_band, sig.code_len, sig.code_div, doppler_hz, epoch_time);
    epochs = longint'($floor((phase + rate * real'(epoch_time - env.time_of_gen0)) /
                             real'(sig.code_len) + 0.5));
    ovl_at_gen0 = 0;
    if (sig.ovl_pilot_len != 0) begin
      ovl_at_gen0 = int'((longint'(sig.ovl_pilot_len) - epochs % longint'(sig.ovl_pilot_len)) %
                         longint'(sig.ovl_pilot_len));
    end
  endtask

  // Record at a latch
  function bit find_latch(int unsigned channel, longint latch, output record_board::record_t found);
    foreach (env.board.history[k]) begin
      if (env.board.history[k].beats[0][7:0] == REC_MEAS_CHANNEL &&
          env.board.history[k].channel == channel && longint'(env.board.history[k].time_stamp) == latch) begin
        found = env.board.history[k];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Rollovers at a block edge
  task corner_rollover();
    string names[$] = '{"e1", "l5", "l5", "l5", "e1", "l5", "l1ca"};
    longint offsets[$];
    longint boundaries[$];
    int unsigned list[$];
    longint start_block;
    longint target_block;
    longint latch;
    int unsigned ms = env.duration_ms < 2 ? 2 : env.duration_ms;

    signal_bring_up();

    // Boundary offsets
    offsets = '{0, 0, -1, 2, 11, 1500, 0};
    target_block = env.time_now() / 4092 + 16;
    start_block = target_block - 6;
    latch = 4092 * target_block;
    foreach (names[k]) begin
      int unsigned channel = spread_channel(k);
      signal_t sig = signal_named(names[k]);
      real doppler = random_doppler();
      real phase;
      int unsigned ovl_at_gen0;
      longint boundary = latch + offsets[k];
      place_epoch(sig.band, names[k], doppler, boundary, phase, ovl_at_gen0);
      add_signal(channel, names[k], k, 45.0, doppler, phase, ovl_at_gen0);
      list.push_back(channel);
      boundaries.push_back(boundary);
    end

    // Latch on the block start
    meas_period_ms = 1;
    meas_offset_blocks = 32'(target_block % 10);
    meas_offset_sample = 0;
    tb_log::check(env.time_now() < 4092 * (start_block - 2), $sformatf(
                  "set-up ran past block %0d", start_block - 2));
    tb_log::note($sformatf(
                 "starting %0d channels at block %0d, first boundaries around block %0d",
                 list.size(),
                 start_block,
                 target_block
                 ));
    foreach (list[k]) begin
      signal_t sig = signals[list[k]];
      start_exact(list[k], start_block, boundaries[k], sig.ovl_pilot_len == 0 ? 0 :
                  sig.ovl_pilot_len - 1);
    end
    measure_from(start_block);

    run_for_ms(ms);
    finish_records(1'b0);
    check_list_invariants(list, list.size());
    check_tracking(list);

    // Check the first dumps
    foreach (list[k]) begin
      record_board::record_t history[$];
      check.corr_records(list[k], history);
      if (history.size() == 0) begin
        tb_log::fail($sformatf("channel %0d: no correlation record", list[k]));
        continue;
      end
      tb_log::check(
          longint'(history[0].time_stamp) == boundaries[k] && history[0].word1 == 32'd1 &&
                    history[0].flags[0], $sformatf(
          "channel %0d (%s): first dump at %0d with epoch %0d and flags 0x%02h, expected %0d, 1, start",
          list[k],
          signals[list[k]].name,
          history[0].time_stamp,
          history[0].word1,
          history[0].flags,
          boundaries[k]
          ));
    end

    // Check the latch snapshot
    foreach (list[k]) begin
      record_board::record_t snapshot;
      signal_t sig = signals[list[k]];
      int unsigned tap = fw.channels[list[k]].tap_prompt;
      bit epoch_seen = boundaries[k] - longint'(tap) <= latch - longint'(tap);
      int unsigned ovl_expected = sig.ovl_pilot_len == 0 ? 0 : epoch_seen ? 0 :
          sig.ovl_pilot_len - 1;
      if (!find_latch(list[k], latch, snapshot)) begin
        tb_log::fail($sformatf("channel %0d: no measurement record at %0d", list[k], latch));
        continue;
      end
      tb_log::check(
          snapshot.beats[2][127:96] == 32'(epoch_seen) && snapshot.beats[2][74:64] == 11'(ovl_expected),
          $sformatf(
          "channel %0d: latch at %0d shows epoch %0d and overlay index %0d, expected %0d and %0d",
          list[k],
          latch,
          snapshot.beats[2][127:96],
          snapshot.beats[2][74:64],
          epoch_seen,
          ovl_expected
          ));
    end
  endtask

  // Zero-Doppler channel
  typedef struct {
    real                     doppler_hz;
    real                     rate_hz_s;
    real                     phase_cycles;
    real                     start_hz;
    real                     cn0_dbhz;
    real                     period_s;
    bit                      costas;
    bit                      aided_only;
    firmware::loop_profile_t profile;
  } zero_channel_t;

  // Loop gain in Hz per cycle
  static function real loop_gain_hz(int coefficient, int unsigned shift);
    return real'(coefficient) * (2.0 ** shift) * 40.92e6 / 281474976710656.0;
  endfunction

  // Fold a phase
  static function real fold_cycles(real phase, bit costas);
    real span = costas ? 0.5 : 1.0;
    real shifted = phase + 0.5 * span;
    return shifted - span * $floor(shifted / span) - 0.5 * span;
  endfunction

  // Predict the carrier words
  // The truth over integration k follows the Doppler and its rate from the start, and the start
  // residual makes the first discriminator equal the measured one.
  static function void loop_prediction(
      input firmware::loop_profile_t lp, input real period, input bit costas,
      input int unsigned count, input real first_phase, input real doppler_hz, input real rate,
      input real start_hz, output real words[$], output real phases[$]);
    real proportional = loop_gain_hz(lp.c_pll_p, lp.s_pll_p);
    real integral = loop_gain_hz(lp.c_pll_i, lp.s_pll_i);
    real frequency = loop_gain_hz(lp.c_fll, lp.s_fll);
    real nco = 0.0;
    real filter = start_hz;
    real offset = 0.0;
    real previous = 0.0;
    real pending[$];
    words.delete();
    phases.delete();
    pending.push_back(start_hz);
    pending.push_back(start_hz);
    for (int unsigned k = 0; k < count; k++) begin
      real t0 = real'(k) * period;
      real t1 = t0 + period;
      real word = pending[k];
      real truth = doppler_hz * 0.5 * (t0 + t1) + rate * (t0 * t0 + t0 * t1 + t1 * t1) / 6.0;
      real error = truth - (nco + 0.5 * word * period);
      real ph;
      real dph;
      if (k == 0) offset = first_phase - error;
      error += offset;
      ph = fold_cycles(error, costas);
      dph = k == 0 ? 0.0 : fold_cycles(error - previous, costas);
      previous = error;
      filter += integral * ph + frequency * dph;
      pending.push_back(filter + proportional * ph);
      words.push_back(word);
      phases.push_back(nco);
      nco += word * period;
    end
  endfunction

  // Loop impulse response
  // The root sum of squares gives the word's noise and the sum of magnitudes bounds its excursion.
  static function void loop_spread(input firmware::loop_profile_t lp, input real period,
                                   output real rss, output real total);
    real proportional = loop_gain_hz(lp.c_pll_p, lp.s_pll_p);
    real integral = loop_gain_hz(lp.c_pll_i, lp.s_pll_i);
    real frequency = loop_gain_hz(lp.c_fll, lp.s_fll);
    real nco = 0.0;
    real filter = 0.0;
    real previous = 0.0;
    real pending[$];
    int unsigned steps = int'(4.0 / period);
    rss   = 0.0;
    total = 0.0;
    pending.push_back(0.0);
    pending.push_back(0.0);
    for (int unsigned k = 0; k < steps; k++) begin
      real word = pending[k];
      real error = (k == 0 ? 1.0 : 0.0) - (nco + 0.5 * word * period);
      filter += integral * error + frequency * (error - previous);
      previous = error;
      pending.push_back(filter + proportional * error);
      rss += word * word;
      total += word < 0.0 ? -word : word;
      nco += word * period;
    end
    rss = $sqrt(rss);
  endfunction

  // Snapshot records
  function void zero_latches(int unsigned channel, ref record_board::record_t list[$]);
    list.delete();
    foreach (env.board.history[k]) begin
      record_board::record_t r = env.board.history[k];
      if (r.beats[0][7:0] == REC_MEAS_CHANNEL && r.channel == channel && r.beats[0][51:48] != 0 &&
          !r.beats[0][24])
        list.push_back(r);
    end
    list.sort() with (item.time_stamp);
  endfunction

  // Snapshot carrier phase
  static function logic signed [127:0] snapshot_carrier(record_board::record_t r);
    return {{48{r.beats[1][79]}}, r.beats[1][79:0]};
  endfunction

  // Snapshot code phase
  static function logic signed [127:0] snapshot_code(record_board::record_t r,
                                                     int unsigned code_len);
    logic signed [127:0] epochs = 128'(r.beats[2][127:96]);
    logic signed [127:0] chip = 128'(r.beats[2][61:48]);
    return ((epochs * 128'(code_len) + chip) <<< 48) + 128'(r.beats[2][47:0]);
  endfunction

  // Check a zero-Doppler channel
  task automatic check_zero_channel(input int unsigned channel, input zero_channel_t zero);
    record_board::record_t corr[$];
    record_board::record_t latches[$];
    longint start_sample = 4092 * fw.channels[channel].start_block;
    real per_integration = zero.period_s * 40.92e6;
    real first_i;
    real first_q;
    real first_phase;
    real words[$];
    real phases[$];
    real rss;
    real total;
    real sigma_disc;
    real sigma;
    real quantization;
    real bound;
    real worst_word = 0.0;
    real worst_phase = 0.0;
    real reference_residual = 0.0;
    int unsigned count;
    int unsigned negative = 0;
    int unsigned positive = 0;
    int unsigned locked = 0;
    int unsigned slips = 0;
    int unsigned aided = 0;
    logic signed [127:0] worst_excess = 0;
    longint change_at = -1;
    bit last_negative = 1'b0;

    // Measured first discriminator
    check.corr_records(channel, corr);
    zero_latches(channel, latches);
    if (corr.size() == 0 || latches.size() < 4) begin
      tb_log::fail($sformatf(
                   "channel %0d: %0d correlation and %0d measurement records",
                   channel,
                   corr.size(),
                   latches.size()
                   ));
      return;
    end
    record_sum(corr[0], CORR_P, first_i, first_q);
    first_phase = fold_cycles($atan2(first_q, first_i) / (2.0 * 3.14159265358979), zero.costas);
    tb_log::note($sformatf(
                 "channel %0d: first prompt phase %0.4f cycles, start residual set to %0.4f",
                 channel,
                 first_phase,
                 zero.phase_cycles
                 ));

    // Predicted words over the run
    count = int'((longint'(latches[latches.size()-1].time_stamp) - start_sample) /
                 longint'(per_integration)) + 1;
    loop_prediction(zero.profile, zero.period_s, zero.costas, count, first_phase, zero.doppler_hz,
                    zero.rate_hz_s, zero.start_hz, words, phases);

    // Bound the carrier word
    // Discriminator noise from the C/N0, less 2 dB for the 3-bit samples and the AGC, gives 5 sigma
    // through the impulse response. The wipe-off table adds at most 1/128 cycle, bounded by the
    // response's sum of magnitudes.
    loop_spread(zero.profile, zero.period_s, rss, total);
    sigma_disc = $sqrt(1.0 / (2.0 * zero.period_s * 10.0 ** ((zero.cn0_dbhz - 2.0) / 10.0))) /
        (2.0 * 3.14159265358979);
    sigma = sigma_disc * rss;
    quantization = total / 128.0;
    bound = 5.0 * sigma + quantization + 0.1;
    tb_log::note($sformatf(
                 "channel %0d: word noise %0.2f Hz, table bound %0.2f Hz, word bound %0.2f Hz",
                 channel,
                 sigma,
                 quantization,
                 bound
                 ));

    foreach (latches[j]) begin
      record_board::record_t r = latches[j];
      longint offset = longint'(r.time_stamp) - start_sample;
      int unsigned k = int'(offset / longint'(per_integration));
      real t = real'(offset) / 40.92e6;
      logic signed [47:0] fcw = r.beats[1][127:80];
      real word_hz = real'(fcw) * 40.92e6 / 281474976710656.0;
      real nco = real'(snapshot_carrier(r)) / 281474976710656.0;
      real predicted_nco = phases[k] + words[k] * (t - real'(k) * zero.period_s);
      real truth = zero.doppler_hz * t + 0.5 * zero.rate_hz_s * t * t;
      real residual = truth - nco;
      real predicted_residual = truth - predicted_nco;
      real deviation;

      // Word against the prediction
      deviation = word_hz - words[k];
      if ((deviation < 0.0 ? -deviation : deviation) > worst_word) begin
        worst_word = deviation < 0.0 ? -deviation : deviation;
      end
      tb_log::check((deviation < 0.0 ? -deviation : deviation) <= bound, $sformatf(
                    "channel %0d at %0d: carrier word %0.2f Hz, predicted %0.2f Hz, bound %0.2f Hz",
                    channel,
                    r.time_stamp,
                    word_hz,
                    words[k],
                    bound
                    ));

      // Allow a half-cycle slip
      if (j == 0) reference_residual = residual - predicted_residual;
      deviation = residual - predicted_residual - reference_residual;
      if ((deviation < 0.0 ? -deviation : deviation) > worst_phase) begin
        worst_phase = deviation < 0.0 ? -deviation : deviation;
      end
      tb_log::check((deviation < 0.0 ? -deviation : deviation) < 0.125, $sformatf(
                    "channel %0d at %0d: NCO phase %0.3f cycles off the truth's course",
                    channel,
                    r.time_stamp,
                    deviation
                    ));
      if (r.beats[0][29]) slips++;
      if (r.beats[0][26]) locked++;

      // Signs on the start word
      if (k >= 2) begin
        if (fcw < 0) negative++;
        else positive++;
        if (negative + positive > 1 && (fcw < 0) != last_negative && change_at < 0) begin
          change_at = longint'(r.time_stamp);
        end
        last_negative = fcw < 0;
      end

      // Check the aiding
      // D times the code NCO's advance equals the nominal advance plus the carrier NCO's, up to the
      // remainder accumulator, which stays below D.
      if (zero.aided_only && j > 0) begin
        record_board::record_t previous = latches[j-1];
        longint samples = longint'(r.time_stamp) - longint'(previous.time_stamp);
        int unsigned tap = fw.channels[channel].tap_prompt;
        int unsigned divider = fw.channels[channel].code_div;
        logic signed [47:0] fcw_before = previous.beats[1][127:80];
        logic signed [127:0] carrier_now = snapshot_carrier(r) - 128'(tap) * 128'(fcw);
        logic signed [127:0] carrier_before = snapshot_carrier(previous);
        logic signed [127:0] code_now = snapshot_code(r, fw.channels[channel].code_len);
        logic signed [127:0] code_before = snapshot_code(previous, fw.channels[channel].code_len);
        logic signed [127:0] excess;
        carrier_before -= 128'(tap) * 128'(fcw_before);
        excess = 128'(divider) * (code_now - code_before) -
            128'(samples) * (128'(band_k(0)) <<< 46) - (carrier_now - carrier_before);
        tb_log::check((excess < 0 ? -excess : excess) < 128'(divider), $sformatf(
                      "channel %0d at %0d: code advance off the aiding by %0d / %0d chip",
                      channel,
                      r.time_stamp,
                      excess,
                      divider
                      ));
        if ((excess < 0 ? -excess : excess) > worst_excess) begin
          worst_excess = excess < 0 ? -excess : excess;
        end
        aided++;
      end
    end

    tb_log::note($sformatf(
                 "channel %0d: %0d latches, word within %0.2f Hz of the prediction, NCO phase within %0.3f cycles, %0d in phase lock, %0d with a slip",
                 channel,
                 latches.size(),
                 worst_word,
                 worst_phase,
                 locked,
                 slips
                 ));
    tb_log::note($sformatf(
                 "channel %0d: carrier word negative at %0d latches and positive at %0d, first change at %0d",
                 channel,
                 negative,
                 positive,
                 change_at
                 ));
    tb_log::check(slips == 0, $sformatf("channel %0d: slip flag at %0d latches", channel, slips));

    // Check the zero crossings
    if (zero.aided_only) begin
      tb_log::note($sformatf(
                   "channel %0d: code advance within %0d / %0d chip of the aiding over %0d latch pairs",
                   channel,
                   worst_excess,
                   fw.channels[channel].code_div,
                   aided
                   ));
      tb_log::check(negative >= 3 && positive >= 3, $sformatf(
                    "channel %0d: carrier word negative at %0d latches and positive at %0d",
                    channel,
                    negative,
                    positive
                    ));
      tb_log::check(aided >= 10, $sformatf(
                    "channel %0d: only %0d latch pairs checked against the aiding", channel, aided
                    ));
    end
  endtask

  // Doppler through zero
  // Two C/A channels ramp at 500 Hz/s through zero on a 40 Hz Costas loop with the DLL off, so
  // their code runs on the aiding alone. Two more channels sit at 0 Hz.
  task corner_doppler_zero();
    string names[$] = '{"l1ca", "l1ca", "l1ca", "e1"};
    real rates[$] = '{500.0, -500.0, 0.0, 0.0};
    real cn0s[$] = '{55.0, 55.0, 50.0, 50.0};
    real crossing_s = 12.0e-3;
    zero_channel_t zeros[$];
    int unsigned start_ovl[$];
    int unsigned list[$];
    longint start_block;
    real start_seconds;
    firmware::loop_profile_t ramp_profile;
    int unsigned ms = env.duration_ms < 16 ? 16 : env.duration_ms;

    signal_bring_up();
    tb_log::note("band 0 at zero IF");
    fw.band_if_hz[0] = 0.0;
    fw.set_fcw_if(0, 0);
    fw.model_band_set(0, "if_hz", 0.0);

    // Wide Costas loop, no DLL
    ramp_profile =
        firmware::loop_design(40.0, 0.0, 0.0, 1.0e-3, firmware::code_slope(1.0, 0.5), 1'b1);
    firmware::note_profile(2, ramp_profile);
    fw.set_loop_profile(2, ramp_profile);

    // Start half a chip in
    start_block   = env.time_now() / 4092 + 12;
    start_seconds = real'(4092 * start_block - env.time_of_gen0) / 40.92e6;
    foreach (names[k]) begin
      int unsigned channel = spread_channel(k);
      signal_t sig = signal_named(names[k]);
      zero_channel_t zero;
      real at_gen0;
      real range;
      real advance;
      real code_phase;
      real carrier_phase;
      real proportional;
      real integral;
      longint epochs;

      zero.rate_hz_s = rates[k];
      zero.doppler_hz = -rates[k] * crossing_s;
      zero.aided_only = rates[k] != 0.0;
      zero.profile = zero.aided_only ? ramp_profile :
          sig.loop_profile == 1 ? firmware::costas_profile() : firmware::tracking_profile();
      zero.costas = zero.profile.mode == 1;
      zero.period_s = real'(sig.code_len) * real'(sig.code_div) / (10.23e6 * real'(band_k(0)));
      zero.cn0_dbhz = cn0s[k];

      // E1 prompt power share
      if (sig.kind == SIG_CBOC) zero.cn0_dbhz += 10.0 * $log10(0.5 * 10.0 / 11.0);

      // Start in steady state
      // The start phase error makes the integral term follow the ramp, and the start word lies
      // below the Doppler by the proportional term.
      proportional = loop_gain_hz(zero.profile.c_pll_p, zero.profile.s_pll_p);
      integral = loop_gain_hz(zero.profile.c_pll_i, zero.profile.s_pll_i);
      zero.phase_cycles = rates[k] * zero.period_s / integral;
      zero.start_hz = zero.doppler_hz - proportional * zero.phase_cycles;

      at_gen0 = zero.doppler_hz - rates[k] * start_seconds;
      range = at_gen0 * start_seconds + 0.5 * rates[k] * start_seconds * start_seconds;
      advance = 10.23e6 * real'(band_k(0)) / real'(sig.code_div) * start_seconds +
          range / real'(sig.code_div);
      code_phase = 0.5 - advance;
      code_phase -= real'(sig.code_len) * $floor(code_phase / real'(sig.code_len));
      carrier_phase = zero.phase_cycles - range;
      carrier_phase -= $floor(carrier_phase);
      add_signal(channel, names[k], k, cn0s[k], at_gen0, code_phase, 0);
      tb_log::check(bbp_model_sat_set(
                    env.model, fw.channels[channel].sat, "doppler_rate_hz_s", rates[k]) >= 0,
                    "model refused a Doppler rate");
      tb_log::check(bbp_model_sat_set(
                    env.model, fw.channels[channel].sat, "carrier_phase_cycles", carrier_phase
                    ) >= 0, "model refused a carrier phase");
      if (zero.aided_only) begin
        signals[channel].loop_profile = 2;
        fw.channels[channel].loop_profile = 2;
        configure_signal(channel);
      end
      fw.channels[channel].doppler_hz = zero.doppler_hz;
      epochs = longint'($floor((code_phase + advance) / real'(sig.code_len)));
      start_ovl.push_back(sig.ovl_pilot_len == 0 ? 0 : int'(epochs % longint'(sig.ovl_pilot_len)));
      zeros.push_back(zero);
      list.push_back(channel);
      tb_log::note($sformatf(
                   "channel %0d (%s): %0.1f Hz at the start, %0.0f Hz/s, start word %0.2f Hz, residual %0.3f cycles",
                   channel,
                   names[k],
                   zero.doppler_hz,
                   rates[k],
                   zero.start_hz,
                   zero.phase_cycles
                   ));
    end

    // Latch mid-millisecond
    meas_period_ms = 1;
    meas_offset_blocks = 32'((start_block + 5) % 10);
    meas_offset_sample = 0;
    tb_log::check(env.time_now() < 4092 * (start_block - 2), $sformatf(
                  "set-up ran past block %0d", start_block - 2));
    foreach (list[k]) begin
      logic [1:0] resp;
      fw.start(list[k], start_block, 0, 64'd1 << 47, start_ovl[k], firmware::fcw_of(
               zeros[k].start_hz), resp);
      tb_log::check(resp == AXI_RESP_OKAY, $sformatf(
                    "start of channel %0d answered %0d", list[k], resp));
      expect_result(list[k], 1, $sformatf("start at block %0d", start_block));
    end
    measure_from(start_block);

    run_for_ms(ms);
    finish_records(1'b0);
    check_list_invariants(list, list.size());
    check_tracking(list);
    foreach (list[k]) check_zero_channel(list[k], zeros[k]);
  endtask

  // Compare BAND_BLANKED
  task check_blanked(int unsigned band, longint at_least);
    logic [31:0] windows_before;
    logic [31:0] windows_after;
    logic [31:0] blanked;
    longint window_end;
    for (int attempt = 0; attempt < 3; attempt++) begin
      env.rd(20'(R_BAND_AGC_WINDOWS + 'h100 * band), windows_before);
      env.rd(20'(R_BAND_BLANKED + 'h100 * band), blanked);
      env.rd(20'(R_BAND_AGC_WINDOWS + 'h100 * band), windows_after);
      if (windows_before == windows_after) break;
    end
    window_end = bbp_model_fe_stat(env.model, int'(band), longint'(windows_after) - 1, "blanked");
    tb_log::note($sformatf("band %0d: %0d samples blanked, %0d at the end of window %0d", band,
                           blanked, window_end, windows_after - 1));
    tb_log::check(windows_before == windows_after && window_end >= 0 && longint'(blanked) >= window_end &&
                  longint'(blanked) <= window_end + 4096, $sformatf(
                  "band %0d: BAND_BLANKED %0d, model %0d at the end of window %0d",
                  band,
                  blanked,
                  window_end,
                  windows_after - 1
                  ));
    tb_log::check(longint'(blanked) >= at_least, $sformatf(
                  "band %0d: only %0d samples blanked, the pulses give at least %0d",
                  band,
                  blanked,
                  at_least
                  ));
  endtask

  // Pulse bursts across blocks
  task corner_blank_block();
    string names[$] = '{"l1ca", "l1ca", "e1", "l1ca", "l5", "l5", "l5"};
    longint pulse_first[2];
    longint pulse_period[2] = '{4092 * 7, 4092 * 11};
    longint pulse_width[2] = '{250, 90};
    longint pulse_lead[2] = '{120, 30};
    int unsigned list[$];
    longint start_block;
    int unsigned ms = env.duration_ms < 2 ? 2 : env.duration_ms;

    // Blank with a hold of 24
    early_writes = 1'b1;
    for (int unsigned band = 0; band < MAX_BANDS; band++) begin
      early_blank[band] = band < 2 ? 32'h0000_1808 : 32'd0;
      early_notch_ctrl[band][0] = 32'h000A_0500;
      early_notch_ctrl[band][1] = 32'h000A_0500;
    end
    signal_bring_up();

    foreach (names[k]) begin
      signal_t sig = signal_named(names[k]);
      add_signal(spread_channel(k), names[k], k, 45.0, random_doppler(), real'($urandom_range(
                 sig.code_len - 1)) + 0.43, 0);
      list.push_back(spread_channel(k));
    end

    // Place the bursts
    start_block = env.time_now() / 4092 + 4;
    for (int unsigned band = 0; band < 2; band++) begin
      pulse_first[band] = 4092 * (start_block + 3 + band) - pulse_lead[band];
      fw.model_band_set(int'(band), "pulse_first", real'(pulse_first[band] - env.time_of_gen0));
      fw.model_band_set(int'(band), "pulse_period", real'(pulse_period[band]));
      fw.model_band_set(int'(band), "pulse_width", real'(pulse_width[band]));
      fw.model_band_set(int'(band), "pulse_amp", 14.0);
      tb_log::note($sformatf("band %0d: bursts of %0d samples from time index %0d every %0d",
                             band, pulse_width[band], pulse_first[band], pulse_period[band]));
    end

    meas_period_ms = 1;
    foreach (list[k]) start_signal(list[k], start_block);
    measure_from(start_block);

    env.wait_time(3 * 4096);
    report_front_end();
    run_for_ms(ms);
    report_front_end();
    for (int unsigned band = 0; band < 2; band++) begin
      longint bursts = (env.time_now() - 4092 - pulse_first[band]) / pulse_period[band];
      check_blanked(band, bursts * pulse_width[band] / 2);
    end
    finish_records(1'b0);
    check_list_invariants(list, list.size());
    check_tracking(list);
  endtask

  // Two tones, two notches
  task corner_jammer();
    string names[$] = '{"l1ca", "l1ca", "l1ca", "e1", "l1ca"};
    real tone_hz[2] = '{3.3e6, -1.9e6};
    int unsigned list[$];
    longint start_block;
    bit [1:0] tone_found;
    int unsigned ms = env.duration_ms < 2 ? 2 : env.duration_ms;

    early_writes = 1'b1;
    for (int unsigned band = 0; band < MAX_BANDS; band++) begin
      early_blank[band] = 32'd0;
      early_notch_ctrl[band][0] = band == 0 ? 32'h000A_0501 : 32'h000A_0500;
      early_notch_ctrl[band][1] = band == 0 ? 32'h000A_0501 : 32'h000A_0500;
    end
    signal_bring_up();
    fw.model_band_set(0, "jammer_hz", tone_hz[0]);
    fw.model_band_set(0, "jammer_amp", 3.5);
    fw.model_band_set(0, "jammer2_hz", tone_hz[1]);
    fw.model_band_set(0, "jammer2_amp", 2.5);
    tb_log::note("tones of 3.5 and 2.5 LSB at 3.3 MHz and -1.9 MHz on band 0");

    foreach (names[k]) begin
      signal_t sig = signal_named(names[k]);
      add_signal(spread_channel(k), names[k], k, 45.0, random_doppler(), real'($urandom_range(
                 sig.code_len - 1)) + 0.71, 0);
      list.push_back(spread_channel(k));
    end
    meas_period_ms = 1;
    start_block = env.time_now() / 4092 + 4;
    foreach (list[k]) start_signal(list[k], start_block);
    measure_from(start_block);

    env.wait_time(3 * 4096);
    report_front_end();
    run_for_ms(ms);
    report_front_end();

    // Check the notch zeros
    tone_found = '0;
    for (int unsigned n = 0; n < 2; n++) begin
      logic [31:0] zero;
      logic [31:0] ctrl;
      real angle;
      real hz;
      env.rd(20'(R_BAND_NOTCH_ZERO + 8 * n), zero);
      env.rd(20'(R_BAND_NOTCH_CTRL + 8 * n), ctrl);
      angle = $atan2(real'($signed(zero[31:16])), real'($signed(zero[15:0])));
      hz = 40.92e6 * angle / (2.0 * 3.141592653589793);
      tb_log::note($sformatf("notch %0d: zero 0x%08h, %0.0f Hz, LOCK %0b", n, zero, hz, ctrl[24]));
      for (int t = 0; t < 2; t++) begin
        if (hz > tone_hz[t] - 100.0e3 && hz < tone_hz[t] + 100.0e3) tone_found[t] = 1'b1;
      end
    end
    tb_log::check(tone_found == 2'b11, $sformatf(
                  "the notch zeros cover tones %b of the two", tone_found));

    finish_records(1'b0);
    check_list_invariants(list, list.size());
    check_tracking(list);
  endtask

  // Flag breaks per integration
  task check_list_breaks(int unsigned list[$]);
    foreach (list[c]) begin
      record_board::record_t history[$];
      int unsigned flagged = 0;
      check.corr_records(list[c], history);
      for (int k = 1; k < history.size(); k++) begin
        bit holds_break = 1'b0;
        foreach (env.breaks[b]) begin
          if (env.breaks[b] >= longint'(history[k-1].time_stamp) &&
              env.breaks[b] < longint'(history[k].time_stamp)) begin
            holds_break = 1'b1;
          end
        end
        tb_log::check(history[k].flags[2] == holds_break, $sformatf(
                      "channel %0d: integration %0d to %0d has flag %0b, holds a break %0b",
                      list[c],
                      history[k-1].time_stamp,
                      history[k].time_stamp,
                      history[k].flags[2],
                      holds_break
                      ));
        if (history[k].flags[2]) flagged++;
      end
      tb_log::check(flagged > 0, $sformatf("channel %0d: no integration flagged", list[c]));
    end
  endtask

  // Three breaks in one block
  task corner_three_breaks();
    string names[$] = '{"l1ca", "l1ca", "l1ca", "l1ca", "l5"};
    longint epoch_offsets[$] = '{300, 1300, 2500, 3700, 2300};
    longint break_offsets[3] = '{800, 1800, 3100};
    int unsigned list[$];
    longint start_block;
    longint target_block;
    logic [31:0] data;
    int unsigned ms = env.duration_ms < 2 ? 2 : env.duration_ms;

    signal_bring_up();
    start_block = env.time_now() / 4092 + 8;
    target_block = start_block + 30;
    foreach (names[k]) begin
      signal_t sig = signal_named(names[k]);
      real doppler = real'(int'($urandom_range(400)) - 200);
      real phase;
      int unsigned ovl_at_gen0;
      place_epoch(sig.band, names[k], doppler, 4092 * target_block + epoch_offsets[k], phase,
                  ovl_at_gen0);
      add_signal(spread_channel(k), names[k], k, 45.0, doppler, phase, ovl_at_gen0);
      list.push_back(spread_channel(k));
    end
    meas_period_ms = 1;
    tb_log::check(env.time_now() < 4092 * (start_block - 2), $sformatf(
                  "set-up ran past block %0d", start_block - 2));
    foreach (list[k]) start_signal(list[k], start_block);
    measure_from(start_block);

    // Break the stream
    foreach (break_offsets[b]) begin
      env.wait_time(4092 * target_block + break_offsets[b]);
      tb_log::note($sformatf("sample-domain break %0d near time index %0d", b,
                             4092 * target_block + break_offsets[b]));
      env.sample_break($urandom_range(8), 2);
      env.resync_after_break();
    end
    foreach (env.breaks[b]) begin
      tb_log::check(env.breaks[b] / 4092 == target_block, $sformatf(
                    "break %0d at time index %0d is outside block %0d", b, env.breaks[b],
                    target_block));
    end
    env.rd(R_MEAS_STATUS, data);
    tb_log::check(data[MEAS_DISC], "STATUS.DISC not set after the breaks");
    env.wr(R_MEAS_STATUS, 32'(1 << MEAS_DISC));

    run_for_ms(ms);
    finish_records(1'b0);
    expect_value(R_SP_DISCONTINUITIES, 32'd3, "SP_DISCONTINUITIES");

    // Check the boundary places
    for (int k = 0; k < 4; k++) begin
      record_board::record_t history[$];
      longint low = k == 0 ? 4092 * target_block : env.breaks[k-1];
      longint high = k == 3 ? 4092 * (target_block + 1) : env.breaks[k];
      bit seen = 1'b0;
      check.corr_records(list[k], history);
      foreach (history[j]) begin
        if (longint'(history[j].time_stamp) > low && longint'(history[j].time_stamp) <= high) begin
          seen = 1'b1;
        end
      end
      tb_log::check(seen, $sformatf(
                    "channel %0d has no boundary between time indices %0d and %0d", list[k], low,
                    high));
    end
    check_list_breaks(list);
    check_list_invariants(list, list.size());
  endtask

  // Sample clock 100 ppm off
  task corner_drift();
    string names[$] = '{"l1ca", "e1", "l1ca", "l5", "l5", "l2cm"};
    real scales[2] = '{1.0 / (1.0 + 100.0e-6), 1.0 / (1.0 - 100.0e-6)};
    int unsigned phase_ms = env.duration_ms < 12 ? 3 : (env.duration_ms - 6) / 2;
    int unsigned list[$];
    longint start_block;
    logic [31:0] data;

    signal_bring_up();
    foreach (names[k]) begin
      signal_t sig = signal_named(names[k]);
      if (sig.band >= env.num_bands) continue;
      add_signal(spread_channel(k), names[k], k, 45.0, random_doppler(), real'($urandom_range(
                 sig.code_len - 1)) + 0.59, 0);
      list.push_back(spread_channel(k));
    end
    meas_period_ms = 1;
    start_block = env.time_now() / 4092 + 4;
    foreach (list[k]) start_signal(list[k], start_block);
    measure_from(start_block);
    run_for_ms(3);

    foreach (scales[s]) begin
      tb_log::note($sformatf("sample clock at %0.1f ppm for %0d ms", (1.0 / scales[s] - 1.0) * 1.0e6,
                             phase_ms));
      env.pins.sample_period_scale = scales[s];
      run_for_ms(phase_ms);
    end
    env.pins.sample_period_scale = 1.0;
    run_for_ms(3);

    // Check no sample was lost
    env.rd(R_SP_SAMPLES, data);
    tb_log::check(longint'(data) >= env.time_now() - 32 && longint'(data) <= env.time_now() + 32,
                  $sformatf("SP_SAMPLES %0d, the generator gave about %0d", data, env.time_now()));
    expect_value(R_SP_DISCONTINUITIES, 32'd0, "SP_DISCONTINUITIES");
    finish_records(1'b0);
    check_list_invariants(list, list.size());
    check_tracking(list);
  endtask

  // Feed the coasts to the model
  int unsigned coasts_fed;
  int unsigned coasted_channel_blocks;

  task feed_coasts(int unsigned list[$]);
    int unsigned seen = env.pins.coasts;
    tb_log::check(seen - coasts_fed <= 256, $sformatf(
                  "%0d coasted rounds outran the monitor's 256 entries", seen - coasts_fed));
    while (coasts_fed < seen) begin
      int unsigned entry = coasts_fed % 256;
      int unsigned round = env.pins.coast_round[entry];
      longint block = longint'(env.pins.coast_block[entry]);
      foreach (list[k]) begin
        int unsigned channel = list[k];
        if (channel % 8 != round || !env.pins.coast_slices[entry][channel/8]) continue;
        if (block < fw.channels[channel].start_block) continue;
        tb_log::check(bbp_model_command(env.model, int'(channel), env.time_now(), "coast", block, 0)
                      >= 0, $sformatf("model refused the coast of channel %0d in block %0d",
                                      channel, block));
        coasted_channel_blocks++;
      end
      coasts_fed++;
    end
  endtask

  // Run with records held
  task run_coasting_ms(int unsigned ms, int unsigned list[$]);
    for (int unsigned k = 0; k < ms; k++) begin
      for (int unsigned step = 0; step < 10; step++) begin
        env.cycles(36_828);
        feed_coasts(list);
      end
      tb_log::note($sformatf("%0d of %0d ms, time index %0d, %0d coasted rounds", k + 1, ms,
                             env.time_now(), env.pins.coasts));
    end
  endtask

  // Ring overrun
  task corner_overrun();
    string names[$] = '{"l1ca", "e1", "l5", "l1ca", "l5", "l1ca", "l5", "l1ca"};
    int unsigned list[$];
    longint start_block;
    logic [31:0] overrun_rounds;
    logic [31:0] coasted_blocks;
    logic [31:0] data;
    int unsigned flagged_dumps = 0;
    int unsigned flagged_snapshots = 0;
    int unsigned fast_ms = env.duration_ms < 14 ? 4 : env.duration_ms - 10;
    longint resumed;

    signal_bring_up(256 * 1024);
    foreach (names[k]) begin
      signal_t sig = signal_named(names[k]);
      add_signal(spread_channel(k), names[k], k, 45.0, random_doppler(), real'($urandom_range(
                 sig.code_len - 1)) + 0.83, 0);
      list.push_back(spread_channel(k));
    end
    meas_period_ms = 1;
    start_block = env.time_now() / 4092 + 4;
    foreach (list[k]) start_signal(list[k], start_block);
    measure_from(start_block);
    run_for_ms(3);
    tb_log::check(env.pins.coasts == 0, $sformatf("%0d rounds coasted at the nominal rate",
                                                  env.pins.coasts));

    // Hold the record checks
    // The model must know every coast of a block before it computes that block.
    env.dma_service();
    env.dma_polling = 1'b0;
    coasts_fed = env.pins.coasts;
    tb_log::note($sformatf("sample clock 12.4%% fast for %0d ms", fast_ms));
    env.pins.sample_period_scale = 1.0 / 1.124;
    run_coasting_ms(fast_ms, list);
    env.pins.sample_period_scale = 1.0;
    tb_log::note("sample clock back at 40.92 MHz");
    run_coasting_ms(2, list);
    feed_coasts(list);
    tb_log::note($sformatf("%0d coasted rounds, %0d coasts of the channels under test",
                           env.pins.coasts, coasted_channel_blocks));
    tb_log::check(env.pins.coasts > 0, "no round coasted with the sample clock 12.4% fast");
    tb_log::check(coasted_channel_blocks > 0, "no channel under test coasted");
    env.dma_polling = 1'b1;

    // Resume tracking
    resumed = env.time_now() + 4092 * 10;
    run_for_ms(5);
    tb_log::check(env.pins.coasts == coasts_fed, "rounds coasted after the clock returned");
    env.cycles(40_000);
    env.dma_polling = 1'b0;
    env.cycles(8000);
    env.dma_service();
    tb_log::note(env.board.summary());

    // Overrun counters and flags
    env.rd(R_SCHED_OVERRUN_ROUNDS, overrun_rounds);
    env.rd(20'(R_SCHED_OVERRUN_ROUNDS + 4), coasted_blocks);
    tb_log::note($sformatf("OVERRUN_ROUNDS %0d, COASTED_BLOCKS %0d", overrun_rounds,
                           coasted_blocks));
    tb_log::check(overrun_rounds == env.pins.coasts, $sformatf(
                  "OVERRUN_ROUNDS %0d, the round interface showed %0d coasted rounds",
                  overrun_rounds,
                  env.pins.coasts
                  ));
    tb_log::check(coasted_blocks > 0 && coasted_blocks <= overrun_rounds, $sformatf(
                  "COASTED_BLOCKS %0d for %0d coasted rounds", coasted_blocks, overrun_rounds));
    expect_value(R_SP_OVERFLOWS, 32'd0, "SP_OVERFLOWS");
    expect_value(R_SP_DISCONTINUITIES, 32'd0, "SP_DISCONTINUITIES");
    for (int unsigned t = 1; t <= 3; t++) begin
      expect_value(20'(R_DROP_FIFO + 4 * (t - 1)), 32'd0, $sformatf("DROP_FIFO[%0d]", t));
      expect_value(20'(R_DROP_BUFFER + 4 * (t - 1)), 32'd0, $sformatf("DROP_BUFFER[%0d]", t));
    end
    foreach (env.board.history[k]) begin
      record_board::record_t r = env.board.history[k];
      if (r.beats[0][7:0] == REC_CORR && r.flags[1]) flagged_dumps++;
      if (r.beats[0][7:0] == REC_MEAS_CHANNEL && r.beats[0][24]) flagged_snapshots++;
    end
    tb_log::note($sformatf("%0d dumps and %0d snapshots flagged overrun", flagged_dumps,
                           flagged_snapshots));
    tb_log::check(flagged_dumps > 0, "no correlation record carries the overrun flag");

    // Check order only
    // Coasted blocks are not integrated.
    invariants_run = 1'b1;
    foreach (list[k]) begin
      int unsigned skipped;
      void'(check.check_tiling(list[k], integration_samples(list[k]), 1'b0));
      void'(check.check_delta_range(list[k], skipped));
    end
    void'(check.check_common_latch(meas_period_ms, meas_offset_blocks, meas_offset_sample,
                                   list.size()));
    check_tracking(list, resumed);
  endtask
