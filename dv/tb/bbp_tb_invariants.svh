// Record invariants

class invariants;
  record_board board;
  firmware fw;

  // Stopped channel spans
  typedef struct {
    int unsigned channel;
    longint first;
    longint last;
  } absence_t;
  absence_t absences[$];

  function new(record_board records, firmware firmware_tasks);
    board = records;
    fw = firmware_tasks;
  endfunction

  // One channel's records
  function void corr_records(int unsigned channel, ref record_board::record_t list[$]);
    list.delete();
    foreach (board.history[k]) begin
      if (board.history[k].beats[0][7:0] == REC_CORR && board.history[k].channel == channel) begin
        list.push_back(board.history[k]);
      end
    end
    list.sort() with (item.time_stamp);
  endfunction

  // Check the tiling
  function int unsigned check_tiling(int unsigned channel, real nominal, bit expect_complete);
    record_board::record_t list[$];
    longint start_sample = 4092 * fw.channels[channel].start_block;
    int unsigned periods = fw.channels[channel].int_periods == 0 ? 1 :
        fw.channels[channel].int_periods;
    longint previous_time;
    longint previous_epoch;

    // Take the latest start
    corr_records(channel, list);
    while (list.size() > 0 && longint'(list[0].time_stamp) <= start_sample) void'(list.pop_front());
    if (list.size() == 0) begin
      tb_log::fail($sformatf("channel %0d: no correlation record to check the tiling", channel));
      return 0;
    end

    // Check the first integration
    tb_log::check(list[0].flags[0] == 1'b1, $sformatf(
                  "channel %0d: first correlation record at %0d lacks the start flag",
                  channel,
                  list[0].time_stamp
                  ));
    tb_log::check(
        list[0].time_stamp > start_sample &&
                  real'(list[0].time_stamp - start_sample) <= nominal + 2.0,
        $sformatf(
        "channel %0d: first boundary %0d is not within one integration of the start %0d",
        channel,
        list[0].time_stamp,
        start_sample
        ));

    // Check the later integrations
    previous_time  = longint'(list[0].time_stamp);
    previous_epoch = longint'(list[0].word1);
    for (int k = 1; k < list.size(); k++) begin
      longint length = longint'(list[k].time_stamp) - previous_time;
      longint epochs = longint'(list[k].word1) - previous_epoch;
      tb_log::check(list[k].flags[0] == 1'b0, $sformatf(
                    "channel %0d: record at %0d has the start flag", channel, list[k].time_stamp));
      if (expect_complete) begin
        tb_log::check(epochs == longint'(periods), $sformatf(
                      "channel %0d: epoch count steps by %0d between boundaries %0d and %0d",
                      channel,
                      epochs,
                      previous_time,
                      list[k].time_stamp
                      ));
        tb_log::check(
            length > 0 && ((real'(length) - nominal) < 3.0 + nominal * 2.0e-5) &&
                      ((nominal - real'(length)) < 3.0 + nominal * 2.0e-5),
            $sformatf(
            "channel %0d: integration from %0d to %0d has %0d samples, nominal %0.1f",
            channel,
            previous_time,
            list[k].time_stamp,
            length,
            nominal
            ));
      end else begin
        tb_log::check(length > 0 && epochs > 0, $sformatf(
                      "channel %0d: boundaries %0d then %0d, epochs %0d",
                      channel,
                      previous_time,
                      list[k].time_stamp,
                      epochs
                      ));
      end
      previous_time  = longint'(list[k].time_stamp);
      previous_epoch = longint'(list[k].word1);
    end
    return list.size();
  endfunction

  // Excuse stopped channels
  function void allow_absence(int unsigned channel, longint first, longint last);
    absence_t span;
    span.channel = channel;
    span.first = first;
    span.last = last;
    absences.push_back(span);
  endfunction

  // Channels due at a latch
  function int unsigned running_at(longint unsigned latch, int unsigned active_min);
    int unsigned count = active_min;
    bit excused[int unsigned];
    foreach (absences[a]) begin
      bit inside_span = longint'(latch) >= absences[a].first && longint'(latch) <= absences[a].last;
      if (!inside_span || excused.exists(absences[a].channel)) continue;
      excused[absences[a].channel] = 1'b1;
      if (count > 0) count--;
    end
    return count;
  endfunction

  // Check the set latch times
  function int unsigned check_common_latch(int unsigned period_ms, int unsigned offset_blocks,
                                           int unsigned offset_sample, int unsigned active_min);
    record_board::record_t headers[$];
    record_board::record_t entries[$];
    int unsigned sets = 0;
    int unsigned next_entry = 0;

    foreach (board.history[k]) begin
      if (board.history[k].beats[0][7:0] == REC_MEAS_HEADER) headers.push_back(board.history[k]);
      if (board.history[k].beats[0][7:0] == REC_MEAS_CHANNEL) entries.push_back(board.history[k]);
    end

    foreach (headers[h]) begin
      longint unsigned latch = headers[h].time_stamp;
      int unsigned count = headers[h].beats[0][39:32];
      longint unsigned block = latch / 4092;
      int last_channel = -1;

      // Latch grid place
      tb_log::check(
          latch % 4092 == offset_sample && block >= offset_blocks &&
                    (block - offset_blocks) % (10 * period_ms) == 0,
          $sformatf("set %0d: latch %0d is off the grid", h, latch));
      if (h > 0 && headers[h].beats[0][25] == 1'b0) begin
        tb_log::check(latch - headers[h-1].time_stamp == 4092 * 10 * period_ms, $sformatf(
                      "sets %0d and %0d: latches %0d and %0d are not one period apart",
                      h - 1,
                      h,
                      headers[h-1].time_stamp,
                      latch
                      ));
      end
      tb_log::check(count >= running_at(latch, active_min), $sformatf(
                    "set %0d at %0d: %0d channel records, at least %0d channels run",
                    h,
                    latch,
                    count,
                    running_at(
                        latch, active_min
                    )
                    ));

      // Channel records of the set
      for (int unsigned k = 0; k < count; k++) begin
        if (next_entry >= entries.size()) begin
          tb_log::fail($sformatf(
                       "set %0d at %0d: channel record %0d of %0d missing", h, latch, k, count));
          break;
        end
        tb_log::check(entries[next_entry].time_stamp == latch, $sformatf(
                      "set %0d: channel %0d latched at %0d, the set at %0d",
                      h,
                      entries[next_entry].channel,
                      entries[next_entry].time_stamp,
                      latch
                      ));
        tb_log::check(
            int'(entries[next_entry].channel) > last_channel, $sformatf(
            "set %0d: channel %0d after channel %0d", h, entries[next_entry].channel, last_channel
            ));
        last_channel = int'(entries[next_entry].channel);
        next_entry++;
      end
      sets++;
    end
    return sets;
  endfunction

  // Check the delta range
  function int unsigned check_delta_range(int unsigned channel, output int unsigned skipped);
    record_board::record_t latches[$];
    record_board::record_t boundaries[$];
    int unsigned checked = 0;
    int unsigned tap = fw.channels[channel].tap_prompt;

    skipped = 0;
    foreach (board.history[k]) begin
      if (board.history[k].beats[0][7:0] == REC_MEAS_CHANNEL &&
          board.history[k].channel == channel) begin
        latches.push_back(board.history[k]);
      end
    end
    corr_records(channel, boundaries);

    for (int k = 1; k < latches.size(); k++) begin
      logic [79:0] phase_before = {latches[k-1].beats[1][79:48], latches[k-1].beats[1][47:0]};
      logic [79:0] phase_after = {latches[k].beats[1][79:48], latches[k].beats[1][47:0]};
      logic signed [47:0] fcw_before = latches[k-1].beats[1][127:80];
      logic signed [47:0] fcw_after = latches[k].beats[1][127:80];
      longint t1 = longint'(latches[k-1].time_stamp);
      longint t2 = longint'(latches[k].time_stamp);
      longint applies[$];
      logic [79:0] expected;

      // Skip broken pairs
      if (latches[k].beats[0][51:48] != latches[k-1].beats[0][51:48] ||
          latches[k].beats[0][29] || latches[k].beats[0][24] || latches[k-1].beats[0][24] ||
          latches[k].beats[0][25]) begin
        skipped++;
        continue;
      end

      // Apply entries at tap_prompt
      foreach (boundaries[b]) begin
        longint m = longint'(boundaries[b].time_stamp) - longint'(tap);
        if (m > t1 && m <= t2) applies.push_back(m);
      end
      if (applies.size() > 1) begin
        skipped++;
        continue;
      end

      if (applies.size() == 0) begin
        tb_log::check(fcw_before == fcw_after, $sformatf(
                      "channel %0d: carrier word %0d then %0d, latches %0d and %0d, no boundary",
                      channel,
                      fcw_before,
                      fcw_after,
                      t1,
                      t2
                      ));
        expected = phase_before + 80'(signed'(fcw_before)) * 80'(t2 - t1);
      end else begin
        expected = phase_before + 80'(signed'(fcw_before)) * 80'(applies[0] - t1) +
            80'(signed'(fcw_after)) * 80'(t2 - applies[0]);
      end
      tb_log::check(phase_after == expected, $sformatf(
                    "channel %0d: delta range at %0d is 0x%020h, carrier words give 0x%020h",
                    channel,
                    t2,
                    phase_after,
                    expected
                    ));
      checked++;
    end
    return checked;
  endfunction
endclass
