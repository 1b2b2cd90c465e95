// Scheduler pause scenario

  // Open-loop channel at its start
  // The position counts the code phase as one number in units of 2^-48 / D chip, so it advances by
  // the aiding word Y each sample.
  typedef struct {
    longint       start;
    int unsigned  tap;
    int unsigned  divider;
    logic [127:0] position;
    logic [127:0] rate;
    logic [127:0] period;
    logic [47:0]  fcw;
  } open_nco_t;

  open_nco_t open_nco[MAX_CHANNELS];

  // Blocks around a pause
  // Every block from first_must to last_must has lost its samples and must coast. No block outside
  // first_may to last_may may coast.
  typedef struct {
    longint first_may;
    longint first_must;
    longint last_must;
    longint last_may;
  } pause_t;

  pause_t pauses[$];
  int unsigned open_profile = 2;
  logic [31:0] coasted_blocks_read;

  // Spread channels over slices and rounds
  function int unsigned pause_channel(int unsigned index);
    int unsigned slice = index % env.num_slices;
    return CH_PER_SLICE * slice + (index / env.num_slices + slice) % CH_PER_SLICE;
  endfunction

  // Add an open-loop channel
  // Code dividers of 310 to 445 give periods of 8,237 to 11,824 samples.
  task automatic add_open_channel(int unsigned channel, int unsigned index);
    firmware::channel_t ch;
    ch.configured = 1'b1;
    ch.band = 0;
    ch.slot = index % 4;
    ch.kind = SIG_BPSK1;
    ch.code_len = 1023;
    ch.code_div = 310 + 9 * index;
    ch.rep_profile = 0;
    ch.loop_profile = open_profile;
    ch.int_periods = 1;
    ch.tap_prompt = fw.tap_prompt_of[0];
    ch.sat = -1;
    ch.doppler_hz = random_doppler();
    ch.code_phase = 0.0;
    ch.chips_per_sample = (real'(band_k(0)) / 4.0 + ch.doppler_hz / 40.92e6) / real'(ch.code_div);
    fw.channels[channel] = ch;
    fw.configure_channel(channel);
    fw.set_corr_records(channel, 1'b1);
  endtask

  // Start an open-loop channel
  task automatic start_open(int unsigned channel, longint start_block);
    firmware::channel_t ch = fw.channels[channel];
    int unsigned chip = $urandom_range(ch.code_len - 1);
    logic [47:0] frac = {16'($urandom), 32'($urandom)};
    longint fcw = firmware::fcw_of(fw.band_if_hz[ch.band] + ch.doppler_hz);
    logic [53:0] aiding = (54'(band_k(ch.band)) << 46) + 54'(fcw) - 54'(fw.fcw_if[ch.band]);
    logic [1:0] resp;

    fw.start(channel, start_block, chip, longint'(frac), 0, fcw, resp);
    tb_log::check(resp == AXI_RESP_OKAY, $sformatf(
                  "start of channel %0d answered %0d", channel, resp));
    expect_result(channel, 1, $sformatf("open-loop start at block %0d", start_block));

    open_nco[channel].start = 4092 * start_block;
    open_nco[channel].tap = ch.tap_prompt;
    open_nco[channel].divider = ch.code_div;
    open_nco[channel].position = ((128'(chip) << 48) + 128'(frac)) * 128'(ch.code_div);
    open_nco[channel].rate = 128'(aiding);
    open_nco[channel].period = (128'(ch.code_len) << 48) * 128'(ch.code_div);
    open_nco[channel].fcw = 48'(fcw);
  endtask

  // Boundary step of an epoch
  function longint open_epoch_step(int unsigned channel, longint epoch);
    open_nco_t nco = open_nco[channel];
    logic [127:0] distance = 128'(epoch) * nco.period - nco.position;
    return nco.start - longint'(nco.tap) + longint'((distance + nco.rate - 1) / nco.rate);
  endfunction

  // Carrier and prompt code at a sample
  function void open_state_at(input int unsigned channel, input longint sample,
                              output logic [79:0] carrier, output logic [13:0] chip,
                              output logic [47:0] frac, output logic [31:0] epoch);
    open_nco_t nco = open_nco[channel];
    logic [127:0] steps = 128'(sample - nco.start);
    logic [127:0] position = nco.position + steps * nco.rate;
    logic [127:0] in_code = (position % nco.period) / 128'(nco.divider);
    carrier = 80'(steps) * 80'(signed'(nco.fcw));
    chip = 14'(in_code >> 48);
    frac = in_code[47:0];
    epoch = 32'(position / nco.period);
  endfunction

  // Tell whether a block lies in a pause
  function bit in_pause(longint block);
    foreach (pauses[p]) begin
      if (block >= pauses[p].first_may && block <= pauses[p].last_may) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Tell whether steps keep clear of every pause
  function bit clear_of_pauses(longint first, longint last);
    foreach (pauses[p]) begin
      if (last >= 4092 * pauses[p].first_may - 160 && first <= 4092 * (pauses[p].last_may + 1) + 160)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Pause the scheduler
  // The pause starts in block first and the scheduler is enabled again in block resume. Each block
  // of that span whose slot the writer had entered by then has lost its samples.
  task automatic pause_scheduler(longint first, longint resume);
    logic [31:0] status;
    logic [31:0] block;
    longint written;
    longint enabled;
    int unsigned polls = 0;
    pause_t pause;

    env.wait_time(4092 * first + 500);
    env.wr(R_SCHED_CTRL, 32'd0);
    written = env.time_now() / 4092;
    forever begin
      env.rd(R_SCHED_STATUS, status);
      if (!status[2] || polls >= 400) break;
      env.cycles(200);
      polls++;
    end
    env.rd(R_SCHED_BLOCK, block);
    tb_log::check(!status[2], $sformatf(
                  "scheduler STATUS 0x%08h still shows a round %0d cycles after CTRL.enable cleared",
                  status, 200 * polls));
    tb_log::note($sformatf(
                 "scheduler disabled in block %0d, rounds ended after %0d polls, BLOCK %0d",
                 written, polls, block));

    env.wait_time(4092 * resume + 300);
    env.wr(R_SCHED_CTRL, 32'd1);
    enabled = env.time_now() / 4092;
    pause.first_may = written - 1;
    pause.first_must = written;
    pause.last_must = enabled - 3;
    pause.last_may = enabled + 2;
    pauses.push_back(pause);
    tb_log::check(written == first && enabled == resume, $sformatf(
                  "pause written in blocks %0d and %0d, planned %0d and %0d",
                  written, enabled, first, resume));
    tb_log::note($sformatf(
                 "scheduler enabled in block %0d, blocks %0d to %0d must coast",
                 enabled, pause.first_must, pause.last_must));
  endtask

  // Let the rounds catch up
  // Records are checked again only once the model knows every coast of the pause.
  task automatic resume_checks(longint block, int unsigned list[$]);
    for (int unsigned step = 0; step < 900; step++) begin
      if (env.pins.restores > 0 && longint'(env.pins.restore_block) >= block) break;
      env.cycles(500);
    end
    tb_log::check(longint'(env.pins.restore_block) >= block, $sformatf(
                  "rounds reached block %0d only, not block %0d, after the pause",
                  env.pins.restore_block, block));
    feed_coasts(list);
    tb_log::note($sformatf("rounds at block %0d, %0d coasted rounds so far, checking records again",
                           env.pins.restore_block, env.pins.coasts));
    env.dma_polling = 1'b1;
  endtask

  // Wait for the set of a latch
  // A cycle limit fails the case if the set never comes.
  task automatic wait_for_set(int unsigned count, longint latch_block);
    logic [31:0] sets;
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    longint unsigned first = env.pins.cycle;
    longint unsigned waited;

    forever begin
      env.rd(R_SETS, sets);
      waited = env.pins.cycle - first;
      if (sets >= count || waited > 12 * 36_828) break;
      env.cycles(1000);
    end
    env.cycles(200);
    env.rd(R_MEAS_STATUS, status);
    env.rd(R_LATCH_LO, low);
    env.rd(R_LATCH_HI, high);
    if (sets < count) begin
      tb_log::fail($sformatf(
                   "set of the latch in block %0d not emitted in 12 blocks: SETS %0d, STATUS 0x%08h, LATCH %0d",
                   latch_block, sets, status, {high, low}));
      return;
    end
    tb_log::note($sformatf(
                 "set %0d of the latch in block %0d emitted %0d cycles after the enable",
                 sets, latch_block, waited));
    tb_log::check(sets == count, $sformatf("SETS %0d, expected %0d", sets, count));
    tb_log::check(status[MEAS_ARMED] && status[MEAS_BUSY] && !status[1], $sformatf(
                  "measurement STATUS 0x%08h after the set, expected the next latch armed", status));
    tb_log::check({high, low} == 64'(4092 * (latch_block + 10)), $sformatf(
                  "LATCH %0d after the set of block %0d, expected %0d",
                  {high, low}, latch_block, 4092 * (latch_block + 10)));
  endtask

  // Check every round ran
  function void check_round_sequence(longint first_block, longint last_block);
    int unsigned total = env.pins.runs;
    int unsigned oldest = total > env.pins.RUN_KEEP ? total - env.pins.RUN_KEEP : 0;
    int unsigned coasted[longint];
    int unsigned gaps = 0;
    longint block = first_block;
    int unsigned round = 0;

    tb_log::check(oldest == 0 || longint'(env.pins.run_block[oldest % env.pins.RUN_KEEP]) < first_block,
                  $sformatf("the round monitor kept no run of block %0d", first_block));
    for (int unsigned k = oldest; k < total; k++) begin
      int unsigned entry = k % env.pins.RUN_KEEP;
      longint seen_block = longint'(env.pins.run_block[entry]);
      int unsigned seen_round = env.pins.run_round[entry];
      if (seen_block < first_block) continue;
      if (block > last_block) break;
      if (seen_block != block || seen_round != round) begin
        tb_log::fail($sformatf(
                     "round %0d of block %0d ran where round %0d of block %0d was due",
                     seen_round, seen_block, round, block));
        gaps++;
        block = seen_block;
        round = seen_round;
      end
      if (env.pins.run_coasted[entry]) begin
        if (!coasted.exists(block)) coasted[block] = 0;
        coasted[block]++;
      end
      round++;
      if (round == CH_PER_SLICE) begin
        round = 0;
        block++;
      end
    end
    tb_log::check(block > last_block, $sformatf(
                  "rounds ran up to round %0d of block %0d only, expected every block to %0d",
                  round, block, last_block));
    tb_log::note($sformatf("round sequence of blocks %0d to %0d: %0d gaps, %0d blocks with coasted rounds",
                           first_block, last_block, gaps, coasted.num()));

    tb_log::check(coasted_blocks_read == 32'(coasted.num()), $sformatf(
                  "COASTED_BLOCKS %0d, the round interface showed %0d blocks with coasted rounds",
                  coasted_blocks_read, coasted.num()));

    // Coasts only in pauses
    foreach (coasted[b]) begin
      tb_log::check(in_pause(b), $sformatf("%0d rounds of block %0d coasted outside a pause",
                                           coasted[b], b));
    end
    foreach (pauses[p]) begin
      for (longint b = pauses[p].first_must; b <= pauses[p].last_must; b++) begin
        int unsigned count = coasted.exists(b) ? coasted[b] : 0;
        tb_log::check(count == CH_PER_SLICE, $sformatf(
                      "block %0d lost its samples in the pause, but %0d of its rounds coasted",
                      b, count));
      end
    end
  endfunction

  // Check the dumps of an open-loop channel
  // The code phase follows from the start and the aiding word, so every boundary is known. A
  // boundary in a coasted block shows at the block's first sample.
  function void check_open_records(int unsigned channel);
    record_board::record_t list[$];
    open_nco_t nco = open_nco[channel];
    longint previous = nco.start - longint'(nco.tap);
    longint expected_epoch = 1;
    int unsigned moved = 0;
    int unsigned flagged = 0;
    int unsigned off = 0;
    int unsigned unflagged = 0;
    bit [15:0] first_after = '0;

    check.corr_records(channel, list);
    foreach (list[k]) begin
      record_board::record_t r = list[k];
      longint epoch = longint'(r.word1);
      longint step = open_epoch_step(channel, epoch);
      longint boundary = step + longint'(nco.tap);
      longint seen = longint'(r.time_stamp);
      bit overrun = r.flags[1];

      tb_log::check(epoch == expected_epoch, $sformatf(
                    "channel %0d: record at %0d has epoch %0d, expected %0d",
                    channel, seen, epoch, expected_epoch));

      // Boundary from the code phase
      if (seen != boundary) begin
        bit coasted_boundary = overrun && seen % 4092 == 0 && in_pause(seen / 4092) &&
            step >= seen - longint'(nco.tap) && step <= seen + 4092;
        tb_log::check(coasted_boundary, $sformatf(
                      "channel %0d: epoch %0d ends at %0d, the code phase from the start gives %0d (%0d samples off)",
                      channel, epoch, seen, boundary, seen - boundary));
        if (coasted_boundary) moved++;
        else off++;
      end

      // Overrun across each pause
      foreach (pauses[p]) begin
        if (previous < 4092 * (pauses[p].last_must + 1) && step >= 4092 * pauses[p].first_must) begin
          tb_log::check(overrun, $sformatf(
                        "channel %0d: integration to %0d spans blocks %0d to %0d without samples and lacks flags.overrun (flags 0x%02h)",
                        channel, seen, pauses[p].first_must, pauses[p].last_must, r.flags));
          first_after[p] = 1'b1;
          if (!overrun) unflagged++;
        end
      end
      if (clear_of_pauses(previous, step)) begin
        tb_log::check(!overrun, $sformatf(
                      "channel %0d: integration to %0d, clear of every pause, has flags.overrun",
                      channel, seen));
      end
      if (overrun) flagged++;
      previous = step;
      expected_epoch = epoch + 1;
    end

    // Records on both sides of each pause
    tb_log::check(list.size() > 0, $sformatf("channel %0d: no correlation record", channel));
    foreach (pauses[p]) begin
      tb_log::check(first_after[p], $sformatf(
                    "channel %0d: no record spans the pause from block %0d", channel,
                    pauses[p].first_must));
    end
    if (pauses.size() > 0) begin
      tb_log::check(previous > 4092 * (pauses[$].last_may + 2), $sformatf(
                    "channel %0d: last boundary step %0d, none after the last pause",
                    channel, previous));
    end
    tb_log::note($sformatf("channel %0d: %0d records, %0d boundaries off the code phase, %0d flagged overrun, %0d at a coasted block start, %0d across a pause unflagged",
                           channel, list.size(), off, flagged, moved, unflagged));
  endfunction

  // Check the snapshots of an open-loop channel
  // P(L) is FCW (L - s) with the carrier word fixed, and the prompt code phase follows the aiding
  // word, however the blocks in between were replayed or coasted.
  function void check_open_snapshots(int unsigned channel, output int unsigned compared,
                                     output longint latest);
    int unsigned wrong = 0;
    compared = 0;
    latest = -1;
    foreach (env.board.history[k]) begin
      record_board::record_t r = env.board.history[k];
      longint latch = longint'(r.time_stamp);
      logic [79:0] carrier;
      logic [13:0] chip;
      logic [47:0] frac;
      logic [31:0] epoch;
      if (r.beats[0][7:0] != REC_MEAS_CHANNEL || r.channel != channel) continue;
      if (r.beats[0][24]) begin
        tb_log::check(in_pause(latch / 4092) || in_pause((latch - 128) / 4092), $sformatf(
                      "channel %0d: snapshot at %0d flagged overrun outside a pause", channel, latch));
        continue;
      end
      open_state_at(channel, latch, carrier, chip, frac, epoch);
      if ({r.beats[1][79:48], r.beats[1][47:0]} != carrier || r.beats[2][61:48] != chip ||
          r.beats[2][47:0] != frac || r.beats[2][127:96] != epoch) begin
        wrong++;
      end
      tb_log::check({r.beats[1][79:48], r.beats[1][47:0]} == carrier, $sformatf(
                    "channel %0d: carrier phase 0x%020h at latch %0d, FCW times the %0d samples since the start gives 0x%020h",
                    channel, {r.beats[1][79:48], r.beats[1][47:0]}, latch,
                    latch - open_nco[channel].start, carrier));
      tb_log::check(r.beats[1][127:80] == open_nco[channel].fcw, $sformatf(
                    "channel %0d: carrier word 0x%012h at latch %0d, started with 0x%012h",
                    channel, r.beats[1][127:80], latch, open_nco[channel].fcw));
      tb_log::check(r.beats[2][61:48] == chip && r.beats[2][47:0] == frac, $sformatf(
                    "channel %0d: prompt code phase %0d + 0x%012h at latch %0d, the aiding word gives %0d + 0x%012h",
                    channel, r.beats[2][61:48], r.beats[2][47:0], latch, chip, frac));
      tb_log::check(r.beats[2][127:96] == epoch, $sformatf(
                    "channel %0d: epoch %0d at latch %0d, expected %0d",
                    channel, r.beats[2][127:96], latch, epoch));
      compared++;
      if (latch > latest) latest = latch;
    end
    tb_log::note($sformatf("channel %0d: %0d snapshots against its start state, %0d wrong",
                           channel, compared, wrong));
  endfunction

  // Check the set of a latch
  function void check_latch_set(longint latch_block, int unsigned list[$]);
    longint latch = 4092 * latch_block;
    int unsigned headers = 0;
    foreach (env.board.history[k]) begin
      record_board::record_t r = env.board.history[k];
      if (r.beats[0][7:0] != REC_MEAS_HEADER || longint'(r.time_stamp) != latch) continue;
      headers++;
      tb_log::check(r.beats[0][39:32] == 8'(list.size()), $sformatf(
                    "set at %0d lists %0d channels, %0d run", latch, r.beats[0][39:32], list.size()));
      tb_log::note($sformatf("set at latch %0d: %0d channels, header flags 0x%02h", latch,
                             r.beats[0][39:32], r.beats[0][31:24]));
    end
    if (headers == 0) tb_log::note($sformatf("no set at latch %0d", latch));
    tb_log::check(headers == 1, $sformatf("%0d set headers at latch %0d", headers, latch));
    foreach (list[c]) begin
      int unsigned entries = 0;
      foreach (env.board.history[k]) begin
        record_board::record_t r = env.board.history[k];
        if (r.beats[0][7:0] == REC_MEAS_CHANNEL && r.channel == list[c] &&
            longint'(r.time_stamp) == latch) begin
          entries++;
        end
      end
      tb_log::check(entries == 1, $sformatf("channel %0d has %0d entries at latch %0d", list[c],
                                            entries, latch));
    end
  endfunction

  // Pause with channels running and latches armed
  // The first pause starts three blocks before an armed latch and ends two blocks after it, and the
  // second covers its latch with three blocks whose samples are lost.
  task sched_pause();
    int unsigned count = env.num_slices == 1 ? 8 : 16;
    int unsigned list[$];
    longint start_block;
    longint latch_block;
    longint last_block;
    longint end_block;
    firmware::loop_profile_t lp;
    logic [31:0] data;
    logic [31:0] high;

    bring_up(1, 256 * 1024);
    coasts_fed = env.pins.coasts;

    // Open loops
    lp = firmware::tracking_profile();
    lp.c_pll_a = 0;
    lp.s_pll_a = 0;
    lp.c_pll_p = 0;
    lp.s_pll_p = 0;
    lp.c_pll_i = 0;
    lp.s_pll_i = 0;
    lp.c_fll = 0;
    lp.s_fll = 0;
    lp.c_dll = 0;
    lp.s_dll = 0;
    fw.set_loop_profile(open_profile, lp);

    // Codes and satellites
    for (int unsigned slot = 0; slot < 4; slot++) begin
      int sat;
      tb_log::check(bbp_model_slot_codes(env.model, int'(slot), 1023, 1023, 0, 0, 0) >= 0,
                    "model refused the codes");
      sat = bbp_model_sat_add(env.model, 0, int'(slot), SIG_BPSK1, 45.0);
      tb_log::check(sat >= 0, $sformatf("model refused a satellite on slot %0d", slot));
      tb_log::check(bbp_model_sat_set(env.model, sat, "doppler_hz", random_doppler()) >= 0,
                    "model refused a satellite setting");
      tb_log::check(bbp_model_sat_set(env.model, sat, "code_phase_chips",
                                      real'($urandom_range(1022)) + 0.41) >= 0,
                    "model refused a satellite setting");
      fw.load_codes(slot);
    end

    // Start the channels
    for (int unsigned index = 0; index < count; index++) begin
      list.push_back(pause_channel(index));
      add_open_channel(list[index], index);
    end
    start_block = env.time_now() / 4092 + 4;
    tb_log::note($sformatf("starting %0d open-loop channels at block %0d", count, start_block));
    foreach (list[k]) start_open(list[k], start_block);

    // Arm a latch three blocks after the pause begins
    env.wait_time(4092 * (start_block + 2) + 500);
    latch_block = env.time_now() / 4092 + 6;
    meas_period_ms = 1;
    meas_offset_blocks = 32'(latch_block);
    meas_offset_sample = 0;
    fw.measure(meas_period_ms, meas_offset_blocks, meas_offset_sample);
    env.cycles(200);
    env.rd(R_LATCH_LO, data);
    env.rd(R_LATCH_HI, high);
    tb_log::check({high, data} == 64'(4092 * latch_block), $sformatf(
                  "LATCH %0d after arming, expected block %0d", {high, data}, latch_block));
    env.rd(R_MEAS_STATUS, data);
    tb_log::check(data[MEAS_ARMED] && data[MEAS_BUSY], $sformatf(
                  "measurement STATUS 0x%08h after arming", data));

    // First pause, around the armed latch
    env.wait_time(4092 * (latch_block - 3));
    env.dma_service();
    env.dma_polling = 1'b0;
    tb_log::note($sformatf("pausing blocks %0d to %0d over the latch in block %0d",
                           latch_block - 3, latch_block + 1, latch_block));
    pause_scheduler(latch_block - 3, latch_block + 2);
    wait_for_set(1, latch_block);
    resume_checks(latch_block + 4, list);

    // Second pause, latch in a lost block
    env.wait_time(4092 * (latch_block + 18));
    env.dma_service();
    env.dma_polling = 1'b0;
    tb_log::note($sformatf("pausing blocks %0d to %0d over the latch in block %0d",
                           latch_block + 18, latch_block + 22, latch_block + 20));
    pause_scheduler(latch_block + 18, latch_block + 23);
    wait_for_set(3, latch_block + 20);
    resume_checks(latch_block + 25, list);

    // Run past the next latch
    end_block = latch_block + 33;
    if (end_block < 10 * longint'(env.duration_ms)) end_block = 10 * longint'(env.duration_ms);
    env.wait_time(4092 * end_block);
    tb_log::note($sformatf("time index %0d, %s", env.time_now(), env.board.summary()));
    finish_pause(list);
    last_block = env.time_now() / 4092 - 4;

    // Independent checks
    // Model mismatches can use up the printed failures, so these get their own allowance.
    invariants_run = 1'b1;
    tb_log::max_fail_prints = tb_log::fail_prints + 40;
    check_round_sequence(start_block, last_block);
    foreach (list[k]) begin
      int unsigned compared;
      longint latest;
      int unsigned skipped;
      check_open_records(list[k]);
      check_open_snapshots(list[k], compared, latest);
      tb_log::check(latest > 4092 * (pauses[$].last_may + 1), $sformatf(
                    "channel %0d: no clean snapshot after the last pause (latest %0d)",
                    list[k], latest));
      void'(check.check_tiling(list[k], integration_samples(list[k]), 1'b0));
      void'(check.check_delta_range(list[k], skipped));
    end
    for (longint block = latch_block; block + 3 <= end_block; block += 10) begin
      check_latch_set(block, list);
    end
    void'(check.check_common_latch(meas_period_ms, meas_offset_blocks, meas_offset_sample,
                                   list.size()));
  endtask

  // Drain and check the counters
  task finish_pause(int unsigned list[$]);
    logic [31:0] data;
    logic [31:0] coasted;
    env.cycles(40_000);
    env.dma_polling = 1'b0;
    env.cycles(8000);
    feed_coasts(list);
    env.dma_service();
    env.board.finish_deferred();
    env.check_updates_reported();
    tb_log::note(env.board.summary());
    tb_log::check(env.board.seen[REC_CORR] > 0, "no correlation record arrived");
    tb_log::check(env.board.seen[REC_MEAS_HEADER] >= 4, $sformatf(
                  "%0d measurement sets arrived, expected 4", env.board.seen[REC_MEAS_HEADER]));
    for (int unsigned t = 1; t <= 3; t++) begin
      expect_value(20'(R_DROP_FIFO + 4 * (t - 1)), 32'd0, $sformatf("DROP_FIFO[%0d]", t));
      expect_value(20'(R_DROP_BUFFER + 4 * (t - 1)), 32'd0, $sformatf("DROP_BUFFER[%0d]", t));
    end
    env.rd(R_RECORDS, data);
    tb_log::check(data == env.board.total(), $sformatf(
                  "RECORDS reads %0d, the buffer held %0d records", data, env.board.total()));
    expect_value(R_LOOP_LATE_COUNT, 32'd0, "LATE_COUNT");
    expect_value(R_SP_OVERFLOWS, 32'd0, "SP_OVERFLOWS");
    env.rd(R_SCHED_OVERRUN_ROUNDS, data);
    env.rd(R_SCHED_COASTED_BLOCKS, coasted);
    tb_log::note($sformatf("OVERRUN_ROUNDS %0d, COASTED_BLOCKS %0d, %0d coasted rounds seen",
                           data, coasted, env.pins.coasts));
    tb_log::check(data == env.pins.coasts, $sformatf(
                  "OVERRUN_ROUNDS %0d, the round interface showed %0d coasted rounds",
                  data, env.pins.coasts));
    coasted_blocks_read = coasted;
    env.rd(R_SCHED_MAX_OVERHEAD, data);
    tb_log::check(data <= 506, $sformatf("round overhead %0d cycles, cap 506", data));
  endtask
