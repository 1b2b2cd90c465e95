// Acquisition scenarios

  // Run a scenario of this group when it names one
  task acq_cases(output bit handled);
    handled = 1'b1;
    case (env.scenario)
      "acq_search": acq_search();
      "acq_handoff": acq_handoff();
      default: handled = 1'b0;
    endcase
  endtask

  // A satellite placed for a search, with the search that should find it
  typedef struct {
    int unsigned slot;
    int          sat;
    int          bin;
    real         offset_hz;
    real         doppler_hz;
    real         code_chips;
    int          first_bin;
    int unsigned bin_count;
  } acq_target_t;

  // Result registers as read after a search
  typedef struct {
    logic [31:0] position;
    logic [31:0] peak;
    logic [31:0] previous;
    logic [31:0] next;
    logic [31:0] second;
    logic [31:0] second_phase;
    logic [31:0] sum_low;
    logic [31:0] sum_high;
    logic [31:0] cycles;
  } acq_registers_t;

  longint acq_center;
  longint unsigned acq_snap_index;
  int unsigned acq_snap_phase;

  // Mixer frequency in Hz that a CENTER word gives
  static function real acq_center_hz(longint center);
    return real'(center) * 40.92e6 / 4294967296.0;
  endfunction

  // Circular difference of two code phases, in samples
  static function real acq_phase_difference(real a, real b);
    real d = a - b;
    while (d >= 8192.0) d -= 16384.0;
    while (d < -8192.0) d += 16384.0;
    return d;
  endfunction

  // Put a BOC(1,1) satellite with a random code on a slot at a chosen offset from the mixer
  task automatic acq_add_satellite(input int unsigned band, input int unsigned slot,
                                   input real cn0, input int bin, input real within_bin_hz,
                                   output acq_target_t target);
    target.slot = slot;
    target.bin = bin;
    target.offset_hz = real'(bin) * ACQ_BIN_HZ + within_bin_hz;
    target.code_chips = real'($urandom_range(4091)) + real'($urandom_range(999)) / 1000.0;
    target.doppler_hz = acq_center_hz(acq_center) + target.offset_hz - fw.band_if_hz[band];

    // Fill the slot and the generator
    tb_log::check(bbp_model_slot_codes(env.model, int'(slot), 4092, 4092, 25, 0, 0) >= 0,
                  "model refused the codes");
    target.sat = bbp_model_sat_add(env.model, int'(band), int'(slot), SIG_BOC11, cn0);
    tb_log::check(target.sat >= 0, $sformatf("model refused a satellite on slot %0d", slot));
    tb_log::check(bbp_model_sat_set(env.model, target.sat, "doppler_hz", target.doppler_hz) >= 0,
                  "model refused a satellite setting");
    tb_log::check(bbp_model_sat_set(
                  env.model, target.sat, "code_phase_chips", target.code_chips) >= 0,
                  "model refused a satellite setting");
    tb_log::check(bbp_model_sat_set(
                  env.model, target.sat, "carrier_phase_cycles", real'($urandom_range(999)) / 1000.0
                  ) >= 0, "model refused a satellite setting");
    fw.load_codes(slot);
    tb_log::note($sformatf(
                 "slot %0d: %.1f dB-Hz, %.1f Hz from the mixer (bin %0d), code at %.3f chips",
                 slot,
                 cn0,
                 target.offset_hz,
                 bin,
                 target.code_chips
                 ));
  endtask

  task automatic acq_read_registers(output acq_registers_t regs);
    env.rd(R_ACQ_RESULT_POSITION, regs.position);
    env.rd(R_ACQ_RESULT_PEAK, regs.peak);
    env.rd(R_ACQ_RESULT_PREVIOUS, regs.previous);
    env.rd(R_ACQ_RESULT_NEXT, regs.next);
    env.rd(R_ACQ_RESULT_SECOND, regs.second);
    env.rd(R_ACQ_RESULT_SECOND_PHASE, regs.second_phase);
    env.rd(R_ACQ_RESULT_SUM_LO, regs.sum_low);
    env.rd(R_ACQ_RESULT_SUM_HI, regs.sum_high);
    env.rd(R_ACQ_RESULT_CYCLES, regs.cycles);
  endtask

  // Compare the result registers with the record they belong to
  function void acq_compare_registers(record_board::acq_result_t result, acq_registers_t regs,
                                      string label);
    logic [31:0] position = {2'd0, 6'(result.slot), 8'(result.bin), 2'd0, 14'(result.code_phase)};
    logic [31:0] second_phase = {8'd0, 8'(result.exponent), 2'd0, 14'(result.second_phase)};
    tb_log::check(regs.position === position, $sformatf(
                  "%s: RESULT_POSITION 0x%08h, record gives 0x%08h", label, regs.position, position));
    tb_log::check(regs.peak === 32'(result.peak), $sformatf(
                  "%s: RESULT_PEAK %0d, record %0d", label, regs.peak, result.peak));
    tb_log::check(regs.previous === 32'(result.previous), $sformatf(
                  "%s: RESULT_PREVIOUS %0d, record %0d", label, regs.previous, result.previous));
    tb_log::check(regs.next === 32'(result.next), $sformatf(
                  "%s: RESULT_NEXT %0d, record %0d", label, regs.next, result.next));
    tb_log::check(regs.second === 32'(result.second), $sformatf(
                  "%s: RESULT_SECOND %0d, record %0d", label, regs.second, result.second));
    tb_log::check(regs.second_phase === second_phase, $sformatf(
                  "%s: RESULT_SECOND_PHASE 0x%08h, record gives 0x%08h",
                  label,
                  regs.second_phase,
                  second_phase
                  ));
    tb_log::check({regs.sum_high[15:0], regs.sum_low} === 48'(result.sum) &&
                  regs.sum_high[31:16] === 16'd0, $sformatf(
                  "%s: RESULT_SUM 0x%08h_%08h, record %0d",
                  label,
                  regs.sum_high,
                  regs.sum_low,
                  result.sum
                  ));
    tb_log::check(regs.cycles === 32'(result.cycles), $sformatf(
                  "%s: RESULT_CYCLES %0d, record %0d", label, regs.cycles, result.cycles));
  endfunction

  // Judge a result against the generator's truth and its own consistency
  function void acq_check_result(record_board::acq_result_t result, acq_target_t target,
                                 string label);
    real true_phase = bbp_model_acq_code_phase(
        env.model, target.sat, longint'(acq_snap_index), int'(acq_snap_phase));
    real true_offset = bbp_model_acq_doppler(
        env.model, target.sat, longint'(acq_snap_index) + 409_200, acq_center);
    int true_bin = bbp_model_acq_bin(true_offset);
    real error = acq_phase_difference(real'(result.code_phase), true_phase);
    real second_distance = acq_phase_difference(real'(result.second_phase),
                                                real'(result.code_phase));
    int unsigned transforms = 5 * target.bin_count + 32;
    longint unsigned least_cycles = longint'(transforms) * (16384 / env.fft_paths);

    tb_log::note($sformatf("%s: %s", label, record_board::acq_result_text(result)));
    tb_log::note($sformatf(
                 "%s: truth phase %.3f bin %0d (%.1f Hz), phase error %.3f samples, peak/second %.2f",
                 label,
                 true_phase,
                 true_bin,
                 true_offset,
                 error,
                 result.second == 0 ? 0.0 : real'(result.peak) / real'(result.second)
                 ));

    // Header and snapshot
    tb_log::check(result.length == 3, $sformatf("%s: record of %0d beats", label, result.length));
    tb_log::check(result.slot == target.slot, $sformatf(
                  "%s: record for slot %0d, searched slot %0d", label, result.slot, target.slot));
    tb_log::check(result.snap_index == acq_snap_index && result.snap_phase == acq_snap_phase,
                  $sformatf(
                  "%s: record snapshot %0d phase %0d, registers %0d phase %0d",
                  label,
                  result.snap_index,
                  result.snap_phase,
                  acq_snap_index,
                  acq_snap_phase
                  ));
    tb_log::check(result.flags[1:0] == 2'b00, $sformatf(
                  "%s: flags 0x%02h on a clean snapshot", label, result.flags));
    tb_log::check(result.exponent % 2 == 0, $sformatf(
                  "%s: odd surface exponent %0d", label, result.exponent));

    // Right search
    tb_log::check(result.bin == true_bin, $sformatf(
                  "%s: bin %0d, true Doppler is nearest bin %0d", label, result.bin, true_bin));
    tb_log::check(error >= -1.0 && error <= 1.0, $sformatf(
                  "%s: code phase %0d is %.3f samples from the true %.3f",
                  label,
                  result.code_phase,
                  error,
                  true_phase
                  ));

    // Surface consistency
    tb_log::check(result.second < result.peak, $sformatf(
                  "%s: second peak %0d not below the peak %0d", label, result.second, result.peak));
    tb_log::check(result.previous <= result.peak && result.next <= result.peak, $sformatf(
                  "%s: neighbour values %0d and %0d against the peak %0d",
                  label,
                  result.previous,
                  result.next,
                  result.peak
                  ));
    tb_log::check(second_distance > 4.0 || second_distance < -4.0, $sformatf(
                  "%s: second peak at %0d is within a chip of the peak at %0d",
                  label,
                  result.second_phase,
                  result.code_phase
                  ));
    tb_log::check(result.sum >= result.peak + result.second &&
                  result.sum <= 64'(result.peak) * ACQ_FFT_POINTS, $sformatf(
                  "%s: surface sum %0d outside peak plus second %0d and 16384 peaks",
                  label,
                  result.sum,
                  result.peak + result.second
                  ));

    // Search time
    tb_log::check(result.cycles >= least_cycles, $sformatf(
                  "%s: search of %0d bins took %0d cycles, %0d transforms need at least %0d",
                  label,
                  target.bin_count,
                  result.cycles,
                  transforms,
                  least_cycles
                  ));
    if (target.bin_count == ACQ_MAX_BINS) begin
      if (env.fft_paths == 2) begin
        tb_log::check(result.cycles <= 3_682_800, $sformatf(
                      "%s: 81-bin search took %0d cycles, target 3682800 (10 ms)",
                      label,
                      result.cycles
                      ));
      end else begin
        tb_log::note($sformatf(
                     "%s: 81-bin search on one path took %0d cycles (%.2f ms), target 10 ms%s",
                     label,
                     result.cycles,
                     real'(result.cycles) / 368_280.0,
                     result.cycles > 3_682_800 ? ", missed" : ""
                     ));
      end
    end
  endfunction

  // Wait for the interrupt of one finished search, check and clear it
  task automatic acq_check_interrupt(int unsigned rises_before, string label);
    logic [31:0] data;
    env.cycles(10);
    env.rd(R_IRQ_STATUS, data);
    tb_log::check(data[ACQ_IRQ_BIT] === 1'b1, $sformatf(
                  "%s: IRQ_STATUS 0x%08h without ACQ_IRQ_BIT", label, data));
    tb_log::check(env.monitor.irq_rise_cycles.size() == rises_before + 1, $sformatf(
                  "%s: irq rose %0d times, expected once",
                  label,
                  env.monitor.irq_rise_cycles.size() - rises_before
                  ));
    env.wr(R_IRQ_STATUS, 32'(1) << ACQ_IRQ_BIT);
    env.cycles(4);
    tb_log::check(env.pins.irq === 1'b0, $sformatf("%s: irq still high after the clear", label));
  endtask

  // Wait for the snapshot and check where it starts
  task automatic acq_finish_capture(longint unsigned armed_before, longint unsigned armed_after);
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] phase;
    bit reached;
    fw.acq_wait_status(ACQ_SNAPSHOT, 1'b1, 9_000_000, 50_000, status, reached);
    tb_log::check(reached, $sformatf("no snapshot within 24 ms of the capture (STATUS 0x%08h)",
                                     status));
    env.rd(R_ACQ_SNAP_INDEX_LO, low);
    env.rd(R_ACQ_SNAP_INDEX_HI, high);
    env.rd(R_ACQ_SNAP_PHASE, phase);
    acq_snap_index = {high, low};
    acq_snap_phase = phase[12:0];
    tb_log::note($sformatf(
                 "snapshot held, STATUS 0x%08h, start index %0d, phase %0d",
                 status,
                 acq_snap_index,
                 acq_snap_phase
                 ));
    tb_log::check(acq_snap_index >= armed_before && acq_snap_index <= armed_after + 10, $sformatf(
                  "snapshot starts at %0d, capture armed between %0d and %0d",
                  acq_snap_index,
                  armed_before,
                  armed_after
                  ));
    tb_log::check(phase[31:13] == 0 && acq_snap_phase < 512, $sformatf(
                  "SNAP_PHASE 0x%08h at the snapshot start", phase));
    tb_log::check(status[ACQ_DISCONTINUITY] === 1'b0, "discontinuity flagged on a clean capture");
  endtask

  // Capture one snapshot with two satellites, queue two searches behind it and check both
  // results, their registers, interrupts and order
  task acq_search();
    acq_target_t targets[2];
    acq_registers_t regs[2];
    logic [31:0] status;
    longint unsigned armed_before;
    longint unsigned armed_after;
    logic [1:0] resp;
    bit reached;
    int unsigned rises;
    int bin_a = int'($urandom_range(60)) - 30;
    int bin_b = int'($urandom_range(60)) - 30;

    bring_up(1);
    tb_log::note("acquisition registers after reset");
    expect_value(R_ACQ_STATUS, 32'd0, "acquisition STATUS after reset");
    expect_value(R_ACQ_CONFIG, 32'h0000_0060, "acquisition CONFIG after reset");
    expect_value(R_ACQ_CENTER, 32'd0, "acquisition CENTER after reset");
    env.axil.write_expect(R_ACQ_CONFIG, 32'(env.num_bands), AXI_RESP_SLVERR);
    env.axil.write_expect(R_ACQ_SEARCH, 32'h0000_0003, AXI_RESP_SLVERR);
    env.axil.write_expect(R_ACQ_SEARCH, {9'd0, 7'd82, 8'hD8, 8'h43}, AXI_RESP_SLVERR);
    expect_value(R_ACQ_STATUS, 32'd0, "acquisition STATUS after refused searches");

    // Mix band 0 down from its IF
    acq_center = firmware::center_of(fw.band_if_hz[0]);
    fw.acq_setup(0, 6, acq_center);
    expect_value(R_ACQ_CONFIG, 32'h0000_0060, "acquisition CONFIG");
    expect_value(R_ACQ_CENTER, 32'(acq_center), "acquisition CENTER");
    env.wr(R_IRQ_ENABLE, 32'(1) << ACQ_IRQ_BIT);

    // Place two satellites well inside their bins
    if (bin_b == bin_a) bin_b = bin_a > 0 ? bin_a - 7 : bin_a + 7;
    acq_add_satellite(0, 3, 45.0, bin_a, real'(int'($urandom_range(120)) - 60), targets[0]);
    acq_add_satellite(0, 4, 45.0, bin_b, real'(int'($urandom_range(120)) - 60), targets[1]);
    targets[0].first_bin = -40;
    targets[0].bin_count = ACQ_MAX_BINS;
    targets[1].first_bin = bin_b - 10 + int'($urandom_range(8)) - 4;
    targets[1].bin_count = 21;
    env.cycles(40_000);

    // Arm the capture and queue both searches while it runs
    tb_log::note("arming a capture");
    fw.acq_capture(armed_before, armed_after, resp);
    tb_log::check(resp == AXI_RESP_OKAY, $sformatf("capture command answered %0d", resp));
    tb_log::note($sformatf("capture armed between time index %0d and %0d", armed_before,
                           armed_after));
    env.rd(R_ACQ_STATUS, status);
    tb_log::check(status[ACQ_CAPTURING] === 1'b1 && status[ACQ_SNAPSHOT] === 1'b0, $sformatf(
                  "STATUS 0x%08h just after a capture was armed", status));
    env.axil.write_expect(R_ACQ_CONTROL, 32'd1, AXI_RESP_SLVERR);
    for (int unsigned k = 0; k < 2; k++) begin
      fw.acq_search(targets[k].slot, 1'b1, 1'b0, targets[k].first_bin, targets[k].bin_count, resp);
      tb_log::check(resp == AXI_RESP_OKAY, $sformatf(
                    "search %0d of slot %0d answered %0d", k, targets[k].slot, resp));
    end
    env.rd(R_ACQ_STATUS, status);
    tb_log::check(status[6:4] == 3'd2 && status[ACQ_SEARCHING] === 1'b0 &&
                  status[ACQ_QUEUE_FULL] === 1'b0 && status[ACQ_CAPTURING] === 1'b1, $sformatf(
                  "STATUS 0x%08h with two searches queued behind a capture", status));

    acq_finish_capture(armed_before, armed_after);
    env.rd(R_ACQ_STATUS, status);
    tb_log::check(status[ACQ_SEARCHING] === 1'b1 && status[6:4] == 3'd1, $sformatf(
                  "STATUS 0x%08h while the first search runs", status));
    env.axil.write_expect(R_ACQ_CONTROL, 32'd1, AXI_RESP_SLVERR);

    // Collect each result as it completes
    for (int unsigned k = 0; k < 2; k++) begin
      rises = env.monitor.irq_rise_cycles.size();
      fw.acq_wait_completed(k + 1, 9_000_000, status, reached);
      tb_log::check(reached, $sformatf("search %0d did not complete (STATUS 0x%08h)", k, status));
      tb_log::note($sformatf("search %0d complete, STATUS 0x%08h", k, status));
      acq_read_registers(regs[k]);
      acq_check_interrupt(rises, $sformatf("search %0d", k));
    end
    env.rd(R_ACQ_STATUS, status);
    tb_log::check(status === {16'd2, 7'd0, 1'b0, 1'b0, 3'd0, 1'b0, 1'b0, 1'b1, 1'b0}, $sformatf(
                  "STATUS 0x%08h after both searches", status));

    // Read both records back from the buffer, in order
    acq_drain_records();
    tb_log::note(env.board.summary());
    tb_log::check(env.board.acq_results.size() == 2, $sformatf(
                  "%0d result records in the buffer, expected 2", env.board.acq_results.size()));
    for (int unsigned k = 0; k < 2 && k < env.board.acq_results.size(); k++) begin
      string label = $sformatf("search %0d", k);
      acq_compare_registers(env.board.acq_results[k], regs[k], label);
      acq_check_result(env.board.acq_results[k], targets[k], label);
    end
    acq_check_counters(2);
  endtask

  // Stop the background service before the last read, so two readers never race on the index
  task acq_drain_records();
    env.cycles(20_000);
    env.dma_polling = 1'b0;
    env.cycles(8000);
    env.dma_service();
  endtask

  // Check the record counters once every record has been read
  task automatic acq_check_counters(int unsigned results);
    logic [31:0] data;
    expect_value(20'(R_DROP_FIFO + 4 * (ACQ_REC_RESULT - 1)), 32'd0, "DROP_FIFO of results");
    expect_value(20'(R_DROP_BUFFER + 4 * (ACQ_REC_RESULT - 1)), 32'd0, "DROP_BUFFER of results");
    env.rd(R_RECORDS, data);
    tb_log::check(data == env.board.total(), $sformatf(
                  "RECORDS reads %0d, the buffer held %0d records", data, env.board.total()));
    tb_log::check(env.board.seen[ACQ_REC_RESULT] == results, $sformatf(
                  "%0d result records seen, expected %0d", env.board.seen[ACQ_REC_RESULT], results
                  ));
  endtask

  // Where firmware expects the satellite from a result: the input sample of a pilot epoch, with
  // the half-sample lead of the integrate-and-dump window taken out, and the carrier in Hz
  function void acq_estimate(record_board::acq_result_t result, output real epoch_index,
                             output real carrier_hz);
    epoch_index = real'(result.snap_index) +
        ((real'(result.code_phase) + 0.5) * 5115.0 - real'(result.snap_phase)) / 512.0;
    carrier_hz = acq_center_hz(acq_center) + real'(result.bin) * ACQ_BIN_HZ;
  endfunction

  // Fields of a measurement channel record that show the loops
  typedef struct {
    longint unsigned latch;
    bit              phase_lock;
    bit              code_lock;
    int unsigned     cn0;
    int unsigned     pli;
    longint          carr_fcw;
    real             code_chips;
  } acq_track_point_t;

  function acq_track_point_t acq_track_point(record_board::record_t record);
    acq_track_point_t point;
    logic [AXI_DATA_W-1:0] beat0 = record.beats[0];
    logic [AXI_DATA_W-1:0] beat1 = record.beats[1];
    logic [AXI_DATA_W-1:0] beat2 = record.beats[2];
    point.latch = beat0[127:64];
    point.phase_lock = beat0[26];
    point.code_lock = beat0[27];
    point.cn0 = beat0[47:32];
    point.pli = beat2[95:80];
    point.carr_fcw = longint'(signed'(beat1[127:80]));
    point.code_chips = real'(beat2[61:48]) + real'(beat2[47:0]) / 281474976710656.0;
    return point;
  endfunction

  // Search a satellite near a bin edge, start a channel from the result alone and follow the
  // loops into lock, every record checked against the model
  task acq_handoff();
    acq_target_t target;
    firmware::channel_t ch;
    record_board::acq_result_t result;
    acq_track_point_t points[$];
    logic [31:0] status;
    logic [31:0] lock;
    logic [1:0] resp;
    longint unsigned armed_before;
    longint unsigned armed_after;
    longint start_block;
    longint start_time;
    real epoch_index;
    real carrier_hz;
    real chips;
    real code_error;
    real true_carrier;
    bit reached;
    int unsigned channel = 0;
    int unsigned pull_in = 0;
    int unsigned track_ms = env.duration_ms > 40 ? env.duration_ms - 40 : 40;
    int bin = int'($urandom_range(40)) - 20;
    real edge_hz = (110.0 + real'($urandom_range(100)) / 10.0) * ($urandom_range(1) ? 1.0 : -1.0);

    bring_up(1);
    acq_center = firmware::center_of(fw.band_if_hz[0]);
    fw.acq_setup(0, 6, acq_center);
    acq_add_satellite(0, 5, 45.0, bin, edge_hz, target);
    target.first_bin = -40;
    target.bin_count = ACQ_MAX_BINS;
    true_carrier = fw.band_if_hz[0] + target.doppler_hz;

    // Configure the channel that will track it, with the arctan discriminator because the
    // overlay index is not known from a search
    ch.band = 0;
    ch.slot = target.slot;
    ch.kind = SIG_BOC11;
    ch.doppler_hz = target.doppler_hz;
    ch.code_phase = target.code_chips;
    ch.int_periods = 1;
    ch.code_len = 4092;
    ch.code_div = 10 * band_k(0);
    ch.rep_profile = 1;
    ch.loop_profile = 1;
    ch.tap_prompt = fw.tap_prompt_of[ch.rep_profile];
    ch.chips_per_sample = (10.23e6 * band_k(0) / ch.code_div) *
        (1.0 + target.doppler_hz / (band_k(0) * 10.23e6)) / 40.92e6;
    ch.sat = target.sat;
    ch.configured = 1'b1;
    fw.channels[channel] = ch;
    fw.configure_channel(channel);
    fw.set_corr_records(channel, 1'b1);
    meas_period_ms = 1;
    fw.measure(meas_period_ms, meas_offset_blocks, meas_offset_sample);
    env.cycles(40_000);

    // Capture and search
    tb_log::note("capturing and searching slot 5");
    fw.acq_capture(armed_before, armed_after, resp);
    tb_log::check(resp == AXI_RESP_OKAY, $sformatf("capture command answered %0d", resp));
    fw.acq_search(target.slot, 1'b1, 1'b0, target.first_bin, target.bin_count, resp);
    tb_log::check(resp == AXI_RESP_OKAY, $sformatf("search answered %0d", resp));
    acq_finish_capture(armed_before, armed_after);
    fw.acq_wait_completed(1, 9_000_000, status, reached);
    tb_log::check(reached, $sformatf("search did not complete (STATUS 0x%08h)", status));
    env.cycles(20_000);
    env.dma_polling = 1'b0;
    env.cycles(8000);
    env.dma_service();
    env.dma_polling = 1'b1;
    if (env.board.acq_results.size() != 1) begin
      tb_log::fail($sformatf("%0d result records, expected 1", env.board.acq_results.size()));
      return;
    end
    result = env.board.acq_results[0];
    acq_check_result(result, target, "search");

    // Convert the result to a start a few blocks ahead
    acq_estimate(result, epoch_index, carrier_hz);
    start_block = env.time_now() / 4092 + 4;
    start_time = 4092 * start_block;
    chips = (real'(start_time) - epoch_index) * 1.023e6 / 40.92e6 *
        (1.0 + (carrier_hz - fw.band_if_hz[0]) / (band_k(0) * 10.23e6));
    chips = chips - 4092.0 * $floor(chips / 4092.0);
    code_error = chips - true_code_phase(channel, start_time);
    code_error = code_error - 4092.0 * $floor(code_error / 4092.0 + 0.5);
    tb_log::note($sformatf(
                 "start at block %0d: code %.4f chips (error %.4f), carrier %.1f Hz (error %.1f)",
                 start_block,
                 chips,
                 code_error,
                 carrier_hz,
                 carrier_hz - true_carrier
                 ));
    fw.start(channel, start_block, int'($floor(chips)),
             longint'((chips - $floor(chips)) * 281474976710656.0), 0,
             firmware::fcw_of(carrier_hz), resp);
    tb_log::check(resp == AXI_RESP_OKAY, $sformatf("start answered %0d", resp));
    expect_result(channel, 1, "start from the search result");

    // Track and gather the measurement records
    run_for_ms(track_ms);
    finish_records(1'b0);
    foreach (env.board.history[k]) begin
      if (env.board.history[k].beats[0][7:0] == REC_MEAS_CHANNEL &&
          env.board.history[k].channel == channel) begin
        points.push_back(acq_track_point(env.board.history[k]));
      end
    end
    tb_log::check(points.size() >= 20, $sformatf("%0d measurement records", points.size()));

    // Find when the carrier came within 10 Hz of the truth and stayed there
    foreach (points[k]) begin
      real error_hz = real'(points[k].carr_fcw) * 40.92e6 / 281474976710656.0 - true_carrier;
      if (error_hz > 10.0 || error_hz < -10.0) pull_in = k + 1;
      if (k % 5 == 0 || k + 1 == points.size()) begin
        tb_log::note($sformatf(
                     "latch %0d: carrier error %.2f Hz, code %.4f chips, cn0 %.1f, pli %0d, lock %0b%0b",
                     points[k].latch,
                     error_hz,
                     points[k].code_chips,
                     real'(points[k].cn0) / 256.0,
                     points[k].pli,
                     points[k].code_lock,
                     points[k].phase_lock
                     ));
      end
    end
    tb_log::check(pull_in + 10 <= points.size(), $sformatf(
                  "carrier within 10 Hz of the truth only from latch %0d of %0d",
                  pull_in,
                  points.size()
                  ));
    if (points.size() >= 10) begin
      for (int unsigned k = points.size() - 10; k < points.size(); k++) begin
        real error_chips = points[k].code_chips - true_code_phase(channel, points[k].latch);
        error_chips = error_chips - 4092.0 * $floor(error_chips / 4092.0 + 0.5);
        tb_log::check(points[k].phase_lock && points[k].code_lock, $sformatf(
                      "latch %0d: phase lock %0b, code lock %0b",
                      points[k].latch,
                      points[k].phase_lock,
                      points[k].code_lock
                      ));
        tb_log::check(error_chips <= 0.25 && error_chips >= -0.25, $sformatf(
                      "latch %0d: code %.4f chips from the truth", points[k].latch, error_chips));
      end
    end
    env.rd(fw.page(channel) + 20'h184, lock);
    tb_log::check(lock[1:0] == 2'b11 && lock[3], $sformatf("LOCK 0x%08h after %0d ms", lock,
                                                           track_ms));
  endtask
