// Loop and lock scenarios

  // Dispatch the loop cases
  task loop_cases(output bit handled);
    handled = 1'b1;
    case (env.scenario)
      "cmd_random": cmd_random();
      "cmd_coast": cmd_coast();
      "retune_mid": retune_mid();
      "sec_index": sec_index();
      "bit_sync": bit_sync();
      "sym_sync": sym_sync();
      "cboc_prompt": cboc_prompt();
      default: handled = 1'b0;
    endcase
  endtask

  // Commands waiting per channel
  int in_flight_op[MAX_CHANNELS];
  bit running[MAX_CHANNELS];
  int unsigned commands_done[8];

  // Stop write times and latches
  longint stop_written_at[MAX_CHANNELS];
  longint stopped_from[MAX_CHANNELS];

  // Start every channel
  task start_every_channel();
    int unsigned sats_per_band = 16;
    longint start_block;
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
      start_near(channel, start_block, 0.03 * real'(channel / (env.num_bands * 16)));
      running[channel] = 1'b1;
      in_flight_op[channel] = 0;
    end
  endtask

  // Newest correlation record
  function longint last_epoch(int unsigned channel, output longint boundary);
    boundary = -1;
    for (int k = env.board.history.size() - 1; k >= 0; k--) begin
      if (env.board.history[k].channel == channel &&
          env.board.history[k].beats[0][7:0] == REC_CORR) begin
        boundary = longint'(env.board.history[k].time_stamp);
        return longint'(env.board.history[k].word1);
      end
    end
    return -1;
  endfunction

  // Overlay length override
  int unsigned overlay_override[MAX_CHANNELS];

  // Overlay index from truth
  function int unsigned true_overlay(int unsigned channel, longint epoch);
    int unsigned length = overlay_override[channel] != 0 ? overlay_override[channel] :
        firmware::ovl_pilot_len(fw.channels[channel].code_len);
    if (length == 0) return 0;
    return int'((start_periods[channel] + epoch) % longint'(length));
  endfunction

  // Compare command status
  task automatic compare_command(int unsigned channel, string what);
    logic [31:0] epoch;
    longint expected;
    compare_cmd_status(channel, what);
    expected = bbp_model_status(env.model, int'(channel), "cmd_epoch");
    env.rd(fw.page(channel) + R_CMD_EPOCH, epoch);
    tb_log::check(epoch == 32'(expected), $sformatf(
                  "%s: CMD_EPOCH of channel %0d is %0d, model %0d", what, channel, epoch, expected));
  endtask

  // Collect completed commands
  task collect_commands();
    for (int unsigned channel = 0; channel < env.num_channels; channel++) begin
      logic [31:0] status;
      if (in_flight_op[channel] == 0) continue;
      env.rd(fw.page(channel) + R_CMD_STATUS, status);
      if (status[0]) continue;
      fw.report_command(channel, status);
      compare_command(channel, $sformatf("opcode %0d", in_flight_op[channel]));
      commands_done[in_flight_op[channel]]++;
      if (in_flight_op[channel] == OP_STOP && status[9:8] == 2'd1) begin
        running[channel] = 1'b0;
        stopped_from[channel] = 4092 * (stop_written_at[channel] / 4092 - 1);
      end
      in_flight_op[channel] = 0;
    end
  endtask

  // Aim each command in turn
  // A command is aimed at its own channel's restore, at the restore of round 0 or nowhere.
  int unsigned aimed[8];

  function void aim_command(int unsigned channel, int unsigned opcode);
    case (aimed[opcode]++ % 3)
      0: begin
        fw.aim = firmware::AIM_RESTORE;
        fw.aim_round = channel % CH_PER_SLICE;
      end
      1: begin
        fw.aim = firmware::AIM_RESTORE;
        fw.aim_round = 0;
      end
      default: fw.aim = firmware::AIM_ANY;
    endcase
  endfunction

  // Command to a stopping channel
  // The stop entry has not reached its restore yet, so the command is rejected at once.
  int unsigned follow_ups;

  task automatic follow_stop(int unsigned channel);
    logic [1:0] resp;
    longint boundary;
    longint epoch = last_epoch(channel, boundary);
    if (follow_ups++ % 2 == 0) begin
      fw.profile_switch(channel, fw.channels[channel].loop_profile ^ 2, resp);
      in_flight_op[channel] = OP_PROFILE;
    end else begin
      if (epoch < 0) epoch = 0;
      fw.secondary(channel, epoch + 2, true_overlay(channel, epoch + 2), resp);
      in_flight_op[channel] = OP_SECONDARY;
    end
    tb_log::check(resp == AXI_RESP_OKAY, $sformatf(
                  "command %0d to channel %0d after its stop answered %0d", in_flight_op[channel],
                  channel, resp));
    if (resp != AXI_RESP_OKAY) in_flight_op[channel] = 0;
  endtask

  // Issue one random command
  task automatic random_command(int unsigned channel);
    logic [1:0] resp;
    int unsigned choice = $urandom_range(99);
    firmware::channel_t ch = fw.channels[channel];
    longint boundary;
    longint epoch = last_epoch(channel, boundary);

    // Restart on the same satellite
    if (!running[channel]) begin
      longint start_block = env.time_now() / 4092 + 3 + $urandom_range(2);
      check.allow_absence(channel, stopped_from[channel], 4092 * start_block - 1);
      aim_command(channel, OP_START);
      start_near(channel, start_block, 0.04, 10.0);
      running[channel] = 1'b1;
      commands_done[OP_START]++;
      return;
    end

    if (choice < 40) begin
      longint fcw = firmware::fcw_of(
          fw.band_if_hz[ch.band] + ch.doppler_hz + real'(int'($urandom_range(40)) - 20));
      aim_command(channel, OP_RETUNE);
      fw.retune(channel, fcw, resp);
      in_flight_op[channel] = OP_RETUNE;
    end else if (choice < 65) begin
      int unsigned profile = ch.loop_profile ^ 2;
      aim_command(channel, OP_PROFILE);
      fw.profile_switch(channel, profile, resp);
      in_flight_op[channel] = OP_PROFILE;
    end else if (choice < 90) begin
      longint target;
      if (epoch < 0) return;
      target = epoch + longint'($urandom_range(9)) - 2;
      aim_command(channel, OP_SECONDARY);
      fw.secondary(channel, target, true_overlay(channel, target), resp);
      in_flight_op[channel] = OP_SECONDARY;
    end else begin
      aim_command(channel, OP_STOP);
      stop_written_at[channel] = env.time_now();
      fw.stop(channel, resp);
      in_flight_op[channel] = OP_STOP;
    end
    tb_log::check(resp == AXI_RESP_OKAY, $sformatf(
                  "command %0d to channel %0d answered %0d", in_flight_op[channel], channel, resp));
    if (resp != AXI_RESP_OKAY) in_flight_op[channel] = 0;
  endtask

  // Random commands on every channel
  task cmd_random();
    longint finish;
    int unsigned issued = 0;
    firmware::loop_profile_t lp;

    bring_up((1 << env.num_bands) - 1, 256 * 1024);

    // Give profiles 2 and 3 other gains
    lp = firmware::tracking_profile();
    lp.c_pll_p = 9000;
    lp.c_fll = 2000;
    fw.set_loop_profile(2, lp);
    lp.mode = 1;
    fw.set_loop_profile(3, lp);

    start_every_channel();
    env.wait_time(4092 * (fw.channels[0].start_block + 12));

    // Write commands at random cycles
    finish = env.time_now() + 40920 * longint'(env.duration_ms);
    while (env.time_now() < finish) begin
      int unsigned waiting = 0;
      int unsigned channel = $urandom_range(env.num_channels - 1);
      int unsigned gap = $urandom_range(12000, 400);
      int unsigned entries = env.pins.stop_entries;

      // Wait or follow a stop entry
      for (int unsigned waited = 0; waited < gap; waited += 50) begin
        if (env.pins.stop_entries != entries) break;
        env.cycles(50);
      end
      if (env.pins.stop_entries != entries) begin
        int unsigned stopped = env.pins.stop_entry_channel;
        env.cycles(20);
        collect_commands();
        if (stopped < env.num_channels && in_flight_op[stopped] == 0 && !running[stopped]) begin
          follow_stop(stopped);
          issued++;
        end
        continue;
      end
      collect_commands();

      // Restart every other pass
      if ($urandom_range(1) == 0) begin
        for (int unsigned k = 0; k < env.num_channels; k++) begin
          if (!running[k] && in_flight_op[k] == 0) channel = k;
        end
      end
      foreach (in_flight_op[k]) if (in_flight_op[k] != 0) waiting++;
      if (waiting >= 8 || in_flight_op[channel] != 0) continue;
      random_command(channel);
      issued++;
      if (issued % 50 == 0) begin
        tb_log::note($sformatf(
                     "%0d commands issued, time index %0d, %s",
                     issued,
                     env.time_now(),
                     env.board.summary()
                     ));
      end
    end

    // Let the last commands complete
    // A secondary-index command can wait for seven E1 periods.
    collect_all_commands();
    tb_log::note($sformatf(
                 "%0d commands: %0d starts, %0d stops, %0d retunes, %0d secondary, %0d switches",
                 issued,
                 commands_done[OP_START],
                 commands_done[OP_STOP],
                 commands_done[OP_RETUNE],
                 commands_done[OP_SECONDARY],
                 commands_done[OP_PROFILE]
                 ));
    tb_log::check(commands_done[OP_RETUNE] > 0 && commands_done[OP_STOP] > 0 &&
                  commands_done[OP_SECONDARY] > 0 && commands_done[OP_PROFILE] > 0,
                  "every kind of command was served");
    finish_records(1'b0);

    // Excuse stopped channels
    for (int unsigned channel = 0; channel < env.num_channels; channel++) begin
      record_board::record_t history[$];
      if (running[channel]) continue;
      check.corr_records(channel, history);
      if (history.size() > 0) check.allow_absence(channel, stopped_from[channel], 64'h7FFF_FFFF_FFFF);
    end
  endtask

  // Complete and compare
  task collect_all_commands();
    for (int poll = 0; poll < 4000; poll++) begin
      int unsigned waiting = 0;
      collect_commands();
      foreach (in_flight_op[k]) if (in_flight_op[k] != 0) waiting++;
      if (waiting == 0) break;
      env.cycles(4000);
    end
    foreach (in_flight_op[k]) begin
      tb_log::check(in_flight_op[k] == 0, $sformatf(
                    "channel %0d: command %0d never completed", k, in_flight_op[k]));
    end
  endtask

  // Commands at dump bursts and coasts
  // The sample clock runs 12.4% fast.
  task cmd_coast();
    int unsigned list[$];
    int unsigned started[$];
    longint start_block;
    longint boundary;
    longint epoch;
    longint target;
    logic [1:0] resp;
    firmware::loop_profile_t lp;
    int unsigned opcodes[$] = '{OP_RETUNE, OP_PROFILE, OP_SECONDARY, OP_STOP, OP_START};
    int unsigned targets[$] = '{1, 2, 3, 4, 5, 7};

    bring_up((1 << env.num_bands) - 1, 256 * 1024);
    lp = firmware::tracking_profile();
    lp.c_pll_p = 9000;
    lp.c_fll = 2000;
    fw.set_loop_profile(2, lp);

    // Place the satellites
    // One L5 satellite sits on round 0 of every slice so that their dumps arrive together. Channel
    // 7 takes no command, because round 7 coasts and the monitor reports a coast only at the
    // round's run cycle, after the command write.
    add_channel(0, 1, SIG_BPSK10, 16, 45.0, random_doppler(), real'($urandom_range(10000)) + 0.29);
    list.push_back(0);
    for (int unsigned slice = 1; slice < env.num_slices; slice++) begin
      copy_channel(CH_PER_SLICE * slice, 0);
      list.push_back(CH_PER_SLICE * slice);
    end
    foreach (targets[k]) begin
      if (targets[k] == 3) begin
        add_channel(targets[k], 1, SIG_BPSK10, 17, 45.0, random_doppler(),
                    real'($urandom_range(10000)) + 0.61);
      end else begin
        add_channel(targets[k], 0, SIG_BPSK1, targets[k], 45.0, random_doppler(),
                    real'($urandom_range(1000)) + 0.47);
      end
      list.push_back(targets[k]);
    end
    foreach (in_flight_op[k]) in_flight_op[k] = 0;

    // Start all but channel 5
    fw.measure(meas_period_ms, meas_offset_blocks, meas_offset_sample);
    start_block = env.time_now() / 4092 + 4;
    foreach (list[k]) begin
      if (list[k] == 5) continue;
      start_near(list[k], start_block, 0.03);
      running[list[k]] = 1'b1;
      started.push_back(list[k]);
    end
    env.wait_time(4092 * (start_block + 14));

    // Hold the record checks
    // The model must know every coast of a block before it computes that block.
    env.dma_service();
    env.dma_polling = 1'b0;
    env.hold_updates = 1'b1;
    coasts_fed = env.pins.coasts;
    tb_log::note("sample clock 12.4% fast");
    env.pins.sample_period_scale = 1.0 / 1.124;

    // Command in a dump burst
    // The burst can be one integration away, so the command names an epoch three integrations
    // ahead.
    epoch = last_epoch(CH_PER_SLICE, boundary);
    tb_log::check(epoch >= 0, "no correlation record of channel 8 before the burst command");
    target = epoch + (env.time_now() - boundary) / longint'(integration_samples(CH_PER_SLICE)) + 3;
    fw.aim = firmware::AIM_BURST;
    fw.secondary(CH_PER_SLICE, target, true_overlay(CH_PER_SLICE, target), resp);
    tb_log::check(resp == AXI_RESP_OKAY, $sformatf("secondary-index command answered %0d", resp));
    tb_log::note($sformatf("secondary index of channel %0d written in a dump burst", CH_PER_SLICE));
    in_flight_op[CH_PER_SLICE] = OP_SECONDARY;

    // Commands in coasted rounds
    // The coasts seen so far are fed before each command, whose write then waits for the next
    // coasted round.
    foreach (opcodes[k]) begin
      int unsigned channel = targets[k];
      feed_coasts(started);
      fw.aim = firmware::AIM_COAST;
      case (opcodes[k])
        OP_RETUNE: begin
          firmware::channel_t ch = fw.channels[channel];
          fw.retune(channel, firmware::fcw_of(fw.band_if_hz[ch.band] + ch.doppler_hz + 12.0), resp);
        end
        OP_PROFILE: fw.profile_switch(channel, fw.channels[channel].loop_profile ^ 2, resp);
        OP_SECONDARY: begin
          epoch = last_epoch(channel, boundary);
          target = epoch + (env.time_now() - boundary) / longint'(integration_samples(channel)) + 4;
          fw.secondary(channel, target, true_overlay(channel, target), resp);
        end
        OP_STOP: begin
          stop_written_at[channel] = env.time_now();
          fw.stop(channel, resp);
        end
        default: begin
          // Name a block past the coast
          longint now_block = env.time_now() / 4092;
          if (longint'(env.pins.restore_block) > now_block) now_block = longint'(env.pins.restore_block);
          start_near(channel, now_block + 12, 0.03);
          running[channel] = 1'b1;
          started.push_back(channel);
          resp = AXI_RESP_OKAY;
        end
      endcase
      tb_log::check(resp == AXI_RESP_OKAY, $sformatf(
                    "command %0d to channel %0d in a coasted round answered %0d", opcodes[k],
                    channel, resp));
      tb_log::note($sformatf("command %0d to channel %0d written in a coasted round of block %0d",
                             opcodes[k], channel, env.pins.restore_block));
      if (opcodes[k] != OP_START) in_flight_op[channel] = int'(opcodes[k]);

      // Let the coasted round end
      while (env.pins.coasting) env.cycles(1);
      env.cycles(4);
    end
    run_coasting_ms(env.duration_ms, started);
    env.pins.sample_period_scale = 1.0;
    tb_log::note("sample clock back at 40.92 MHz");
    run_coasting_ms(2, started);
    feed_coasts(started);
    tb_log::note($sformatf("%0d coasted rounds, %0d coasts of the channels under test",
                           env.pins.coasts, coasted_channel_blocks));
    tb_log::check(coasted_channel_blocks > 0, "no channel under test coasted");
    env.hold_updates = 1'b0;
    env.dma_polling = 1'b1;

    // Complete, drain and check
    collect_all_commands();
    run_for_ms(1);
    env.cycles(40_000);
    env.dma_polling = 1'b0;
    env.cycles(8000);
    env.dma_service();
    env.board.finish_deferred();
    env.check_updates_reported();
    tb_log::note(env.board.summary());
    tb_log::check(env.board.seen[REC_CORR] > 0, "no correlation record arrived");
    expect_value(R_LOOP_LATE_COUNT, 32'd0, "LATE_COUNT");
    foreach (list[k]) begin
      if (!running[list[k]]) check.allow_absence(list[k], stopped_from[list[k]], 64'h7FFF_FFFF_FFFF);
    end
    coast_invariants(list);
  endtask

  // Run the invariants
  // Round 7 coasts, so its channels are checked for order only.
  task coast_invariants(int unsigned list[$]);
    int unsigned checked[$];
    int unsigned ranges = 0;
    int unsigned skipped_total = 0;
    int unsigned sets;
    invariants_run = 1'b1;
    foreach (list[k]) begin
      record_board::record_t history[$];
      int unsigned skipped;
      check.corr_records(list[k], history);
      if (history.size() == 0) continue;
      check.allow_absence(list[k], 0, longint'(history[0].time_stamp));
      void'(check.check_tiling(list[k], integration_samples(list[k]),
                               list[k] % CH_PER_SLICE != CH_PER_SLICE - 1));
      ranges += check.check_delta_range(list[k], skipped);
      skipped_total += skipped;
      checked.push_back(list[k]);
    end
    sets = check.check_common_latch(meas_period_ms, meas_offset_blocks, meas_offset_sample,
                                    checked.size());
    tb_log::note($sformatf("invariants over %0d channels: %0d sets, %0d delta-range steps checked, %0d skipped",
                           checked.size(), sets, ranges, skipped_total));
    tb_log::check(sets > 0, "no measurement set to check");
    tb_log::check(ranges > 0, "no delta-range step to check");
  endtask

  // Retunes in mid-integration
  task retune_mid();
    int unsigned count = 16;
    int unsigned retunes = 0;
    longint finish;
    logic [31:0] counts;

    bring_up(1);
    for (int unsigned channel = 0; channel < count; channel++) begin
      add_channel(channel, 0, channel % 2 == 0 ? SIG_BPSK1 : SIG_BOC11, channel, 45.0,
                  random_doppler(), real'($urandom_range(1022)) + 0.43);
    end
    fw.measure(meas_period_ms, meas_offset_blocks, meas_offset_sample);
    begin
      longint start_block = env.time_now() / 4092 + 4;
      for (int unsigned channel = 0; channel < count; channel++) start_near(channel, start_block);
      env.wait_time(4092 * (start_block + 30));
    end

    // Retune near the Doppler
    finish = env.time_now() + 40920 * longint'(env.duration_ms);
    while (env.time_now() < finish) begin
      int unsigned channel = $urandom_range(count - 1);
      firmware::channel_t ch = fw.channels[channel];
      real length = integration_samples(channel);
      longint now = env.time_now();
      longint epoch = next_epoch(channel, now);
      longint target = epoch - longint'(length * (0.15 + 0.7 * real'($urandom_range(1000)) / 1000.0));
      logic [1:0] resp;
      if (target < now + 100) target += longint'(length);
      env.wait_time(target);
      fw.retune(channel, firmware::fcw_of(
                fw.band_if_hz[ch.band] + ch.doppler_hz + real'(int'($urandom_range(8)) - 4)), resp);
      tb_log::check(resp == AXI_RESP_OKAY, $sformatf("retune of channel %0d answered %0d", channel,
                                                     resp));
      expect_result(channel, 1, "retune in mid-integration");
      compare_command(channel, "retune in mid-integration");
      retunes++;
      if (retunes % 10 == 0) tb_log::note($sformatf("%0d retunes, %s", retunes,
                                                    env.board.summary()));
    end
    run_for_ms(5);
    finish_records(1'b0);
    check_invariants(0, count, count);

    // Allow a slip
    // The loops are still pulling in during this short run, and retunes up to 4 Hz off move the
    // phase past pli_threshold.
    for (int unsigned channel = 0; channel < count; channel++) begin
      env.rd(fw.page(channel) + 20'h18C, counts);
      tb_log::check(counts == 32'(bbp_model_status(env.model, int'(channel), "counts")), $sformatf(
                    "channel %0d COUNTS 0x%08h, model 0x%08h",
                    channel,
                    counts,
                    bbp_model_status(
                        env.model, int'(channel), "counts"
                    )
                    ));
      if (counts[31:24] != 8'd0) begin
        tb_log::note($sformatf("channel %0d counted %0d slips", channel, counts[31:24]));
      end
    end
    tb_log::note($sformatf("%0d retunes", retunes));
  endtask

  // Overlay index of a dump
  function int record_overlay(int unsigned channel, longint epoch);
    foreach (env.board.history[k]) begin
      if (env.board.history[k].channel == channel &&
          env.board.history[k].beats[0][7:0] == REC_CORR &&
          longint'(env.board.history[k].word1) == epoch) begin
        return int'(env.board.history[k].beats[5][42:32]);
      end
    end
    return -1;
  endfunction

  // Secondary-index commands at edges
  task sec_index();
    longint start_block;
    longint first_edge;
    longint target[3];
    int unsigned index[3];
    int expected[3];
    logic [1:0] resp;

    // Epochs on block starts
    bring_up(1);
    start_block = env.time_now() / 4092 + 8;
    first_edge = start_block + 30;
    for (int unsigned channel = 0; channel < 3; channel++) begin
      real doppler = real'(int'($urandom_range(600)) - 300);
      real phase = channel < 2 ? phase_for_epoch(0, 4092, 1540, doppler, 4092 * first_edge) :
          311.7;
      add_channel(channel, 0, SIG_BOC11, channel, 48.0, doppler, phase);
    end
    fw.channels[1].int_periods = 2;
    fw.configure_channel(1);
    fw.measure(meas_period_ms, meas_offset_blocks, meas_offset_sample);
    for (int unsigned channel = 0; channel < 3; channel++) start_near(channel, start_block, 0.0, 0.0);

    // Name epochs on block edges
    // The index is five ahead of the truth so that the change shows in the records.
    env.wait_time(4092 * (first_edge + 20));
    target[0] = 3;
    target[1] = 4;
    for (int unsigned channel = 0; channel < 2; channel++) begin
      index[channel] = (true_overlay(channel, target[channel]) + 5) % 25;
      expected[channel] = 1;
      tb_log::note($sformatf(
                   "channel %0d: naming epoch %0d, at block %0d, with index %0d",
                   channel,
                   target[channel],
                   first_edge + 40 * (target[channel] - 1),
                   index[channel]
                   ));
      fw.secondary(channel, target[channel], index[channel], resp);
      tb_log::check(resp == AXI_RESP_OKAY, "secondary-index command answered with an error");
    end

    // Name a past epoch
    target[2] = 0;
    index[2] = true_overlay(2, 0);
    expected[2] = 3;
    fw.secondary(2, target[2], index[2], resp);
    tb_log::check(resp == AXI_RESP_OKAY, "secondary-index command answered with an error");

    for (int unsigned channel = 0; channel < 3; channel++) begin
      expect_result(channel, expected[channel], "secondary-index command");
      compare_command(channel, "secondary-index command");
    end
    env.wait_time(4092 * (first_edge + 40 * 3 + 20));
    finish_records(1'b0);

    // Check the named index
    for (int unsigned channel = 0; channel < 2; channel++) begin
      int seen = record_overlay(channel, target[channel]);
      longint edge_time = 4092 * (first_edge + 40 * (target[channel] - 1));
      tb_log::check(seen == int'(index[channel]), $sformatf(
                    "channel %0d: overlay index %0d at epoch %0d, named %0d",
                    channel,
                    seen,
                    target[channel],
                    index[channel]
                    ));
      foreach (env.board.history[k]) begin
        if (env.board.history[k].channel == channel &&
            env.board.history[k].beats[0][7:0] == REC_CORR &&
            longint'(env.board.history[k].word1) == target[channel]) begin
          longint boundary = longint'(env.board.history[k].time_stamp);
          tb_log::note($sformatf(
                       "channel %0d: boundary of epoch %0d at %0d, block edge %0d",
                       channel,
                       target[channel],
                       boundary,
                       edge_time
                       ));
          tb_log::check(boundary >= edge_time - 2 && boundary <= edge_time + 2, $sformatf(
                        "channel %0d: epoch %0d is not on the block edge %0d", channel,
                        target[channel], edge_time));
        end
      end
    end
  endtask

  // Print a channel's loop state
  task automatic note_loop_state(int unsigned channel, string label);
    for (int k = env.board.history.size() - 1; k >= 0; k--) begin
      if (env.board.history[k].channel == channel &&
          env.board.history[k].beats[0][7:0] == REC_MEAS_CHANNEL) begin
        acq_track_point_t point = acq_track_point(env.board.history[k]);
        firmware::channel_t ch = fw.channels[channel];
        real error_hz = real'(point.carr_fcw) * 40.92e6 / 281474976710656.0 -
            (fw.band_if_hz[ch.band] + ch.doppler_hz);
        tb_log::note($sformatf(
                     "%s, channel %0d: carrier error %.2f Hz, pli %0d, cn0 %.1f, lock %0b%0b",
                     label,
                     channel,
                     error_hz,
                     point.pli,
                     real'(point.cn0) / 256.0,
                     point.code_lock,
                     point.phase_lock
                     ));
        return;
      end
    end
    tb_log::note($sformatf("%s, channel %0d: no measurement record yet", label, channel));
  endtask

  // Bit sync and loss
  task bit_sync();
    int unsigned count = 2;
    int unsigned window = 40;
    int unsigned offset[2];
    bit found[2];
    longint start_block;
    firmware::sync_t sync;
    logic [31:0] status;
    logic [31:0] lock;
    int unsigned unlocked_ms[2];
    int unsigned windows = env.duration_ms / window < 7 ? 5 : env.duration_ms / window - 2;

    bring_up(1);
    sync = firmware::sync_off();
    sync.bit_en = 1'b1;
    sync.bit_window = window;
    sync.bit_min = 1;
    sync.bit_margin = 1;
    for (int unsigned channel = 0; channel < count; channel++) begin
      add_channel(channel, 0, SIG_BPSK1, channel, 48.0, random_doppler(),
                  real'($urandom_range(1022)) + 0.5);
      fw.set_sync(channel, sync);
    end
    fw.measure(meas_period_ms, meas_offset_blocks, meas_offset_sample);
    start_block = env.time_now() / 4092 + 4;
    for (int unsigned channel = 0; channel < count; channel++) begin
      start_near(channel, start_block);

      // Bit edge timing
      // Bits begin at generator epochs that are multiples of 20, and the dump with epoch count e
      // holds generator epoch start_periods + e - 1.
      offset[channel] = int'(((1 - start_periods[channel]) % 20 + 20) % 20);
      found[channel] = 1'b0;
      tb_log::note($sformatf("channel %0d: bit edges at epoch offset %0d", channel,
                             offset[channel]));
    end

    // Poll lock and sync
    // A window that began before phase lock can count sign changes of the pull-in, so an offset is
    // judged only after two whole windows of phase lock.
    for (int unsigned channel = 0; channel < count; channel++) unlocked_ms[channel] = 0;
    for (int unsigned ms = 1; ms <= windows * window; ms++) begin
      env.cycles(368_280);
      for (int unsigned channel = 0; channel < count; channel++) begin
        env.rd(fw.page(channel) + 20'h184, lock);
        if (!lock[0]) unlocked_ms[channel] = ms;
        if (ms % 10 == 0) note_loop_state(channel, $sformatf("%0d ms", ms));
      end
      if (ms % window != 0) continue;
      for (int unsigned channel = 0; channel < count; channel++) begin
        bit judged = unlocked_ms[channel] + 2 * window <= ms;
        env.rd(fw.page(channel) + R_SYNC_STATUS, status);
        compare_lock_register(channel, R_SYNC_STATUS, "sync_status");
        tb_log::note($sformatf(
                     "%0d ms, channel %0d: last out of phase lock at %0d ms, bit sync %0b at offset %0d%s",
                     ms,
                     channel,
                     unlocked_ms[channel],
                     status[0],
                     status[12:8],
                     judged ? "" : " (not judged)"
                     ));
        if (status[0] && judged) begin
          tb_log::check(status[12:8] == 5'(offset[channel]), $sformatf(
                        "channel %0d: bit sync at offset %0d, the bits begin at %0d",
                        channel,
                        status[12:8],
                        offset[channel]
                        ));
          found[channel] = 1'b1;
        end
      end
    end
    for (int unsigned channel = 0; channel < count; channel++) begin
      tb_log::check(found[channel], $sformatf("channel %0d never declared bit sync in phase lock",
                                              channel));
    end

    // Stop the data bits
    for (int unsigned channel = 0; channel < count; channel++) begin
      tb_log::check(bbp_model_sat_set(env.model, fw.channels[channel].sat, "data_bits", 0) >= 0,
                    "model refused a satellite setting");
    end
    tb_log::note("data bits stopped");
    run_for_ms(2 * window + 5);
    for (int unsigned channel = 0; channel < count; channel++) begin
      env.rd(fw.page(channel) + R_SYNC_STATUS, status);
      tb_log::check(status[0] == 1'b0, $sformatf(
                    "channel %0d keeps bit sync without data bits (0x%08h)", channel, status));
      compare_lock_register(channel, R_SYNC_STATUS, "sync_status");
    end
    finish_records(1'b0);
  endtask

  // Compare a lock register
  task automatic compare_lock_register(int unsigned channel, logic [19:0] offset, string field);
    logic [31:0] value;
    longint expected;
    env.feed_monitors();
    void'(bbp_model_run_to(env.model, env.time_now() - 3 * 4092));
    env.rd(fw.page(channel) + offset, value);
    expected = bbp_model_status(env.model, int'(channel), field);
    tb_log::check(value == 32'(expected), $sformatf(
                  "channel %0d %s 0x%08h, model 0x%08h", channel, field, value, expected));
  endtask

  // Overlay bits of a slot
  function logic [31:0] overlay_pattern(int unsigned slot, int unsigned base, int unsigned length);
    logic [31:0] pattern = '0;
    for (int unsigned bit_index = 0; bit_index < length; bit_index++) begin
      int unsigned position = base + bit_index;
      logic [31:0] word = bbp_model_code_word(env.model, int'(slot), int'(640 + position / 32));
      pattern[bit_index] = word[position%32];
    end
    return pattern;
  endfunction

  // Costas profile for sym_sync
  // The replica starts off its overlay phase, so the prompt changes sign wherever the two overlays
  // differ.
  static function firmware::loop_profile_t boc_1ms_profile();
    return firmware::loop_design(firmware::pll_bandwidth(1.0e-3),
                                 firmware::fll_bandwidth(1.0e-3, 1'b0),
                                 firmware::dll_bandwidth(), 1.0e-3,
                                 firmware::code_slope(3.0, 0.2), 1'b1);
  endfunction

  // Symbol sync and alignment
  // Each channel starts seven bits off its overlay phase and is aligned with the secondary-index
  // command from the phase it found. The first channel's data code must follow its pilot's
  // alignment.
  task sym_sync();
    int unsigned window[3] = '{40, 30, 50};
    int unsigned length[3] = '{20, 10, 25};
    int unsigned unlocked_ms[3];
    int unsigned lock_limit_ms = 400;
    longint start_block;
    longint aligned_epoch[3];
    int unsigned data_list[$];
    logic [31:0] status;
    logic [31:0] sym_epoch;
    logic [31:0] sym_index;
    logic [1:0] resp;

    bring_up(3);

    // Data in phase with the pilot
    // The pilot overlay is 10 bits long too, because a data code is searched with a pilot length
    // equal to its own.
    add_channel(0, 1, SIG_BPSK10, 0, 50.0, random_doppler(), 2100.3);
    add_channel(1, 1, SIG_BPSK10, 1, 50.0, random_doppler(), 4321.9, 1'b0);
    tb_log::check(bbp_model_slot_codes(env.model, 1, 10230, 10230, 10, 10, 1024) >= 0,
                  "model refused the codes");
    tb_log::check(bbp_model_sat_set(env.model, fw.channels[1].sat, "data_phase_cycles", 0.0) >= 0,
                  "model refused a satellite setting");
    fw.load_codes(1);
    overlay_override[1] = 10;
    env.wr(fw.page(1) + 20'h008, {4'd0, 12'd10, 4'd0, 12'd10});
    fw.model_channel_set(1, "ovl_pilot_len", 10);
    fw.model_channel_set(1, "ovl_data_len", 10);

    // BOC(1,1) with a 25-bit overlay
    add_channel(2, 0, SIG_BOC11, 2, 50.0, random_doppler(), 500.2, 1'b0);
    tb_log::check(bbp_model_slot_codes(env.model, 2, 1023, 1023, 25, 0, 0) >= 0,
                  "model refused the codes");
    fw.load_codes(2);
    fw.channels[2].code_len = 1023;
    fw.channels[2].loop_profile = 2;
    firmware::note_profile(2, boc_1ms_profile());
    fw.set_loop_profile(2, boc_1ms_profile());
    fw.configure_channel(2);
    overlay_override[2] = 25;
    env.wr(fw.page(2) + 20'h008, {4'd0, 12'd0, 4'd0, 12'd25});
    fw.model_channel_set(2, "ovl_pilot_len", 25);

    for (int unsigned channel = 0; channel < 3; channel++) begin
      firmware::sync_t sync = firmware::sync_off();
      sync.sym_en = 1'b1;
      sync.sym_source = channel == 1;
      sync.sym_length = length[channel] - 1;
      sync.pattern = overlay_pattern(channel, channel == 1 ? 1024 : 0, length[channel]);
      sync.sym_window = window[channel];
      sync.sym_min = length[channel];
      sync.sym_margin = length[channel] / 2;
      fw.set_sync(channel, sync);
    end
    fw.measure(meas_period_ms, meas_offset_blocks, meas_offset_sample);

    // Start seven bits ahead
    start_block = env.time_now() / 4092 + 4;
    for (int unsigned channel = 0; channel < 3; channel++) begin
      firmware::channel_t ch = fw.channels[channel];
      real phase = true_code_phase(channel, 4092 * start_block);
      real periods = $floor(phase / real'(ch.code_len));
      real in_code = phase - periods * real'(ch.code_len);
      longint frac = longint'((in_code - $floor(in_code)) * 281474976710656.0);
      start_periods[channel] = longint'(periods);
      fw.start(channel, start_block, int'($floor(in_code)), frac,
               (true_overlay(channel, 0) + 7) % length[channel], firmware::fcw_of(
               fw.band_if_hz[ch.band] + ch.doppler_hz), resp);
      tb_log::check(resp == AXI_RESP_OKAY, $sformatf("start of channel %0d answered %0d", channel,
                                                     resp));
      expect_result(channel, 1, "start seven overlay bits ahead");
    end

    // Wait for settled phase lock
    // The signs are only right once the carrier phase has settled, 100 ms to 200 ms from a random
    // phase.
    for (int unsigned channel = 0; channel < 3; channel++) unlocked_ms[channel] = 0;
    for (int unsigned ms = 1; ms <= lock_limit_ms; ms++) begin
      bit settled = 1'b1;
      env.cycles(368_280);
      for (int unsigned channel = 0; channel < 3; channel++) begin
        logic [31:0] lock;
        env.rd(fw.page(channel) + 20'h184, lock);
        if (!lock[0]) unlocked_ms[channel] = ms;
        if (unlocked_ms[channel] + 2 * window[channel] + 8 > ms) settled = 1'b0;
        if (ms % 20 == 0) note_loop_state(channel, $sformatf("%0d ms", ms));
      end
      if (settled) begin
        tb_log::note($sformatf("every channel has held phase lock for two windows at %0d ms", ms));
        break;
      end
    end
    for (int unsigned channel = 0; channel < 3; channel++) begin
      tb_log::check(unlocked_ms[channel] + 2 * window[channel] + 8 <= lock_limit_ms, $sformatf(
                    "channel %0d last out of phase lock at %0d ms", channel, unlocked_ms[channel]));
    end

    // Align from the reported offset
    // The alignment is aimed three epochs ahead because the newest record lags. The overlay length
    // goes with the command, because two channels have overlays their code length does not imply.
    for (int unsigned channel = 0; channel < 3; channel++) begin
      longint boundary;
      longint target;
      int unsigned aligned;
      env.rd(fw.page(channel) + R_SYNC_STATUS, status);
      env.rd(fw.page(channel) + R_SYM_EPOCH, sym_epoch);
      env.rd(fw.page(channel) + R_SYM_INDEX, sym_index);
      tb_log::note($sformatf(
                   "channel %0d: SYNC_STATUS 0x%08h, SYM_EPOCH %0d, SYM_INDEX %0d",
                   channel,
                   status,
                   sym_epoch,
                   sym_index
                   ));
      compare_lock_register(channel, R_SYNC_STATUS, "sync_status");
      compare_lock_register(channel, R_SYM_EPOCH, "sym_epoch");
      compare_lock_register(channel, R_SYM_INDEX, "sym_index");
      tb_log::check(status[1] == 1'b1 && status[20:16] == 5'(length[channel] - 7), $sformatf(
                    "channel %0d: symbol lock %0b at offset %0d, expected lock at %0d",
                    channel,
                    status[1],
                    status[20:16],
                    length[channel] - 7
                    ));
      tb_log::check(sym_index == 32'(true_overlay(channel, longint'(sym_epoch))), $sformatf(
                    "channel %0d: SYM_INDEX %0d at epoch %0d, the signal has %0d",
                    channel,
                    sym_index,
                    sym_epoch,
                    true_overlay(
                        channel, longint'(sym_epoch)
                    )
                    ));
      target = last_epoch(channel, boundary) + 3 +
          longint'(real'(env.time_now() - boundary) / integration_samples(channel));
      aligned = int'((longint'(sym_index) + target - longint'(sym_epoch)) %
                     longint'(length[channel]));
      fw.secondary(channel, target, aligned, resp, length[channel]);
      expect_result(channel, 1, "alignment from the symbol phase");
      aligned_epoch[channel] = target;
    end

    // Expect offset 0 after hand-off
    run_for_ms(2 * window[2] + 8);
    for (int unsigned channel = 0; channel < 3; channel++) begin
      env.rd(fw.page(channel) + R_SYNC_STATUS, status);
      tb_log::check(status[1] == 1'b1 && status[20:16] == 5'd0, $sformatf(
                    "channel %0d: after alignment symbol lock %0b at offset %0d",
                    channel,
                    status[1],
                    status[20:16]
                    ));
      compare_lock_register(channel, R_SYNC_STATUS, "sync_status");
    end
    finish_records(1'b0);
    check_invariants(0, 3, 3);

    // Check the data overlay
    data_list.push_back(0);
    check_data_symbols(data_list, 10, aligned_epoch[0]);
  endtask

  // CBOC-matched prompt
  task cboc_prompt();
    int unsigned count = 4;
    longint start_block;
    firmware::loop_profile_t lp;
    logic [31:0] cn0[4];

    bring_up(1);
    for (int unsigned selection = 1; selection <= 3; selection++) begin
      lp = firmware::tracking_profile();
      lp.prompt_pll = selection[0];
      lp.prompt_cn0 = selection[1];
      lp.cboc_v = 31243;
      lp.cboc_w = -9880;
      fw.set_loop_profile(4 + selection, lp);
    end
    for (int unsigned channel = 0; channel < count; channel++) begin
      add_channel(channel, 0, SIG_CBOC, channel, 45.0, random_doppler(),
                  real'($urandom_range(4000)) + 0.21);
    end
    fw.measure(meas_period_ms, meas_offset_blocks, meas_offset_sample);
    start_block = env.time_now() / 4092 + 4;
    for (int unsigned channel = 0; channel < count; channel++) begin
      fw.channels[channel].loop_profile = channel == 0 ? 0 : 4 + channel;
      fw.configure_channel(channel);
      start_near(channel, start_block);
    end
    run_for_ms(env.duration_ms);
    finish_records(1'b0);
    check_invariants(0, count, count);
    for (int unsigned channel = 0; channel < count; channel++) begin
      env.rd(fw.page(channel) + 20'h180, cn0[channel]);
      tb_log::check(cn0[channel] == 32'(bbp_model_status(env.model, int'(channel), "cn0")),
                    $sformatf("channel %0d CN0 0x%04h, model 0x%04h", channel, cn0[channel],
                              bbp_model_status(env.model, int'(channel), "cn0")));
      tb_log::note($sformatf("channel %0d: C/N0 %0.2f dB-Hz", channel, real'(cn0[channel]) / 256.0));
    end
  endtask
