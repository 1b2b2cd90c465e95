// Test scenarios

class tb_cases;
  tb_env env;
  firmware fw;
  invariants check;

  // Invariants already run
  bit invariants_run;

  // Latch grid in force
  int unsigned meas_period_ms = 1;
  int unsigned meas_offset_blocks = 0;
  int unsigned meas_offset_sample = 0;

  function new(tb_env environment);
    env = environment;
    fw = new(env);
    check = new(env.board, fw);
  endfunction

  task run();
    env.start_processes();
    tb_log::note($sformatf(
                 "seed %0d, %0d bands, %0d slices, %0d ms",
                 env.seed,
                 env.num_bands,
                 env.num_slices,
                 env.duration_ms
                 ));
    case (env.scenario)
      "smoke": smoke();
      "track_one": track_one();
      "restart": restart();
      "resets": resets();
      "dump_pressure": dump_pressure();
      "dma_backpressure": dma_backpressure();
      "cmd_stopped_channel": cmd_stopped_channel();
      "stop_cancels_start": stop_cancels_start();
      "break_after_boundary": break_after_boundary();
      "latch_every_round": latch_every_round();
      "band_late_enable": band_late_enable();
      "pps_mark": pps_mark();
      "capacity": capacity();
      "sched_pause": sched_pause();
      default: begin
        bit handled;
        acq_cases(handled);
        if (!handled) loop_cases(handled);
        if (!handled) signal_cases(handled);
        if (!handled) reset_cases(handled);
        if (!handled) tb_log::fail($sformatf("unknown scenario %s", env.scenario));
      end
    endcase
    if (!invariants_run) any_case_invariants();
    tb_log::finish();
  endtask

  // Run the invariants if skipped
  task any_case_invariants();
    int unsigned list[$];
    if (env.board.allow_drops) begin
      tb_log::note("invariants: not run, because this case lets the design drop records");
      return;
    end
    for (int unsigned channel = 0; channel < env.num_channels; channel++) begin
      record_board::record_t history[$];
      if (!fw.channels[channel].configured) continue;
      check.corr_records(channel, history);
      if (history.size() == 0) continue;
      list.push_back(channel);

      // Excuse early sets
      check.allow_absence(channel, 0, longint'(history[0].time_stamp));
    end
    if (list.size() == 0) begin
      tb_log::note("invariants: no channel left a correlation record, nothing to check");
      return;
    end
    tb_log::note($sformatf("invariants over the %0d channels with records", list.size()));
    check_list_invariants(list, list.size());
  endtask

  // Expect SLVERR
  task automatic expect_slverr(logic [19:0] addr);
    logic [31:0] data;
    env.axil.read_expect(addr, data, AXI_RESP_SLVERR);
    tb_log::check(data === 32'd0, $sformatf("SLVERR read of 0x%05h returned 0x%08h", addr, data));
    env.axil.write_expect(addr, 32'hA5A5_5A5A, AXI_RESP_SLVERR);
  endtask

  // Write and read back
  task automatic expect_rw(logic [19:0] addr, logic [31:0] value, logic [31:0] mask);
    logic [31:0] data;
    env.wr(addr, value);
    env.rd(addr, data);
    tb_log::check((data & mask) === (value & mask), $sformatf(
                  "0x%05h read 0x%08h after writing 0x%08h (mask 0x%08h)", addr, data, value, mask
                  ));
  endtask

  task automatic expect_value(logic [19:0] addr, logic [31:0] value, string what);
    logic [31:0] data;
    env.rd(addr, data);
    tb_log::check(data === value, $sformatf(
                  "%s (0x%05h) read 0x%08h, expected 0x%08h", what, addr, data, value));
  endtask

  // Read across a reset release
  // The core reset passes a two-stage synchronizer and the ready outputs are registers, so the read
  // is taken three cycles after the pin rises.
  task automatic first_cycle_read(logic [19:0] addr, logic [31:0] value, string after,
                                  int unsigned accept_wait);
    logic [31:0] data;
    logic [1:0] resp;
    bit ok;
    env.axil.offer_now = 1'b1;
    env.axil.read(addr, data, resp, ok);
    tb_log::check(ok && resp === AXI_RESP_OKAY && data === value, $sformatf(
                  "read of 0x%05h in the first cycle after %s: ok %0b resp %0d data 0x%08h",
                  addr,
                  after,
                  ok,
                  resp,
                  data
                  ));
    tb_log::check(env.axil.last_accept_wait == accept_wait, $sformatf(
                  "read offered as %s ends accepted after %0d cycles, expected %0d",
                  after,
                  env.axil.last_accept_wait,
                  accept_wait
                  ));
  endtask

  task smoke();
    logic [31:0] data;
    logic [31:0] build_word;
    int unsigned last_page;

    env.reset_all();
    env.align_time();
    tb_log::note("reset done, checking the global registers");

    // Identify the block
    build_word = {8'(env.num_channels), 8'(env.fft_paths), 8'(env.num_slices), 8'(env.num_bands)};
    expect_value(R_ID, ID_VALUE, "ID");
    expect_value(R_VERSION, VERSION_VALUE, "VERSION");
    expect_value(R_BUILD, build_word, "BUILD");
    expect_value(R_SCRATCH, 32'd0, "SCRATCH after reset");
    begin
      logic [1:0] resp;
      bit ok;
      env.axil.write(R_ID, 32'h0, resp, ok);
    end
    expect_value(R_ID, ID_VALUE, "ID after a write");

    // Write SCRATCH with strobes
    env.wr(R_SCRATCH, 32'h1234_5678);
    env.axil.write_expect(R_SCRATCH, 32'hAABB_CCDD, AXI_RESP_OKAY, 4'b0101);
    expect_value(R_SCRATCH, 32'h12BB_56DD, "SCRATCH after a strobed write");
    env.axil.write_expect(R_SCRATCH | 20'h3, 32'hCAFE_F00D);
    expect_value(R_SCRATCH, 32'hCAFE_F00D, "SCRATCH written with address bits 1:0 set");

    // Write and read together
    // The write must win.
    for (int round = 0; round < 8; round++) begin
      logic [31:0] value = $urandom;
      fork
        begin
          logic [1:0] resp;
          bit ok;
          env.axil.write(R_SCRATCH, value, resp, ok, 4'hF, 1'b0);
        end
        env.axil.read_expect(R_SCRATCH, data);
      join
      tb_log::check(
          data === value, $sformatf(
          "simultaneous write and read of SCRATCH: read 0x%08h, written 0x%08h", data, value));
    end

    // Touch a register in every region
    tb_log::note("checking one register in every region");
    region_checks();

    // Unmapped addresses and unused offsets
    tb_log::note("checking SLVERR on unmapped addresses");
    env.wr(R_SCRATCH, 32'h0F0F_0F0F);
    expect_slverr(20'h00010);
    expect_slverr(20'h00FFC);
    expect_slverr(20'h02FFC);
    expect_slverr(20'h06FFC);
    expect_slverr(20'h08000);
    expect_slverr(20'h0C344);
    expect_slverr(20'h0FFFC);
    last_page = 20'h10000 + CHAN_PAGE * (env.num_channels - 1);
    expect_slverr(20'(20'h10000 + CHAN_PAGE * env.num_channels));
    expect_slverr(20'(20'h10000 + CHAN_PAGE * env.num_channels + 'h180));
    expect_slverr(20'h7FFFC);
    expect_value(R_SCRATCH, 32'h0F0F_0F0F, "SCRATCH after writes to unmapped addresses");
    env.axil.write_expect(20'(last_page + CHAN_STATUS), 32'h1, AXI_RESP_SLVERR);

    // Reset the core in traffic
    tb_log::note("core reset during register traffic");
    fork
      begin
        fork
          forever env.axil.write_expect(R_SCRATCH, $urandom);
          forever env.rd(R_ID, data);
        join_none
        env.cycles(50 + $urandom_range(60));
        env.core_reset_assert();
        disable fork;
      end
    join
    env.core_reset_release(16);
    first_cycle_read(R_SCRATCH, 32'd0, "a core reset", 3);
    env.model_core_reset();
    expect_value(R_ID, ID_VALUE, "ID after the core reset");
    expect_value(R_SCRATCH, 32'd0, "SCRATCH after the core reset");

    // Reset the sample domain alone
    // The register port must not notice.
    tb_log::note("sample-domain reset alone");
    env.wr(R_SCRATCH, 32'h5555_AAAA);
    env.sample_break($urandom_range(8), 4);
    @(negedge env.pins.clk);
    first_cycle_read(R_SCRATCH, 32'h5555_AAAA, "a sample-domain reset", 0);
    env.resync_after_break();
    expect_value(R_ID, ID_VALUE, "ID after the sample-domain reset");
  endtask

  // One register per region
  task region_checks();
    logic [31:0] first;
    logic [31:0] second;

    // Time base runs
    env.rd(R_TIME_LO, first);
    env.cycles(200);
    env.rd(R_TIME_LO, second);
    tb_log::check(second > first, $sformatf(
                  "TIME_LO did not advance: 0x%08h then 0x%08h", first, second));
    expect_value(R_TIME_HI, 32'd0, "TIME_HI");
    expect_rw(R_MEAS_PERIOD, 32'd5, 32'h0000_FFFF);
    env.wr(R_MEAS_PERIOD, 32'd1);

    // Loop profile and IF word
    expect_rw(20'h04000, 32'h89AB_CDEF, 32'hFFFF_FFFF);
    expect_rw(20'h04004, 32'h0000_1234, 32'h0000_FFFF);
    env.wr(20'h04000, 32'd0);
    env.wr(20'h04004, 32'd0);
    expect_rw(20'h04104 + 20'h20 * 7, 32'h001F_8001, 32'h001F_FFFF);

    // DMA registers
    expect_value(R_DMA_CTRL, 32'h0000_0030, "DMA_CTRL after reset");
    expect_rw(R_DMA_SIZE, 32'h0001_0010, 32'hFFFF_FFF0);
    expect_rw(R_DMA_BASE_LO, 32'h1234_567F, 32'hFFFF_FFF0);
    expect_value(R_DMA_BASE_LO, 32'h1234_5670, "DMA_BASE_LO low bits");
    expect_rw(R_IRQ_ENABLE, 32'h0000_0FFF, 32'h0000_0FFF);
    env.wr(R_IRQ_ENABLE, 32'd0);
    expect_value(R_IRQ_COAL_COUNT, 32'd1, "IRQ_COAL_COUNT after reset");

    // Channel command arguments
    for (
        int unsigned channel = 0; channel < env.num_channels; channel += env.num_channels - 1
    ) begin
      logic [19:0] page = 20'(20'h10000 + CHAN_PAGE * channel);
      expect_rw(page + 20'h100, 32'hDEAD_0000 + channel, 32'hFFFF_FFFF);
      expect_rw(page + 20'h148, 32'd1, 32'd1);
      env.wr(page + 20'h148, 32'd0);
      expect_value(page + 20'h144, 32'd0, $sformatf("CMD_STATUS of channel %0d", channel));
      expect_value(page + 20'h184, 32'd0, $sformatf("LOCK of channel %0d", channel));
      if (env.num_channels == 1) break;
    end
    fw.region_checks();
  endtask

  // Bring up the block
  task bring_up(int unsigned band_mask, longint unsigned buffer_bytes = 64 * 1024);
    env.reset_all();
    env.align_time();
    fw.bring_up(band_mask);
    env.dma_start(40'h00_8000_0000, buffer_bytes);
    env.dma_polling = 1'b1;
  endtask

  static function int unsigned band_k(int unsigned band);
    return band == 0 ? BAND_K_L1E1 : band == 1 ? BAND_K_L5E5A : BAND_K_L2;
  endfunction

  // Add and configure a satellite
  task automatic add_channel(input int unsigned channel, input int unsigned band, input int kind,
                             input int unsigned slot, input real cn0, input real doppler_hz,
                             input real code_phase, input bit load_codes = 1'b1);
    int sat;
    firmware::channel_t ch;

    ch.band = band;
    ch.slot = slot;
    ch.kind = kind;
    ch.doppler_hz = doppler_hz;
    ch.code_phase = code_phase;
    ch.int_periods = 1;
    case (kind)
      SIG_BPSK1: begin
        ch.code_len = 1023;
        ch.code_div = 10 * band_k(band);
        ch.rep_profile = 0;
        ch.loop_profile = 1;
        tb_log::check(bbp_model_slot_codes(env.model, int'(slot), 1023, 1023, 0, 0, 0) >= 0,
                      "model refused the codes");
      end
      SIG_BOC11, SIG_CBOC: begin
        ch.code_len = 4092;
        ch.code_div = 10 * band_k(band);
        ch.rep_profile = 1;
        ch.loop_profile = 0;
        tb_log::check(bbp_model_slot_codes(env.model, int'(slot), 4092, 4092, 25, 0, 0) >= 0,
                      "model refused the codes");
      end
      default: begin
        ch.code_len = 10230;
        ch.code_div = band_k(band);
        ch.rep_profile = 2;
        ch.loop_profile = 1;
        tb_log::check(bbp_model_slot_codes(env.model, int'(slot), 10230, 10230, 20, 10, 1024) >= 0,
                      "model refused the codes");
      end
    endcase
    ch.tap_prompt = fw.tap_prompt_of[ch.rep_profile];
    ch.chips_per_sample = (10.23e6 * band_k(band) / ch.code_div) *
        (1.0 + doppler_hz / (band_k(band) * 10.23e6)) / 40.92e6;

    // Put the satellite into the generator
    sat = bbp_model_sat_add(env.model, int'(band), int'(slot), kind, cn0);
    tb_log::check(sat >= 0, $sformatf("model refused a satellite on slot %0d", slot));
    tb_log::check(bbp_model_sat_set(env.model, sat, "doppler_hz", doppler_hz) >= 0,
                  "model refused a satellite setting");
    tb_log::check(bbp_model_sat_set(env.model, sat, "code_phase_chips", code_phase) >= 0,
                  "model refused a satellite setting");
    tb_log::check(bbp_model_sat_set(
                  env.model, sat, "carrier_phase_cycles", real'($urandom_range(999)) / 1000.0) >= 0,
                  "model refused a satellite setting");
    ch.sat = sat;
    ch.configured = 1'b1;
    fw.channels[channel] = ch;

    if (load_codes) fw.load_codes(slot);
    fw.configure_channel(channel);
    fw.set_corr_records(channel, 1'b1);
  endtask

  // Samples per integration
  function real integration_samples(int unsigned channel);
    firmware::channel_t ch = fw.channels[channel];
    return real'(ch.code_len) / ch.chips_per_sample * real'(ch.int_periods == 0 ? 1 :
                                                             ch.int_periods);
  endfunction

  // Received code phase from truth
  function real true_code_phase(int unsigned channel, longint time_index);
    firmware::channel_t ch = fw.channels[channel];
    return ch.code_phase + ch.chips_per_sample * real'(time_index - env.time_of_gen0);
  endfunction

  // Next prompt epoch
  function longint next_epoch(int unsigned channel, longint after);
    firmware::channel_t ch = fw.channels[channel];
    real phase = true_code_phase(channel, after);
    real to_go = real'(ch.code_len) * $ceil(phase / real'(ch.code_len)) - phase;
    return after + longint'($ceil(to_go / ch.chips_per_sample));
  endfunction

  // Code periods before each start
  longint start_periods[MAX_CHANNELS];

  // Start near the truth
  task automatic start_near(input int unsigned channel, input longint start_block,
                            input real code_error = 0.05, input real doppler_error = 15.0,
                            input bit expect_okay = 1'b1);
    firmware::channel_t ch = fw.channels[channel];
    real phase = true_code_phase(channel, 4092 * start_block) + code_error;
    real periods = $floor(phase / real'(ch.code_len));
    real in_code = phase - periods * real'(ch.code_len);
    int unsigned chip = int'($floor(in_code));
    longint frac = longint'((in_code - $floor(in_code)) * 281474976710656.0);
    int unsigned ovl = 0;
    logic [1:0] resp;

    if (ch.code_len == 4092) ovl = int'(periods) % 25;
    if (ch.code_len == 10230) ovl = int'(periods) % 20;
    start_periods[channel] = longint'(periods);
    fw.start(channel, start_block, chip, frac, ovl, firmware::fcw_of(
             fw.band_if_hz[ch.band] + ch.doppler_hz + doppler_error), resp);
    if (expect_okay) begin
      tb_log::check(resp == AXI_RESP_OKAY, $sformatf(
                    "start of channel %0d answered %0d", channel, resp));
      expect_result(channel, 1, $sformatf("start at block %0d", start_block));
    end
  endtask

  // Wait for a command
  task automatic expect_result(int unsigned channel, int result, string what);
    int seen;
    logic [31:0] status;
    fw.wait_command(channel, 1200, seen, status);
    tb_log::check(seen == result, $sformatf(
                  "%s on channel %0d: result %0d, expected %0d (CMD_STATUS 0x%08h)",
                  what,
                  channel,
                  seen,
                  result,
                  status
                  ));
  endtask

  // Compare CMD_STATUS with the model
  task automatic compare_cmd_status(int unsigned channel, string what);
    logic [31:0] status;
    longint expected;
    env.feed_monitors();
    void'(bbp_model_run_to(env.model, env.time_now()));
    expected = bbp_model_status(env.model, int'(channel), "cmd_status");
    env.rd(fw.page(channel) + R_CMD_STATUS, status);
    tb_log::check(
        status == 32'(expected), $sformatf(
        "%s: CMD_STATUS of channel %0d is 0x%08h, model 0x%08h", what, channel, status, expected));
  endtask

  // Wait for mid-integration
  task automatic wait_mid_integration(int unsigned channel);
    real length = integration_samples(channel);
    longint now = env.time_now();
    longint epoch = next_epoch(channel, now);
    longint target = epoch - longint'(length) / 2;
    if (target < now + 200) target += longint'(length);
    env.wait_time(target);
  endtask

  // Let the records flow
  task run_for_ms(int unsigned ms);
    for (int unsigned k = 0; k < ms; k++) begin
      env.cycles(368_280);
      if (k % 5 == 4 || k + 1 == ms) begin
        tb_log::note(
            $sformatf(
            "%0d of %0d ms, time index %0d, %s", k + 1, ms, env.time_now(), env.board.summary()));
      end
    end
  endtask

  // Drain and check zero counters
  task finish_records(bit drops_allowed);
    logic [31:0] data;
    env.cycles(40_000);
    env.dma_polling = 1'b0;
    env.cycles(8000);
    env.dma_service();
    env.board.finish_deferred();
    env.check_updates_reported();
    tb_log::note(env.board.summary());
    tb_log::check(env.board.seen[REC_CORR] > 0, "no correlation record arrived");
    if (!drops_allowed) begin
      for (int unsigned t = 1; t <= 3; t++) begin
        expect_value(20'(R_DROP_FIFO + 4 * (t - 1)), 32'd0, $sformatf("DROP_FIFO[%0d]", t));
        expect_value(20'(R_DROP_BUFFER + 4 * (t - 1)), 32'd0, $sformatf("DROP_BUFFER[%0d]", t));
      end
    end
    expect_value(R_LOOP_LATE_COUNT, 32'd0, "LATE_COUNT");
    expect_value(R_SCHED_OVERRUN_ROUNDS, 32'd0, "OVERRUN_ROUNDS");
    expect_value(R_SP_OVERFLOWS, 32'd0, "SP_OVERFLOWS");
    if (!drops_allowed) begin
      env.rd(R_RECORDS, data);
      tb_log::check(data == env.board.total(), $sformatf(
                    "RECORDS reads %0d, the buffer held %0d records", data, env.board.total()));
    end
    env.rd(R_LOOP_UPDATE_COUNT, data);
    tb_log::note($sformatf("%0d loop updates", data));
    env.rd(R_SCHED_MAX_OVERHEAD, data);
    tb_log::note($sformatf("largest round overhead %0d cycles", data));
    tb_log::check(data <= 506, $sformatf("round overhead %0d cycles, cap 506", data));
    env.rd(R_LOOP_UPDATE_CYCLES, data);
    tb_log::note($sformatf("loop update cycles: last %0d, largest %0d", data[15:0], data[31:16]));
    tb_log::check(data[31:16] <= 255, $sformatf(
                  "loop update took %0d cycles, budget 255", data[31:16]));
  endtask

  // Run the invariants
  task check_invariants(int unsigned first_channel, int unsigned count, int unsigned active_min);
    int unsigned sets;
    int unsigned ranges = 0;
    int unsigned skipped_total = 0;
    invariants_run = 1'b1;
    for (int unsigned channel = first_channel; channel < first_channel + count; channel++) begin
      int unsigned skipped;
      void'(check.check_tiling(channel, integration_samples(channel), 1'b1));
      ranges += check.check_delta_range(channel, skipped);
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

  // Random Doppler
  static function real random_doppler();
    return real'(int'($urandom_range(8000)) - 4000) + real'($urandom_range(999)) / 1000.0;
  endfunction

  // Eight channels on one band
  task track_one();
    longint start_block;
    int unsigned ms = env.duration_ms < 50 ? 50 : env.duration_ms;

    bring_up(1);
    for (int unsigned channel = 0; channel < 8; channel++) begin
      add_channel(channel, 0, channel % 2 == 0 ? SIG_BPSK1 : SIG_BOC11, channel, 45.0,
                  random_doppler(), real'($urandom_range(1022)) + 0.37);
    end
    meas_period_ms = 1;
    fw.measure(meas_period_ms, meas_offset_blocks, meas_offset_sample);

    // Start every channel together
    start_block = env.time_now() / 4092 + 4;
    tb_log::note($sformatf("starting 8 channels at block %0d", start_block));
    for (int unsigned channel = 0; channel < 8; channel++) start_near(channel, start_block);

    report_front_end();
    run_for_ms(ms);
    report_front_end();
    finish_records(1'b0);
    check_invariants(0, 8, 8);
  endtask

  // Compare the AGC window
  task report_front_end();
    logic [31:0] samples;
    logic [31:0] dc_i;
    logic [31:0] dc_q;
    env.rd(R_SP_SAMPLES, samples);
    for (int unsigned band = 0; band < env.num_bands; band++) begin
      logic [19:0] base = 20'(R_BAND_CTRL + 'h100 * band);
      logic [31:0] windows;
      logic [31:0] windows_after;
      logic [31:0] stat[5];
      env.rd(base + 20'h08, dc_i);
      env.rd(base + 20'h0C, dc_q);
      tb_log::note(
          $sformatf(
          "band %0d: %0d samples, DC estimate %0d, %0d", band, samples, signed'(dc_i), signed'(dc_q)
          ));

      // Read one whole window
      for (int attempt = 0; attempt < 3; attempt++) begin
        env.rd(base + 20'h30, windows);
        env.rd(base + 20'h1C, stat[0]);
        for (int j = 0; j < 4; j++) env.rd(20'(base + 'h20 + 4 * j), stat[j+1]);
        env.rd(base + 20'h30, windows_after);
        if (windows == windows_after) break;
      end
      if (windows == 0 || windows != windows_after) begin
        tb_log::fail(
            $sformatf(
            "band %0d: no stable AGC window to check (%0d then %0d)", band, windows, windows_after
            ));
        continue;
      end
      tb_log::check(stat[0] == 32'(bbp_model_fe_stat(env.model, int'(band), windows - 1, "power")),
                    $sformatf(
                    "band %0d: AGC power 0x%08h in window %0d, model 0x%08h",
                    band,
                    stat[0],
                    windows - 1,
                    bbp_model_fe_stat(
                        env.model, int'(band), windows - 1, "power"
                    )
                    ));
      for (int j = 0; j < 4; j++) begin
        string  field = $sformatf("hist%0d", j);
        longint expected = bbp_model_fe_stat(env.model, int'(band), windows - 1, field);
        tb_log::check(stat[j+1] == 32'(expected), $sformatf(
                      "band %0d: AGC histogram %0d is %0d in window %0d, model %0d",
                      band,
                      j,
                      stat[j+1],
                      windows - 1,
                      expected
                      ));
      end
    end
  endtask

  // Channels on every band
  // The placed channels have their boundaries mid-block, three blocks after a latch block. A stop
  // takes effect up to four blocks after the boundary that serves it and must stay two blocks clear
  // of a latch.
  task start_mixed(int unsigned count, int unsigned band_mask, bit [MAX_CHANNELS-1:0] placed = '0);
    longint start_block;
    longint placed_block = env.time_now() / 4092 + 20;
    placed_block += (meas_offset_blocks + 3 + 10 - placed_block % 10) % 10;
    for (int unsigned channel = 0; channel < count; channel++) begin
      int unsigned band = channel % env.num_bands;
      int kind;
      real doppler = random_doppler();
      real phase = real'($urandom_range(1000)) + 0.61;
      if (!band_mask[band]) band = 0;
      kind = band == 0 ? (channel % 4 < 2 ? SIG_BPSK1 : SIG_BOC11) : SIG_BPSK10;
      if (placed[channel]) begin
        int unsigned code_len = kind == SIG_BPSK1 ? 1023 : kind == SIG_BOC11 ? 4092 : 10230;
        int unsigned divider = kind == SIG_BPSK10 ? band_k(band) : 10 * band_k(band);
        phase = phase_for_epoch(band, code_len, divider, doppler, 4092 * placed_block + 2000);
      end
      add_channel(channel, band, kind, channel, 45.0, doppler, phase);
    end
    fw.measure(meas_period_ms, meas_offset_blocks, meas_offset_sample);
    start_block = env.time_now() / 4092 + 4;
    tb_log::note($sformatf("starting %0d channels at block %0d", count, start_block));
    for (int unsigned channel = 0; channel < count; channel++) start_near(channel, start_block);
  endtask

  // Code phase for an epoch
  function real phase_for_epoch(int unsigned band, int unsigned code_len, int unsigned divider,
                                real doppler_hz, longint epoch_time);
    real rate = (10.23e6 * band_k(
        band
    ) / divider) * (1.0 + doppler_hz / (band_k(
        band
    ) * 10.23e6)) / 40.92e6;
    real phase = real'(code_len) - rate * real'(epoch_time - env.time_of_gen0);
    return phase - real'(code_len) * $floor(phase / real'(code_len));
  endfunction

  // Time of the last stop write
  longint stop_written;

  // Stop in mid-integration
  task stop_running(int unsigned channel);
    logic [1:0] resp;
    wait_mid_integration(channel);
    stop_written = env.time_now();
    fw.stop(channel, resp);
    tb_log::check(resp == AXI_RESP_OKAY, $sformatf("stop of channel %0d answered %0d", channel, resp
                  ));
    expect_result(channel, 1, "stop of a running channel");
  endtask

  // Stop and restart with dumps in flight
  task restart();
    logic [1:0] resp;
    logic [31:0] status;
    logic [31:0] stale;
    longint start_block;
    longint first_boundary;
    real doppler;

    bring_up(1);
    start_mixed(8, 1, 'h14);
    run_for_ms(10);

    // Stop and restart channel 2
    tb_log::note("stopping channel 2 and restarting it on another satellite");
    stop_running(2);
    add_channel(2, 0, SIG_BOC11, 30, 45.0, random_doppler(), 1234.5);
    start_block = env.time_now() / 4092 + 4;
    start_near(2, start_block);
    check.allow_absence(2, stop_written, 4092 * start_block - 1);
    expect_result(2, 1, "start after stop");
    env.rd(fw.page(2) + R_CMD_STATUS, status);
    tb_log::check(status[19:16] == 4'd2, $sformatf(
                  "channel 2 generation %0d after a restart", status[19:16]));

    // Restart channel 4 mid-block
    tb_log::note("channel 4: stop while its first dump is queued, then a new satellite");
    stop_running(4);
    start_block = env.time_now() / 4092 + 4;
    start_block += (meas_offset_blocks + 2 + 10 - start_block % 10) % 10;
    first_boundary = 4092 * (start_block + 3) + 2000;
    doppler = random_doppler();
    add_channel(4, 0, SIG_BPSK1, 31, 45.0, doppler, phase_for_epoch(
                0, 1023, 1540, doppler, first_boundary));
    start_near(4, start_block, 0.0, 0.0);
    expect_result(4, 1, "start of channel 4");
    check.allow_absence(4, stop_written, 4092 * start_block - 1);

    // Stop while still starting
    // The block holding the first boundary is not complete, so its dump cannot have been processed
    // yet.
    env.wait_time(first_boundary + 30);
    stop_written = env.time_now();
    fw.stop(4, resp);
    expect_result(4, 1, "stop of a starting channel");
    add_channel(4, 0, SIG_BPSK1, 32, 45.0, random_doppler(), 77.25);
    start_block = env.time_now() / 4092 + 4;
    start_near(4, start_block);
    check.allow_absence(4, stop_written, 4092 * start_block - 1);
    expect_result(4, 1, "start after the queued dump");
    env.rd(fw.page(4) + R_CMD_STATUS, status);
    tb_log::check(status[19:16] == 4'd3, $sformatf(
                  "channel 4 generation %0d after three starts", status[19:16]));

    run_for_ms(20);
    finish_records(1'b0);
    check_invariants(0, 8, 8);
    check_generation(2, 2);
    check_generation(4, 3);
    foreach (env.board.history[k]) begin
      tb_log::check(
          !(env.board.history[k].channel == 4 &&
                      env.board.history[k].beats[0][7:0] == REC_CORR &&
                      env.board.history[k].time_stamp == first_boundary),
          $sformatf("channel 4 published the dump at %0d of the stopped start", first_boundary));
    end
    env.rd(R_LOOP_STALE_COUNT, stale);
    tb_log::note($sformatf("%0d stale dumps dropped", stale));
    check.absences.delete();

    // Restart after a core reset
    tb_log::note("core reset while tracking, then a fresh start");
    env.core_reset_assert();
    env.core_reset_release(20);
    env.model_core_reset();
    finish_core_restart(8, 1);
    check_generation(0, 1);
  endtask

  // One generation per start
  task check_generation(int unsigned channel, int unsigned generation);
    int unsigned seen = 0;
    longint start = 4092 * fw.channels[channel].start_block;
    foreach (env.board.history[k]) begin
      record_board::record_t r = env.board.history[k];
      if (r.beats[0][7:0] == REC_MEAS_CHANNEL && r.channel == channel &&
          r.time_stamp >= start) begin
        tb_log::check(r.beats[0][51:48] == 4'(generation), $sformatf(
                      "channel %0d latched at %0d with generation %0d, expected %0d",
                      channel,
                      r.time_stamp,
                      r.beats[0][51:48],
                      generation
                      ));
        seen++;
      end
    end
    tb_log::check(seen > 0, $sformatf("channel %0d: no measurement after its start", channel));
  endtask

  // Single-domain resets in traffic
  task resets();
    logic [31:0] data;
    int unsigned count = env.num_channels < 8 ? env.num_channels : 8;
    int unsigned band_mask = (1 << env.num_bands) - 1;

    bring_up(band_mask);
    start_mixed(count, band_mask);
    run_for_ms(6);

    // Reset at every pop phase
    for (int unsigned phase = 0; phase < CYCLES_PER_SAMPLE; phase++) begin
      tb_log::note($sformatf("sample-domain reset at phase %0d", phase));
      env.sample_break(phase, 3 + phase % 3);
      @(negedge env.pins.clk);
      first_cycle_read(R_ID, ID_VALUE, "a sample-domain reset", 0);
      env.resync_after_break();
      env.rd(R_MEAS_STATUS, data);
      tb_log::check(data[MEAS_DISC], "STATUS.DISC not set after a sample-domain reset");
      env.wr(R_MEAS_STATUS, 32'(1 << MEAS_DISC));
      run_for_ms(3);
    end
    check_breaks_flagged(count);
    expect_value(R_SP_DISCONTINUITIES, 32'(CYCLES_PER_SAMPLE), "SP_DISCONTINUITIES");

    // Reset the core while tracking
    tb_log::note("core reset while tracking");
    fork
      begin
        fork
          forever env.axil.write_expect(R_SCRATCH, $urandom);
        join_none
        env.cycles($urandom_range(30000));
        env.core_reset_assert();
        disable fork;
      end
    join
    env.core_reset_release(12);
    first_cycle_read(R_SCRATCH, 32'd0, "a core reset", 3);
    env.model_core_reset();
    finish_core_restart(count, band_mask);
  endtask

  // Program again after reset
  task finish_core_restart(int unsigned count, int unsigned band_mask, int unsigned ms = 10);
    longint start_block;
    env.board.clear_counts();
    fw.bring_up(band_mask);
    env.dma_start(40'h00_8000_0000, 64 * 1024);
    env.dma_polling = 1'b1;
    for (int unsigned channel = 0; channel < count; channel++) begin
      fw.configure_channel(channel);
      fw.set_corr_records(channel, 1'b1);
    end
    fw.measure(meas_period_ms, meas_offset_blocks, meas_offset_sample);
    start_block = env.time_now() / 4092 + 4;
    for (int unsigned channel = 0; channel < count; channel++) start_near(channel, start_block);
    run_for_ms(ms);
    finish_records(1'b0);
    check_invariants(0, count, count);
  endtask

  // Flag only the broken integration
  task check_breaks_flagged(int unsigned count);
    for (int unsigned channel = 0; channel < count; channel++) begin
      record_board::record_t list[$];
      int unsigned flagged = 0;
      check.corr_records(channel, list);
      for (int k = 1; k < list.size(); k++) begin
        bit holds_break = 1'b0;
        foreach (env.breaks[b]) begin
          if (env.breaks[b] >= longint'(list[k-1].time_stamp) &&
              env.breaks[b] < longint'(list[k].time_stamp)) begin
            holds_break = 1'b1;
          end
        end
        tb_log::check(list[k].flags[2] == holds_break, $sformatf(
                      "channel %0d: integration %0d to %0d has flag %0b, holds a break %0b",
                      channel,
                      list[k-1].time_stamp,
                      list[k].time_stamp,
                      list[k].flags[2],
                      holds_break
                      ));
        if (list[k].flags[2]) flagged++;
      end
      tb_log::check(flagged > 0 || env.breaks.size() == 0, $sformatf(
                    "channel %0d: no integration flagged for %0d breaks", channel, env.breaks.size()
                    ));
    end
  endtask

  // Boundaries in one block
  task dump_pressure();
    longint start_block;
    longint target_block;
    int unsigned count = env.num_channels;
    int unsigned band_mask = (1 << env.num_bands) - 1;

    bring_up(band_mask);

    // Load the codes first
    // Loading takes several blocks.
    for (int unsigned channel = 0; channel < count; channel++) begin
      int unsigned slot = channel % CODE_SLOTS;
      if (channel % env.num_bands == 0) begin
        tb_log::check(bbp_model_slot_codes(env.model, int'(slot), 1023, 1023, 0, 0, 0) >= 0,
                      "model refused the codes");
      end else begin
        tb_log::check(bbp_model_slot_codes(env.model, int'(slot), 10230, 10230, 20, 10, 1024) >= 0,
                      "model refused the codes");
      end
      fw.load_codes(slot);
    end

    // Put the epochs near block starts
    target_block = env.time_now() / 4092 + 8;
    for (int unsigned channel = 0; channel < count; channel++) begin
      int unsigned band = channel % env.num_bands;
      real doppler = random_doppler();
      real rate;
      real phase;
      int unsigned code_len = band == 0 ? 1023 : 10230;
      int unsigned divider = band == 0 ? 10 * band_k(band) : band_k(band);
      longint epoch_time = 4092 * target_block + longint'($urandom_range(59));
      rate = (10.23e6 * band_k(band) / divider) * (1.0 + doppler / (band_k(band) * 10.23e6)) /
          40.92e6;
      phase = real'(code_len) - rate * real'(epoch_time - env.time_of_gen0);
      phase = phase - real'(code_len) * $floor(phase / real'(code_len));
      add_channel(channel, band, band == 0 ? SIG_BPSK1 : SIG_BPSK10, channel % CODE_SLOTS, 45.0,
                  doppler, phase, 1'b0);
    end
    tb_log::check(env.time_now() < 4092 * (target_block - 5), $sformatf(
                  "set-up ran past block %0d", target_block - 5));
    meas_period_ms = 1;
    meas_offset_blocks = 32'(target_block % 10);
    meas_offset_sample = 0;
    fw.measure(meas_period_ms, meas_offset_blocks, meas_offset_sample);
    start_block = target_block - 4;
    tb_log::note($sformatf(
                 "starting %0d channels at block %0d, boundaries in block %0d",
                 count,
                 start_block,
                 target_block
                 ));
    for (int unsigned channel = 0; channel < count; channel++)
      start_near(channel, start_block, 0.0, 0.0);

    run_for_ms(env.duration_ms < 10 ? 10 : env.duration_ms);
    finish_records(1'b0);
    check_invariants(0, count, count);
    begin
      logic [31:0] data;
      env.rd(R_LOOP_QUEUE_PEAK, data);
      tb_log::note($sformatf("dump queue peak %0d of 32", data[5:0]));
      tb_log::check(data[5:0] <= 32, "dump queue peak above its depth");
    end
  endtask

  // DMA backpressure and write error
  task dma_backpressure();
    logic [31:0] data;
    logic [31:0] sets_before;
    int unsigned dropped[REC_TYPES+1];
    int unsigned count = env.num_channels < 16 ? env.num_channels : 16;
    bit seen;

    bring_up((1 << env.num_bands) - 1, 2048);
    env.board.allow_drops = 1'b1;
    env.wr(R_IRQ_ENABLE, 32'h0000_0006);
    start_mixed(count, (1 << env.num_bands) - 1);
    run_for_ms(4);

    // Overflow the record FIFO
    tb_log::note("memory stops taking addresses");
    env.rd(R_SETS, sets_before);
    env.mem.set_backpressure(100, 90, 90, 20);
    run_for_ms(12);
    env.rd(R_SETS, data);
    tb_log::check(data - sets_before >= 11, $sformatf(
                  "only %0d measurement sets in 12 ms of backpressure", data - sets_before));
    env.rd(R_FIFO_LEVEL, data);
    tb_log::check(data >= 400 && data <= 512, $sformatf(
                  "FIFO_LEVEL %0d after 12 ms without address handshakes", data));

    // Slow firmware under backpressure
    tb_log::note("random backpressure, buffer left full");
    env.mem.set_backpressure(60, 60, 60, 8);
    env.poll_interval = 800_000;
    run_for_ms(8);
    env.poll_interval = 3000;
    env.mem.set_backpressure(0, 0, 0, 2);
    run_for_ms(6);
    env.cycles(20_000);
    env.dma_service();

    // Match drops to missed records
    for (int unsigned t = 1; t <= 3; t++) begin
      logic [31:0] fifo_drops;
      logic [31:0] buffer_drops;
      env.rd(20'(R_DROP_FIFO + 4 * (t - 1)), fifo_drops);
      env.rd(20'(R_DROP_BUFFER + 4 * (t - 1)), buffer_drops);
      dropped[t] = fifo_drops + buffer_drops;
      tb_log::note($sformatf(
                   "type %0d: %0d dropped in the FIFO, %0d for a full buffer, %0d missed",
                   t,
                   fifo_drops,
                   buffer_drops,
                   env.board.skipped[t]
                   ));
      tb_log::check(dropped[t] == env.board.skipped[t], $sformatf(
                    "type %0d: counters give %0d drops, the scoreboard missed %0d",
                    t,
                    dropped[t],
                    env.board.skipped[t]
                    ));
    end
    tb_log::check(dropped[REC_CORR] + dropped[REC_MEAS_CHANNEL] > 0,
                  "the backpressure dropped no record");
    expect_value(R_LOOP_LATE_COUNT, 32'd0, "LATE_COUNT after backpressure");
    env.rd(R_IRQ_STATUS, data);
    tb_log::check(data[IRQ_DMA_DROP], "IRQ_DMA_DROP not raised by the drops");
    env.wr(R_IRQ_STATUS, 32'(1 << IRQ_DMA_DROP));

    // Fail one burst with SLVERR
    tb_log::note("injecting a write error");
    env.dma_polling = 1'b0;
    env.dma_service();
    env.mem.error_burst = int'(env.mem.bursts_taken) + 2;
    env.monitor.wait_irq(5 * 368_280, seen);
    tb_log::check(seen, "no interrupt after the write error");
    env.cycles(2000);
    env.rd(R_DMA_STATUS, data);
    tb_log::check(data[DMA_ERROR] && data[DMA_STOPPED] && data[5:4] == AXI_RESP_SLVERR, $sformatf(
                  "DMA_STATUS 0x%08h after a SLVERR response", data));
    env.rd(R_IRQ_STATUS, data);
    tb_log::check(data[IRQ_DMA_ERROR], "IRQ_DMA_ERROR not set");
    begin
      logic [31:0] stopped_index;
      env.rd(R_DMA_WR_INDEX, stopped_index);
      void'(env.board.consume(longint'(stopped_index)));
      env.wr(R_DMA_RD_INDEX, 32'(env.board.read_index));
      env.cycles(100_000);
      env.rd(R_DMA_WR_INDEX, data);
      tb_log::check(data == stopped_index, "DMA_WR_INDEX moved while the DMA was stopped");
    end

    // Clear the error and resend
    tb_log::note("restarting the DMA");
    env.mem.error_burst = -1;
    env.wr(R_DMA_STATUS, 32'(1 << DMA_ERROR));
    env.wr(R_IRQ_STATUS, 32'(1 << IRQ_DMA_ERROR));
    env.dma_polling = 1'b1;
    run_for_ms(4);
    env.rd(R_DMA_STATUS, data);
    tb_log::check(!data[DMA_ERROR] && !data[DMA_STOPPED], $sformatf(
                  "DMA_STATUS 0x%08h after the restart", data));
    finish_records(1'b1);
  endtask

  // Reject commands to stopped channels
  task cmd_stopped_channel();
    logic [1:0] resp;
    logic [31:0] status;
    longint start_block;

    bring_up(1);
    start_mixed(8, 1, 'h02);
    run_for_ms(6);

    tb_log::note("stopping channel 1, then a retune and a second stop");
    wait_mid_integration(1);
    fw.stop(1, resp);
    expect_result(1, 1, "stop");
    fw.retune(1, firmware::fcw_of(fw.band_if_hz[0] + 1000.0), resp);
    tb_log::check(resp == AXI_RESP_OKAY, $sformatf("retune to a stopped channel answered %0d", resp
                  ));
    expect_result(1, 2, "retune to a stopped channel");
    compare_cmd_status(1, "after a retune to a stopped channel");
    fw.stop(1, resp);
    tb_log::check(resp == AXI_RESP_OKAY, $sformatf("second stop answered %0d", resp));
    expect_result(1, 2, "second stop");
    compare_cmd_status(1, "after a second stop");

    // Start it on a new satellite
    tb_log::note("starting channel 1 on a new satellite");
    add_channel(1, 0, SIG_BPSK1, 40, 45.0, random_doppler(), 401.5);
    start_block = env.time_now() / 4092 + 4;
    start_near(1, start_block);
    expect_result(1, 1, "start after rejected commands");
    env.rd(fw.page(1) + R_CMD_STATUS, status);
    tb_log::check(status[21:20] != 2'd0, $sformatf(
                  "channel 1 state %0d after its start", status[21:20]));
    run_for_ms(10);
    finish_records(1'b0);
    check_invariants(0, 8, 8);
    check_generation(1, 2);
  endtask

  // Cancel a start with a stop
  task stop_cancels_start();
    logic [1:0] resp;
    logic [31:0] status;
    longint far_block;
    longint start_block;

    bring_up(1);
    start_mixed(8, 1, 'h20);
    run_for_ms(3);

    tb_log::note("channel 5: stop, then a start sixty blocks ahead and its cancelling stop");
    stop_running(5);
    add_channel(5, 0, SIG_BPSK1, 41, 45.0, random_doppler(), 12.5);
    far_block = env.time_now() / 4092 + 60;
    start_near(5, far_block);
    expect_result(5, 1, "far start");
    fw.stop(5, resp);
    expect_result(5, 1, "stop of a waiting start");
    env.rd(fw.page(5) + R_CMD_STATUS, status);
    tb_log::check(status[21:20] == 2'd0, $sformatf(
                  "channel 5 state %0d after the stop", status[21:20]));

    // Check the channel stays silent
    run_for_ms(10);
    env.dma_service();
    env.rd(fw.page(5) + R_CHAN_STATE, status);
    tb_log::check(status[1:0] == 2'b00, $sformatf("CHAN_STATE of channel 5 is 0x%08h", status));
    foreach (env.board.history[k]) begin
      tb_log::check(
          !(env.board.history[k].channel == 5 &&
                      env.board.history[k].time_stamp >= 4092 * far_block),
          $sformatf(
          "channel 5 published a record at %0d after its start was cancelled",
          env.board.history[k].time_stamp
          ));
    end

    // Start the channel again
    start_block = env.time_now() / 4092 + 4;
    start_near(5, start_block);
    expect_result(5, 1, "start after the cancelled one");
    run_for_ms(8);
    finish_records(1'b0);
    check_invariants(0, 8, 7);
    check_generation(5, 3);
  endtask

  // Break just after a boundary
  // The new integration is flagged, not the one being replayed.
  task break_after_boundary();
    bring_up((1 << env.num_bands) - 1);
    start_mixed(8, (1 << env.num_bands) - 1);
    run_for_ms(5);
    for (int unsigned k = 0; k < 3; k++) begin
      longint at = next_epoch(0, env.time_now() + 4092) + 300 + 1000 * k;
      tb_log::note($sformatf("sample-domain break near time index %0d", at));
      env.wait_time(at);
      env.sample_break($urandom_range(8), 2);
      env.resync_after_break();
      run_for_ms(4);
    end
    finish_records(1'b0);
    check_breaks_flagged(8);
    check_invariants(0, 8, 8);
  endtask

  // Boundaries before latches
  task latch_every_round();
    longint start_block;
    longint latch_block;

    bring_up(1);
    meas_period_ms = 1;
    meas_offset_sample = 2000;
    latch_block = env.time_now() / 4092 + 10;
    meas_offset_blocks = 32'(latch_block % 10);
    for (int unsigned channel = 0; channel < 8; channel++) begin
      real doppler = real'(int'($urandom_range(200)) - 100);
      real rate = (10.23e6 * band_k(
          0
      ) / (10 * band_k(
          0
      ))) * (1.0 + doppler / (band_k(
          0
      ) * 10.23e6)) / 40.92e6;
      longint epoch_time = 4092 * latch_block + meas_offset_sample - 1 - (channel % 3);
      real phase = 1023.0 - rate * real'(epoch_time - env.time_of_gen0);
      phase = phase - 1023.0 * $floor(phase / 1023.0);
      add_channel(channel, 0, SIG_BPSK1, channel, 45.0, doppler, phase);
    end
    fw.measure(meas_period_ms, meas_offset_blocks, meas_offset_sample);
    start_block = latch_block - 5;
    for (int unsigned channel = 0; channel < 8; channel++) begin
      start_near(channel, start_block, 0.0, 0.0);
    end
    run_for_ms(env.duration_ms < 12 ? 12 : env.duration_ms);
    finish_records(1'b0);
    check_invariants(0, 8, 8);
  endtask

  // Enable a band late
  task band_late_enable();
    longint start_block;
    if (env.num_bands < 2) begin
      tb_log::fail("this case needs a build with two bands or more");
      return;
    end
    bring_up(1);
    start_mixed(4, 1);
    run_for_ms(5);

    tb_log::note("enabling band 1");
    fw.enable_band(1);
    for (int unsigned channel = 4; channel < 8; channel++) begin
      add_channel(channel, 1, SIG_BPSK10, channel, 45.0, random_doppler(), real'($urandom_range(
                  10000)) + 0.3);
    end
    start_block = env.time_now() / 4092 + 4;
    for (int unsigned channel = 4; channel < 8; channel++) start_near(channel, start_block);
    run_for_ms(10);
    finish_records(1'b0);
    check_invariants(0, 8, 4);
  endtask

  // Capture a time mark
  task automatic time_mark(output longint mark, output int unsigned phase,
                           output longint unsigned capture_cycle);
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] data;
    longint unsigned raised;
    env.monitor.pulse_time_mark(4, raised);
    capture_cycle = raised + 2;
    env.cycles(20);
    env.rd(R_MARK_LO, low);
    env.rd(R_MARK_HI, high);
    env.rd(R_MARK_PHASE, data);
    mark  = longint'({high, low});
    phase = data[3:0];
  endtask

  // Time mark and PPS
  task pps_mark();
    logic [31:0] data;
    logic [31:0] status;
    longint mark;
    longint second_mark;
    longint start_sample;
    longint unsigned capture_cycle;
    longint unsigned unused_cycle;
    int unsigned phase;
    int unsigned fine = $urandom_range(8);
    int unsigned period = 8184;
    int unsigned width = 100;
    int unsigned first_pulse;

    env.reset_all();
    env.align_time();
    env.cycles(2000);
    env.wr(R_IRQ_ENABLE, 32'(1 << IRQ_PPS | 1 << IRQ_TIME_MARK));

    // Capture a mark
    tb_log::note("time mark");
    time_mark(mark, phase, capture_cycle);
    env.rd(R_MEAS_STATUS, status);
    tb_log::check(status[MEAS_MARK_VALID], "MARK_VALID not set after a time mark");
    tb_log::check(phase <= 8, $sformatf("MARK_PHASE %0d", phase));
    tb_log::check(mark >= env.time_now() - 16 && mark <= env.time_now(), $sformatf(
                  "MARK %0d, time base about %0d", mark, env.time_now()));
    env.rd(R_IRQ_STATUS, data);
    tb_log::check(data[IRQ_TIME_MARK] && env.pins.irq === 1'b1, $sformatf(
                  "IRQ_STATUS 0x%08h and irq %b after a time mark", data, env.pins.irq));
    env.wr(R_IRQ_STATUS, 32'(1 << IRQ_TIME_MARK));

    // Miss a second mark
    env.cycles(500);
    begin
      int unsigned second_phase;
      longint unsigned second_cycle;
      time_mark(second_mark, second_phase, second_cycle);
    end
    env.rd(R_MEAS_STATUS, status);
    tb_log::check(status[MEAS_MARK_MISSED] && second_mark == mark, $sformatf(
                  "second mark: STATUS 0x%08h, MARK %0d then %0d", status, mark, second_mark));

    // Take a fresh mark
    env.wr(R_MEAS_STATUS, 32'(1 << MEAS_MARK_VALID | 1 << MEAS_MARK_MISSED));
    time_mark(mark, phase, capture_cycle);
    tb_log::check(mark > second_mark, $sformatf(
                  "MARK %0d after clearing, before %0d", mark, second_mark));

    // PPS pulses every two blocks
    tb_log::note($sformatf("PPS with fine delay %0d", fine));
    start_sample = ((env.time_now() + 3000) / 4092 + 1) * 4092;
    env.wr(R_PPS_PERIOD, 32'(period));
    env.wr(R_PPS_WIDTH, 32'(width));
    env.wr(R_PPS_START_LO, start_sample[31:0]);
    env.wr(R_PPS_START_HI, start_sample[63:32]);
    first_pulse = env.monitor.pps_rise_cycles.size();
    env.wr(R_PPS_CTRL, {20'd0, 4'(fine), 8'd1});
    env.wait_time(start_sample + 3 * period + 200);

    begin
      int unsigned count = env.monitor.pps_rise_cycles.size() - first_pulse;
      longint unsigned expected = capture_cycle - phase +
          9 * longint'(start_sample - (mark - 1)) + 1 + fine;
      tb_log::check(count == 4, $sformatf("%0d PPS pulses, expected 4", count));
      if (count > 0) begin
        longint unsigned seen = env.monitor.pps_rise_cycles[first_pulse];
        tb_log::check(seen == expected, $sformatf(
                      "first PPS rise in cycle %0d, the time mark puts sample %0d in cycle %0d",
                      seen,
                      start_sample,
                      expected
                      ));
      end
      for (int k = 1; k < count; k++) begin
        longint unsigned spacing = env.monitor.pps_rise_cycles[first_pulse+k] -
            env.monitor.pps_rise_cycles[first_pulse+k-1];
        tb_log::check(spacing == 9 * period, $sformatf(
                      "PPS rises %0d cycles apart, expected %0d", spacing, 9 * period));
      end
      foreach (env.monitor.pps_high_cycles[k]) begin
        tb_log::check(
            env.monitor.pps_high_cycles[k] == 9 * width, $sformatf(
            "PPS high for %0d cycles, expected %0d", env.monitor.pps_high_cycles[k], 9 * width));
      end
    end
    env.rd(R_IRQ_STATUS, data);
    tb_log::check(data[IRQ_PPS], "IRQ_PPS not set by the pulses");

    // Reject a start in the past
    env.wr(R_PPS_CTRL, 32'd0);
    start_sample = env.time_now() - 100;
    env.wr(R_PPS_START_LO, start_sample[31:0]);
    env.wr(R_PPS_START_HI, start_sample[63:32]);
    first_pulse = env.monitor.pps_rise_cycles.size();
    env.wr(R_PPS_CTRL, 32'd1);
    env.cycles(9 * period);
    env.rd(R_MEAS_STATUS, status);
    tb_log::check(status[MEAS_PPS_LATE], "PPS_LATE not set for a start in the past");
    tb_log::check(env.monitor.pps_rise_cycles.size() == first_pulse,
                  "a PPS pulse came from a start in the past");

    // Aim marks at block starts
    begin
      longint lead = 0;
      longint aimed_mark = 1;
      for (int attempt = 0; attempt < 6 && aimed_mark % 4092 != 0; attempt++) begin
        longint target;
        int unsigned aimed_phase;
        env.wr(R_MEAS_STATUS, 32'(1 << MEAS_MARK_VALID | 1 << MEAS_MARK_MISSED));
        target = (env.time_now() / 4092 + 2) * 4092;
        while (env.time_now() < target - lead) env.cycles(1);
        time_mark(aimed_mark, aimed_phase, unused_cycle);
        env.rd(R_MEAS_STATUS, status);
        tb_log::check(
            status[MEAS_MARK_VALID] && aimed_mark >= target - 16 - lead &&
                      aimed_mark <= target + 16 - lead,
            $sformatf(
            "mark aimed at sample %0d: STATUS 0x%08h, MARK %0d", target, status, aimed_mark));
        lead += aimed_mark - target;
        tb_log::note($sformatf("mark aimed at block boundary %0d landed at %0d", target, aimed_mark
                     ));
      end
    end
  endtask

  // Track another channel's satellite
  task automatic copy_channel(int unsigned channel, int unsigned from_channel);
    fw.channels[channel] = fw.channels[from_channel];
    fw.configure_channel(channel);
    fw.set_corr_records(channel, 1'b1);
  endtask

  // Read a 64-bit counter
  task automatic read_counter(input logic [19:0] low_addr, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    env.rd(low_addr, low);
    env.rd(low_addr + 20'h4, high);
    value = {high, low};
  endtask

  // Every channel running
  task capacity();
    int unsigned sats_per_band = 16;
    int unsigned blocks_measured = 20;
    longint start_block;
    longint unsigned overhead_before;
    longint unsigned overhead_after;
    longint unsigned idle_before;
    longint unsigned idle_after;
    logic [31:0] rounds_before;
    logic [31:0] rounds_after;
    logic [31:0] data;

    bring_up((1 << env.num_bands) - 1, 256 * 1024);
    tb_log::note($sformatf("loading %0d satellites", sats_per_band * env.num_bands));

    // One satellite per slot
    for (int unsigned channel = 0; channel < env.num_channels; channel++) begin
      int unsigned band = channel % env.num_bands;
      int unsigned index = channel / env.num_bands;
      if (index < sats_per_band) begin
        int kind = band == 0 ? (index % 2 == 0 ? SIG_BPSK1 : SIG_BOC11) : SIG_BPSK10;
        add_channel(channel, band, kind, band * sats_per_band + index, 45.0, random_doppler(),
                    real'($urandom_range(1000)) + 0.29);
      end else begin
        copy_channel(channel, channel - env.num_bands * sats_per_band);
      end
    end
    fw.measure(meas_period_ms, meas_offset_blocks, meas_offset_sample);
    start_block = env.time_now() / 4092 + 4;
    tb_log::note($sformatf("starting %0d channels at block %0d", env.num_channels, start_block));
    for (int unsigned channel = 0; channel < env.num_channels; channel++) begin
      start_near(channel, start_block, 0.05 * real'(channel / (env.num_bands * sats_per_band)));
    end
    env.wait_time(4092 * (start_block + 2));

    // Measure the scheduler overhead
    read_counter(R_SCHED_OVERHEAD_LO, overhead_before);
    read_counter(R_SCHED_IDLE_LO, idle_before);
    env.rd(R_SCHED_ROUNDS, rounds_before);
    env.wait_time(env.time_now() + 4092 * blocks_measured);
    read_counter(R_SCHED_OVERHEAD_LO, overhead_after);
    read_counter(R_SCHED_IDLE_LO, idle_after);
    env.rd(R_SCHED_ROUNDS, rounds_after);
    begin
      real blocks = real'(rounds_after - rounds_before) / 8.0;
      real overhead = real'(overhead_after - overhead_before) / blocks;
      real idle = real'(idle_after - idle_before) / blocks;
      tb_log::note($sformatf(
                   "%0.1f blocks: overhead %0.0f cycles a block (%0.2f%%), idle %0.0f (%0.2f%%)",
                   blocks,
                   overhead,
                   100.0 * overhead / 36828.0,
                   idle,
                   100.0 * idle / 36828.0
                   ));
      tb_log::check(blocks >= real'(blocks_measured) - 2.0, $sformatf(
                    "only %0.1f blocks replayed in %0d", blocks, blocks_measured));
      tb_log::check(overhead <= 4051.0, $sformatf(
                    "overhead %0.0f cycles per block, cap 4051 (11%%)", overhead));
    end
    env.rd(R_SCHED_MAX_OVERHEAD, data);
    tb_log::note($sformatf("worst round overhead %0d cycles", data));
    tb_log::check(data <= 506, $sformatf("worst round overhead %0d cycles, cap 506", data));

    run_for_ms(env.duration_ms);
    finish_records(1'b0);
    tb_log::check(
        env.board.seen[REC_CORR] >= env.num_channels, $sformatf(
        "%0d correlation records for %0d channels", env.board.seen[REC_CORR], env.num_channels));
  endtask

  // Scenario groups
  `include "bbp_tb_cases_acq.svh"
  `include "bbp_tb_cases_loop.svh"
  `include "bbp_tb_cases_signal.svh"
  `include "bbp_tb_cases_reset.svh"
  `include "bbp_tb_cases_pause.svh"
endclass
