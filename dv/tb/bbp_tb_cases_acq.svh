// Acquisition scenarios

  // Dispatch the acquisition cases
  task acq_cases(output bit handled);
    handled = 1'b1;
    case (env.scenario)
      "acq_search": acq_search();
      "acq_handoff": acq_handoff();
      "acq_surface": acq_surface();
      "acq_capture_twice": acq_capture_twice();
      "acq_capture_at_start": acq_capture_at_start();
      default: handled = 1'b0;
    endcase
  endtask

  // Search target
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

  // Result registers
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
    logic [31:0] refined_phase;
    logic [31:0] refined_doppler;
  } acq_registers_t;

  longint acq_center;
  longint unsigned acq_snap_index;
  int unsigned acq_snap_phase;

  // C/N0 reading bounds
  // The band-limit and 3-bit losses and the 4 ms reading bound come from
  // dv/model/tools/run_cn0_track.sh.
  localparam real ACQ_FRONT_END_LOSS_DB = 0.6;
  localparam real ACQ_CN0_TOLERANCE_DB = 3.0;

  // Mixer frequency of a CENTER word
  static function real acq_center_hz(longint center);
    return real'(center) * 40.92e6 / 4294967296.0;
  endfunction

  // Circular code phase difference
  static function real acq_phase_difference(real a, real b);
    real d = a - b;
    while (d >= 8192.0) d -= 16384.0;
    while (d < -8192.0) d += 16384.0;
    return d;
  endfunction

  // Place a BOC(1,1) satellite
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
    env.rd(R_ACQ_RESULT_REFINED_PHASE, regs.refined_phase);
    env.rd(R_ACQ_RESULT_REFINED_DOPPLER, regs.refined_doppler);
  endtask

  // Compare result registers with the record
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
    tb_log::check(regs.refined_phase === 32'(result.refined_phase), $sformatf(
                  "%s: RESULT_REFINED_PHASE 0x%08h, record 0x%06h",
                  label,
                  regs.refined_phase,
                  result.refined_phase
                  ));
    tb_log::check(regs.refined_doppler === {16'd0, 16'(result.refined_doppler)}, $sformatf(
                  "%s: RESULT_REFINED_DOPPLER 0x%08h, record %0d",
                  label,
                  regs.refined_doppler,
                  result.refined_doppler
                  ));
  endfunction

  // Judge a result
  function void acq_check_result(record_board::acq_result_t result, acq_target_t target,
                                 string label, bit edge_either = 1'b0);
    real true_phase = bbp_model_acq_code_phase(
        env.model, target.sat, longint'(acq_snap_index), int'(acq_snap_phase));
    real true_offset = bbp_model_acq_doppler(
        env.model, target.sat, longint'(acq_snap_index) + 409_200, acq_center);
    int true_bin = bbp_model_acq_bin(true_offset);
    real from_edge = true_offset / ACQ_BIN_HZ - $floor(true_offset / ACQ_BIN_HZ) - 0.5;
    bit at_edge = edge_either && from_edge * ACQ_BIN_HZ <= 15.0 && from_edge * ACQ_BIN_HZ >= -15.0;
    int other_bin = from_edge < 0.0 ? true_bin + 1 : true_bin - 1;
    real error = acq_phase_difference(real'(result.code_phase), true_phase);
    real second_distance = acq_phase_difference(real'(result.second_phase),
                                                real'(result.peak_phase));
    real refined_error = acq_phase_difference(real'(result.refined_phase) / 256.0, true_phase);
    real doppler_error = real'(result.refined_doppler) / 256.0 * ACQ_BIN_HZ - true_offset;
    longint unsigned low = result.before_peak < result.after_peak ? result.before_peak :
        result.after_peak;
    longint unsigned divisor = result.peak > low ? result.peak - low : 0;
    longint unsigned spread = result.after_peak >= result.before_peak ?
        result.after_peak - result.before_peak : result.before_peak - result.after_peak;
    longint unsigned offset = divisor == 0 ? 0 : 128 * spread / divisor;
    longint unsigned expected_refined = (256 * longint'(result.peak_phase) + 128 +
                                         (result.after_peak >= result.before_peak ? offset :
                                          -offset)) & 64'h3F_FFFF;
    int unsigned expected_phase = ((expected_refined + 128) / 256) % ACQ_FFT_POINTS;
    int refined_from_bin = result.refined_doppler - 256 * result.bin;
    int unsigned transforms = 5 * target.bin_count + 32;
    longint unsigned least_cycles = longint'(transforms) * (16384 / env.fft_paths);

    tb_log::note($sformatf("%s: %s", label, record_board::acq_result_text(result)));
    tb_log::note($sformatf(
                 "%s: truth phase %.3f bin %0d (%.1f Hz), phase error %.3f samples, refined %.3f samples and %.1f Hz, peak/second %.2f",
                 label,
                 true_phase,
                 true_bin,
                 true_offset,
                 error,
                 refined_error,
                 doppler_error,
                 result.second == 0 ? 0.0 : real'(result.peak) / real'(result.second)
                 ));

    // Header and snapshot
    tb_log::check(result.length == 4, $sformatf("%s: record of %0d beats", label, result.length));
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

    // Check the search bin
    // A Doppler within 15 Hz of a bin edge may take either bin.
    if (at_edge) begin
      tb_log::note($sformatf("%s: true Doppler %.1f Hz from the edge of bins %0d and %0d", label,
                             from_edge * ACQ_BIN_HZ, true_bin, other_bin));
      tb_log::check(result.bin == true_bin || result.bin == other_bin, $sformatf(
                    "%s: bin %0d, true Doppler lies between bins %0d and %0d",
                    label,
                    result.bin,
                    true_bin,
                    other_bin
                    ));
    end else begin
      tb_log::check(result.bin == true_bin, $sformatf(
                    "%s: bin %0d, true Doppler is nearest bin %0d", label, result.bin, true_bin));
    end
    tb_log::check(error >= -1.0 && error <= 1.0, $sformatf(
                  "%s: code phase %0d is %.3f samples from the true %.3f",
                  label,
                  result.code_phase,
                  error,
                  true_phase
                  ));

    // Check the refinement
    tb_log::check(result.refined_phase == expected_refined, $sformatf(
                  "%s: refined code phase %0d, the peak at %0d with %0d and %0d around it gives %0d",
                  label,
                  result.refined_phase,
                  result.peak_phase,
                  result.before_peak,
                  result.after_peak,
                  expected_refined
                  ));
    tb_log::check(result.code_phase == expected_phase, $sformatf(
                  "%s: reported code phase %0d, refined phase gives %0d",
                  label,
                  result.code_phase,
                  expected_phase
                  ));
    tb_log::check(refined_from_bin >= -128 && refined_from_bin <= 128, $sformatf(
                  "%s: refined Doppler %0d/256 does not round to bin %0d",
                  label,
                  result.refined_doppler,
                  result.bin
                  ));
    tb_log::check(result.before_peak <= result.peak && result.after_peak <= result.peak, $sformatf(
                  "%s: cells %0d and %0d beside the peak %0d",
                  label,
                  result.before_peak,
                  result.after_peak,
                  result.peak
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
                  result.peak_phase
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

  // Wait for a search interrupt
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

  // Check the snapshot start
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

  // Two queued searches on one snapshot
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

    // Place two satellites
    if (bin_b == bin_a) bin_b = bin_a > 0 ? bin_a - 7 : bin_a + 7;
    acq_add_satellite(0, 3, 45.0, bin_a, real'(int'($urandom_range(120)) - 60), targets[0]);
    acq_add_satellite(0, 4, 45.0, bin_b, real'(int'($urandom_range(120)) - 60), targets[1]);
    targets[0].first_bin = -40;
    targets[0].bin_count = ACQ_MAX_BINS;
    targets[1].first_bin = bin_b - 10 + int'($urandom_range(8)) - 4;
    targets[1].bin_count = 21;
    env.cycles(40_000);

    // Arm and queue the searches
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

    // Collect the results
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

    // Read both records back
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

  // Stop the record service
  // Two readers would otherwise race on the read index.
  task acq_drain_records();
    env.cycles(20_000);
    env.dma_polling = 1'b0;
    env.cycles(8000);
    env.dma_service();
  endtask

  // Check the record counters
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

  // Expected satellite from a result
  function void acq_estimate(record_board::acq_result_t result, output real epoch_index,
                             output real carrier_hz);
    epoch_index = real'(result.snap_index) +
        (real'(result.refined_phase) / 256.0 * 5115.0 - real'(result.snap_phase)) / 512.0;
    carrier_hz = acq_center_hz(acq_center) + real'(result.refined_doppler) / 256.0 * ACQ_BIN_HZ;
  endfunction

  // Hand-off loop profiles
  // Costas is used because a search does not give the overlay index. The pull-in FLL covers a
  // quarter cycle per 4 ms update (62.5 Hz), more than the refined Doppler's error.
  static function firmware::loop_profile_t acq_pull_in_profile();
    return firmware::loop_design(firmware::pll_bandwidth(4.0e-3),
                                 firmware::fll_bandwidth(4.0e-3, 1'b1),
                                 firmware::dll_bandwidth(), 4.0e-3,
                                 firmware::code_slope(3.0, 0.2), 1'b1);
  endfunction

  static function firmware::loop_profile_t acq_track_profile();
    return firmware::loop_design(firmware::pll_bandwidth(4.0e-3),
                                 firmware::fll_bandwidth(4.0e-3, 1'b0),
                                 firmware::dll_bandwidth(), 4.0e-3,
                                 firmware::code_slope(3.0, 0.2), 1'b1);
  endfunction

  // Loop fields of a record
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

  // Search, hand off and lock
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
    int unsigned pulled_ms = 0;
    int unsigned switched_ms = 0;
    int unsigned track_ms = env.duration_ms > 40 ? env.duration_ms - 40 : 40;
    longint unsigned switch_time = 0;
    int unsigned tracked = 0;
    real tracked_cn0 = 0.0;
    real sat_cn0 = 45.0;
    real pilot_share = 0.5;
    real pilot_cn0 = sat_cn0 + 10.0 * $log10(pilot_share);
    real expected_cn0 = pilot_cn0 - ACQ_FRONT_END_LOSS_DB;
    int bin = int'($urandom_range(40)) - 20;
    real edge_hz = (110.0 + real'($urandom_range(100)) / 10.0) * ($urandom_range(1) ? 1.0 : -1.0);

    bring_up(1);
    acq_center = firmware::center_of(fw.band_if_hz[0]);
    fw.acq_setup(0, 6, acq_center);
    acq_add_satellite(0, 5, sat_cn0, bin, edge_hz, target);
    tb_log::check(bbp_model_sat_set(env.model, target.sat, "pilot_share", pilot_share) >= 0,
                  "model refused a satellite setting");
    tb_log::note($sformatf("slot 5: the pilot carries %.2f dB-Hz, so C/N0 should read near %.2f",
                           pilot_cn0, expected_cn0));
    target.bin_count = 21;
    target.first_bin = bin - 10 + int'($urandom_range(8)) - 4;
    true_carrier = fw.band_if_hz[0] + target.doppler_hz;

    // Configure on the pull-in profile
    firmware::note_profile(2, acq_pull_in_profile());
    fw.set_loop_profile(2, acq_pull_in_profile());
    firmware::note_profile(3, acq_track_profile());
    fw.set_loop_profile(3, acq_track_profile());
    ch.band = 0;
    ch.slot = target.slot;
    ch.kind = SIG_BOC11;
    ch.doppler_hz = target.doppler_hz;
    ch.code_phase = target.code_chips;
    ch.int_periods = 1;
    ch.code_len = 4092;
    ch.code_div = 10 * band_k(0);
    ch.rep_profile = 1;
    ch.loop_profile = 2;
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
    acq_check_result(result, target, "search", 1'b1);

    // Convert the result to a start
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

    // Pull in, then track
    // Pull-in lasts until phase lock, for at most 80 ms.
    while (switched_ms == 0) begin
      run_for_ms(1);
      pulled_ms++;
      env.rd(fw.page(channel) + 20'h184, lock);
      if (lock[0] || pulled_ms >= 80) begin
        fw.profile_switch(channel, 3, resp);
        tb_log::check(resp == AXI_RESP_OKAY, $sformatf("profile switch answered %0d", resp));
        expect_result(channel, 1, "switch to the tracking profile");
        switched_ms = pulled_ms;
        switch_time = env.time_now();
        tb_log::note($sformatf("switched to the tracking profile after %0d ms (LOCK 0x%08h)",
                               switched_ms, lock));
      end
    end
    tb_log::check(lock[0], $sformatf("no phase lock in %0d ms of pull-in", switched_ms));

    // Gather the records
    run_for_ms(track_ms > switched_ms ? track_ms - switched_ms : 1);
    finish_records(1'b0);
    foreach (env.board.history[k]) begin
      if (env.board.history[k].beats[0][7:0] == REC_MEAS_CHANNEL &&
          env.board.history[k].channel == channel) begin
        points.push_back(acq_track_point(env.board.history[k]));
      end
    end
    tb_log::check(points.size() >= 20, $sformatf("%0d measurement records", points.size()));

    // Find the carrier settling time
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

    // Check the C/N0 readings
    foreach (points[k]) begin
      if (points[k].latch > switch_time) begin
        tracked_cn0 += real'(points[k].cn0) / 256.0;
        tracked++;
      end
    end
    tb_log::check(tracked > 0, "no measurement record on the tracking profile");
    if (tracked > 0) begin
      tracked_cn0 = tracked_cn0 / real'(tracked);
      tb_log::note($sformatf("C/N0 on the tracking profile: mean %.2f dB-Hz over %0d records",
                             tracked_cn0, tracked));
      tb_log::check(tracked_cn0 >= expected_cn0 - ACQ_CN0_TOLERANCE_DB &&
                    tracked_cn0 <= expected_cn0 + ACQ_CN0_TOLERANCE_DB, $sformatf(
                    "C/N0 reading %.2f dB-Hz, expected %.2f within %.1f dB",
                    tracked_cn0,
                    expected_cn0,
                    ACQ_CN0_TOLERANCE_DB
                    ));
    end
    env.rd(fw.page(channel) + 20'h184, lock);
    tb_log::check(lock[1:0] == 2'b11 && lock[3], $sformatf("LOCK 0x%08h after %0d ms", lock,
                                                           track_ms));
  endtask

  static function int unsigned bit_reverse14(int unsigned value);
    int unsigned reversed = 0;
    for (int k = 0; k < 14; k++) reversed |= ((value >> k) & 1) << (13 - k);
    return reversed;
  endfunction

  // Sample the FIFO peak
  task automatic acq_watch_fifo(input int unsigned completed, output int unsigned largest,
                                output logic [31:0] status, output bit reached);
    logic [31:0] level;
    longint unsigned waited = 0;
    largest = 0;
    reached = 1'b0;
    while (waited < 12_000_000) begin
      env.rd(R_FIFO_LEVEL, level);
      if (level[9:0] > largest) largest = level[9:0];
      env.rd(R_ACQ_STATUS, status);
      if (status[31:16] >= 16'(completed)) begin
        reached = 1'b1;
        return;
      end
      env.cycles(997);
      waited += 1000;
      if (waited % 1_840_000 == 0) begin
        tb_log::note($sformatf("search running, STATUS 0x%08h, FIFO_LEVEL %0d, %s", status,
                               level[9:0], env.board.summary()));
      end
    end
  endtask

  // Assemble the surfaces
  function void acq_collect_surfaces(record_board::acq_result_t result, acq_target_t target,
                                     ref int unsigned cells[]);
    int unsigned expected = 512 * target.bin_count;
    int unsigned count = env.board.acq_surfaces.size();
    int unsigned bad_header = 0;
    int unsigned bad_order = 0;
    int unsigned late = 0;

    tb_log::check(count == expected, $sformatf(
                  "%0d surface records for %0d bins, expected %0d", count, target.bin_count,
                  expected));
    cells = new[target.bin_count * ACQ_FFT_POINTS];
    for (int unsigned j = 0; j < count && j < expected; j++) begin
      record_board::beat_list_t beats = env.board.acq_surfaces[j];
      logic [AXI_DATA_W-1:0] header = beats[0];
      int unsigned bin_index = j / 512;
      int unsigned first_slot = 32 * (j % 512);

      // Check the header
      if (beats.size() != 9 || header[23:16] != 8'(target.slot) || header[25:24] != 2'b00 ||
          header[63:56] != 8'(result.exponent) || header[127:64] != result.snap_index) begin
        if (bad_header < 5) begin
          tb_log::note($sformatf("surface record %0d: %0d beats, header %032h", j, beats.size(),
                                 header));
        end
        bad_header++;
      end
      if (header[55:48] != 8'(target.first_bin + int'(bin_index)) ||
          header[45:32] != 14'(first_slot)) begin
        if (bad_order < 5) begin
          tb_log::note($sformatf(
                       "surface record %0d: bin %0d slot %0d, expected bin %0d slot %0d",
                       j,
                       signed'(header[55:48]),
                       header[45:32],
                       target.first_bin + int'(bin_index),
                       first_slot
                       ));
        end
        bad_order++;
      end
      if (env.board.acq_surface_arrival[j] > result.arrival) late++;

      // Place the cells by code phase
      for (int unsigned beat = 1; beat < 9 && beat < beats.size(); beat++) begin
        for (int unsigned k = 0; k < 4; k++) begin
          int unsigned slot_index = first_slot + 4 * (beat - 1) + k;
          int unsigned phase = bit_reverse14(slot_index);
          cells[bin_index*ACQ_FFT_POINTS+phase] = beats[beat][32*k+:32];
        end
      end
    end
    tb_log::check(bad_header == 0, $sformatf(
                  "%0d surface records with a wrong length, slot, flags, exponent or snapshot",
                  bad_header));
    tb_log::check(bad_order == 0, $sformatf("%0d surface records out of bin or slot order",
                                            bad_order));
    tb_log::check(late == 0, $sformatf("%0d surface records after the result record", late));
  endfunction

  // Check the result against the surfaces
  function void acq_check_against_surfaces(record_board::acq_result_t result,
                                           acq_target_t target, const ref int unsigned cells[]);
    int unsigned best = 0;
    int unsigned peak_bin = 0;
    int unsigned peak_phase = 0;
    int unsigned second = 0;
    int unsigned base;
    longint unsigned sum = 0;

    // Find the peak
    // Ties go to the earliest bin and lowest phase.
    for (int unsigned b = 0; b < target.bin_count; b++) begin
      for (int unsigned n = 0; n < ACQ_FFT_POINTS; n++) begin
        if (cells[b*ACQ_FFT_POINTS+n] > best) begin
          best = cells[b*ACQ_FFT_POINTS+n];
          peak_bin = b;
          peak_phase = n;
        end
      end
    end
    tb_log::note($sformatf(
                 "surfaces: peak %0d in bin %0d at %0d", best, target.first_bin + int'(peak_bin),
                 peak_phase));
    tb_log::check(best == result.peak && peak_phase == result.peak_phase, $sformatf(
                  "surface peak %0d at %0d, result peak %0d at %0d",
                  best,
                  peak_phase,
                  result.peak,
                  result.peak_phase
                  ));
    if (result.flags[2]) begin
      tb_log::check(result.bin == target.first_bin + int'(peak_bin) - 1 ||
                    result.bin == target.first_bin + int'(peak_bin) + 1, $sformatf(
                    "overlay rule moved the bin to %0d from the surface peak bin %0d",
                    result.bin,
                    target.first_bin + int'(peak_bin)
                    ));
    end else begin
      tb_log::check(result.bin == target.first_bin + int'(peak_bin), $sformatf(
                    "reported bin %0d, surface peak bin %0d",
                    result.bin,
                    target.first_bin + int'(peak_bin)
                    ));
    end

    // Cells beside the peak
    base = peak_bin * ACQ_FFT_POINTS;
    tb_log::check(
        result.before_peak == cells[base+(peak_phase+ACQ_FFT_POINTS-1)%ACQ_FFT_POINTS] &&
        result.after_peak == cells[base+(peak_phase+1)%ACQ_FFT_POINTS], $sformatf(
        "cells beside the peak %0d and %0d, surface %0d and %0d",
        result.before_peak,
        result.after_peak,
        cells[base+(peak_phase+ACQ_FFT_POINTS-1)%ACQ_FFT_POINTS],
        cells[base+(peak_phase+1)%ACQ_FFT_POINTS]
        ));
    if (peak_bin > 0) begin
      tb_log::check(result.previous == cells[base-ACQ_FFT_POINTS+peak_phase], $sformatf(
                    "previous bin at the peak phase %0d, surface %0d",
                    result.previous,
                    cells[base-ACQ_FFT_POINTS+peak_phase]
                    ));
    end
    if (peak_bin + 1 < target.bin_count) begin
      tb_log::check(result.next == cells[base+ACQ_FFT_POINTS+peak_phase], $sformatf(
                    "next bin at the peak phase %0d, surface %0d",
                    result.next,
                    cells[base+ACQ_FFT_POINTS+peak_phase]
                    ));
    end

    // Second peak and bin sum
    for (int unsigned n = 0; n < ACQ_FFT_POINTS; n++) begin
      int unsigned distance = (n + ACQ_FFT_POINTS - peak_phase) % ACQ_FFT_POINTS;
      if (distance > ACQ_FFT_POINTS / 2) distance = ACQ_FFT_POINTS - distance;
      sum += cells[base+n];
      if (distance > 4 && cells[base+n] > second) second = cells[base+n];
    end
    tb_log::check(result.second == second && cells[base+result.second_phase] == second,
                  $sformatf(
                  "second peak %0d at %0d, surface gives %0d (cell there %0d)",
                  result.second,
                  result.second_phase,
                  second,
                  cells[base+result.second_phase]
                  ));
    tb_log::check(result.sum == sum, $sformatf(
                  "surface sum %0d, the peak bin adds up to %0d", result.sum, sum));
  endfunction

  // Recompute with NumPy
  task automatic acq_numpy_check(record_board::acq_result_t result, acq_target_t target,
                                 const ref int unsigned cells[]);
    string root;
    string work;
    string script;
    string line;
    int file;
    int status;
    int verdicts = 0;
    int written;
    int unsigned unknown = 0;
    longint unsigned first;

    if (!$value$plusargs("acq_root=%s", root)) root = ".";
    if (!$value$plusargs("acq_work=%s", work)) work = "build/acq_top";
    work = $sformatf("%s/%s_%0d", work, env.scenario, env.seed);
    script = {root, "/dv/model/acq_surface.py"};
    file = $fopen(script, "r");
    if (file == 0) begin
      tb_log::fail($sformatf("NumPy surface check not run: %s not found (set +acq_root)", script));
      return;
    end
    $fclose(file);
    void'($system({"mkdir -p ", work}));

    // Model input samples
    tb_log::note($sformatf("writing the snapshot input and %0d surfaces to %s", target.bin_count,
                           work));
    written = bbp_model_acq_dump(env.model, 0, longint'(result.snap_index), 820_000,
                                 {work, "/fe.bin"});
    tb_log::check(written == 820_000, $sformatf("model gave %0d snapshot samples", written));

    // Design input samples
    first = result.snap_index - env.pins.fe_trace_from;
    if (result.snap_index < env.pins.fe_trace_from ||
        first + 820_000 > longint'($size(env.pins.fe_trace))) begin
      tb_log::fail($sformatf("front-end trace from %0d does not hold the snapshot input",
                             env.pins.fe_trace_from));
    end else begin
      file = $fopen({work, "/fe_design.txt"}, "w");
      for (longint unsigned k = first; k < first + 820_000; k++) begin
        sample_t sample = sample_t'(env.pins.fe_trace[k]);
        if ($isunknown(env.pins.fe_trace[k])) unknown++;
        $fwrite(file, "%0d %0d\n", int'(sample.i), int'(sample.q));
      end
      $fclose(file);
      tb_log::check(unknown == 0, $sformatf("%0d unknown front-end samples in the snapshot input",
                                            unknown));
    end

    // Search settings and the code
    file = $fopen({work, "/meta.txt"}, "w");
    $fwrite(file, "snap_index %0d\nsnap_phase %0d\ncenter %0d\nshift 6\n", result.snap_index,
            result.snap_phase, acq_center);
    $fwrite(file, "first_bin %0d\nbins %0d\nboc 1\ncode ", target.first_bin, target.bin_count);
    for (int word = 0; word < 128; word++) begin
      $fwrite(file, "%08h%s", bbp_model_code_word(env.model, int'(target.slot), word),
              word == 127 ? "\n" : ",");
    end
    $fclose(file);
    file = $fopen({work, "/surface.txt"}, "w");
    foreach (cells[k]) $fwrite(file, "%0d\n", cells[k]);
    $fclose(file);

    // Run and count verdicts
    void'($system({"rm -f ", work, "/checks.txt"}));
    status = $system({"python3 ", script, " ", work});
    tb_log::note($sformatf("NumPy recomputation exited with %0d", status));
    file = $fopen({work, "/checks.txt"}, "r");
    if (file != 0) begin
      while ($fgets(line, file) > 0) begin
        if (line.len() < 5) continue;
        tb_log::check(line.substr(0, 3) == "PASS", $sformatf(
                      "NumPy: %s", line.substr(5, line.len() - 2)));
        verdicts++;
      end
      $fclose(file);
    end
    tb_log::check(verdicts > 0, "NumPy recomputation gave no verdict");
  endtask

  // Surfaces under backpressure
  task acq_surface();
    acq_target_t target;
    record_board::acq_result_t result;
    int unsigned cells[];
    logic [31:0] status;
    logic [31:0] data;
    logic [1:0] resp;
    longint unsigned armed_before;
    longint unsigned armed_after;
    int unsigned largest_level;
    bit reached;
    int bin = int'($urandom_range(40)) - 20;

    bring_up(1, 1024 * 1024);
    acq_center = firmware::center_of(fw.band_if_hz[0]);
    fw.acq_setup(0, 6, acq_center);
    acq_add_satellite(0, 6, 45.0, bin, real'(int'($urandom_range(120)) - 60), target);
    target.bin_count = 21;
    target.first_bin = bin - 10 + int'($urandom_range(8)) - 4;
    env.cycles(40_000);

    // Capture and search stalled
    tb_log::note($sformatf("capturing, then %0d bins with surface records from bin %0d",
                           target.bin_count, target.first_bin));
    env.pins.fe_trace_band = 0;
    env.pins.fe_trace_from = env.pins.fe_index;
    fw.acq_capture(armed_before, armed_after, resp);
    tb_log::check(resp == AXI_RESP_OKAY, $sformatf("capture command answered %0d", resp));
    fw.acq_search(target.slot, 1'b1, 1'b0, target.first_bin, target.bin_count, resp, 1'b1);
    tb_log::check(resp == AXI_RESP_OKAY, $sformatf("search answered %0d", resp));
    acq_finish_capture(armed_before, armed_after);
    env.mem.set_backpressure(40, 40, 40, 8);
    acq_watch_fifo(1, largest_level, status, reached);
    tb_log::check(reached, $sformatf("search did not complete (STATUS 0x%08h)", status));
    tb_log::note($sformatf("search complete, record FIFO held at most %0d beats", largest_level));
    tb_log::check(largest_level <= 68, $sformatf(
                  "record FIFO held %0d beats with only surface records and one result",
                  largest_level));
    env.mem.set_backpressure(0, 0, 0, 2);
    acq_drain_records();
    tb_log::note(env.board.summary());

    // Records and counters
    if (env.board.acq_results.size() != 1) begin
      tb_log::fail($sformatf("%0d result records, expected 1", env.board.acq_results.size()));
      return;
    end
    result = env.board.acq_results[0];
    acq_check_result(result, target, "surface search");
    for (int unsigned t = 1; t <= REC_TYPES; t++) begin
      expect_value(20'(R_DROP_FIFO + 4 * (t - 1)), 32'd0, $sformatf("DROP_FIFO[%0d]", t));
      expect_value(20'(R_DROP_BUFFER + 4 * (t - 1)), 32'd0, $sformatf("DROP_BUFFER[%0d]", t));
    end
    env.rd(R_RECORDS, data);
    tb_log::check(data == env.board.total(), $sformatf(
                  "RECORDS reads %0d, the buffer held %0d records", data, env.board.total()));

    // Surfaces
    acq_collect_surfaces(result, target, cells);
    if (cells.size() == 0) return;
    acq_check_against_surfaces(result, target, cells);
    acq_numpy_check(result, target, cells);
  endtask

  // Pick the second capture time
  // The satellite keeps its Doppler, so only the snapshot start moves its code phase. Arming about
  // half a code period (81,840 samples) away from the first start puts the peak of a stale search
  // some 8,192 samples from the truth.
  task automatic acq_wait_code_shift(input acq_target_t target, input real first_phase,
                                     output real shift);
    longint now = env.time_now();
    longint arm_at = now;
    shift = 0.0;
    for (longint t = now + 20_000; t < now + 20_000 + 163_680; t += 341) begin
      real moved = acq_phase_difference(
          bbp_model_acq_code_phase(env.model, target.sat, t, 0), first_phase);
      if (moved < 0.0) moved = -moved;
      if (moved > shift) begin
        shift = moved;
        arm_at = t;
      end
    end
    tb_log::note($sformatf("arming again at time index %0d, %0d samples from now, to move the code phase by %.1f samples",
                           arm_at, arm_at - now, shift));
    env.wait_time(arm_at);
  endtask

  // Two captures without a reset
  task acq_capture_twice();
    acq_target_t target;
    acq_registers_t regs[2];
    record_board::acq_result_t result;
    longint unsigned snap_index[2];
    real truth_phase[2];
    int unsigned cells[];
    logic [31:0] status;
    logic [1:0] resp;
    longint unsigned armed_before;
    longint unsigned armed_after;
    real shift;
    bit reached;
    bit written;
    int unsigned rises;
    int bin = int'($urandom_range(40)) - 20;

    bring_up(1, 1024 * 1024);
    acq_center = firmware::center_of(fw.band_if_hz[0]);
    fw.acq_setup(0, 6, acq_center);
    env.wr(R_IRQ_ENABLE, 32'(1) << ACQ_IRQ_BIT);
    acq_add_satellite(0, 2, 45.0, bin, real'(int'($urandom_range(120)) - 60), target);
    target.first_bin = bin - 1;
    target.bin_count = 3;
    env.cycles(40_000);

    for (int unsigned k = 0; k < 2; k++) begin
      string label = $sformatf("snapshot %0d", k);

      // Wait for the code phase to move
      if (k == 1) acq_wait_code_shift(target, truth_phase[0], shift);

      // Arm the capture and queue a search
      tb_log::note($sformatf("%s: arming a capture, then %0d bins from bin %0d with surfaces",
                             label, target.bin_count, target.first_bin));
      env.pins.fe_trace_band = 0;
      env.pins.fe_trace_from = env.pins.fe_index;
      fw.acq_capture(armed_before, armed_after, resp);
      tb_log::check(resp == AXI_RESP_OKAY, $sformatf(
                    "%s: capture with the engine idle answered %0d", label, resp));
      env.rd(R_ACQ_STATUS, status);
      tb_log::check(status === {16'(k), 16'h0001}, $sformatf(
                    "%s: STATUS 0x%08h just after the capture was armed, expected 0x%08h",
                    label,
                    status,
                    {16'(k), 16'h0001}
                    ));
      env.axil.write_expect(R_ACQ_CONTROL, 32'd1, AXI_RESP_SLVERR);
      fw.acq_search(target.slot, 1'b1, 1'b0, target.first_bin, target.bin_count, resp, 1'b1);
      tb_log::check(resp == AXI_RESP_OKAY, $sformatf("%s: search answered %0d", label, resp));
      env.rd(R_ACQ_STATUS, status);
      tb_log::check(status === {16'(k), 16'h0011}, $sformatf(
                    "%s: STATUS 0x%08h with a search queued behind the capture, expected 0x%08h",
                    label,
                    status,
                    {16'(k), 16'h0011}
                    ));

      // Wait for the snapshot
      // The capture takes about 7,400,000 cycles, and the wait gives up after 9,000,000.
      acq_finish_capture(armed_before, armed_after);
      env.rd(R_ACQ_STATUS, status);
      if (status[ACQ_SNAPSHOT] !== 1'b1) begin
        env.axil.write(R_ACQ_CONTROL, 32'd1, resp, written);
        tb_log::fail($sformatf(
                     "%s: capture armed at time index %0d never ended, STATUS 0x%08h, another capture answered %0d",
                     label,
                     armed_before,
                     status,
                     resp
                     ));
        return;
      end
      tb_log::check(status[ACQ_CAPTURING] === 1'b0 && status[ACQ_SEARCHING] === 1'b1 &&
                    status[6:4] == 3'd0 && status[31:16] == 16'(k), $sformatf(
                    "%s: STATUS 0x%08h once the snapshot is held", label, status));
      snap_index[k] = acq_snap_index;
      truth_phase[k] = bbp_model_acq_code_phase(
          env.model, target.sat, longint'(acq_snap_index), int'(acq_snap_phase));
      if (k == 1) begin
        real moved = acq_phase_difference(truth_phase[1], truth_phase[0]);
        tb_log::check(snap_index[1] >= snap_index[0] + 818_400, $sformatf(
                      "SNAP_INDEX %0d after the second capture, %0d after the first",
                      snap_index[1],
                      snap_index[0]
                      ));
        tb_log::note($sformatf("true code phase %.3f on the first snapshot, %.3f on the second",
                               truth_phase[0], truth_phase[1]));
        tb_log::check(moved > 4096.0 || moved < -4096.0, $sformatf(
                      "code phase moved by only %.1f samples between the snapshots", moved));
      end

      // Collect the result
      rises = env.monitor.irq_rise_cycles.size();
      fw.acq_wait_completed(k + 1, 9_000_000, status, reached);
      if (!reached) begin
        tb_log::fail($sformatf("%s: search did not complete (STATUS 0x%08h)", label, status));
        return;
      end
      tb_log::note($sformatf("%s: search complete, STATUS 0x%08h", label, status));
      acq_read_registers(regs[k]);
      acq_check_interrupt(rises, label);
      expect_value(R_ACQ_STATUS, {16'(k + 1), 16'h0002}, $sformatf(
                   "%s: acquisition STATUS after the search", label));
      acq_drain_records();
      env.dma_polling = 1'b1;
      tb_log::note(env.board.summary());
      if (env.board.acq_results.size() != k + 1) begin
        tb_log::fail($sformatf("%s: %0d result records, expected %0d", label,
                               env.board.acq_results.size(), k + 1));
        return;
      end
      result = env.board.acq_results[k];
      acq_compare_registers(result, regs[k], label);
      acq_check_result(result, target, label);

      // Check the surfaces
      acq_collect_surfaces(result, target, cells);
      if (cells.size() == 0) return;
      acq_check_against_surfaces(result, target, cells);
      acq_numpy_check(result, target, cells);
      env.board.acq_surfaces.delete();
      env.board.acq_surface_arrival.delete();
    end

    // Check the counters
    expect_value(R_ACQ_SNAP_INDEX_LO, snap_index[1][31:0], "SNAP_INDEX_LO at the end");
    expect_value(R_ACQ_SNAP_INDEX_HI, snap_index[1][63:32], "SNAP_INDEX_HI at the end");
    acq_check_counters(2);
  endtask

  // Take the next search interrupt
  // The interrupt is cleared and one more search queued at once, so one search always waits
  // behind the one that runs. A rise may come before the call, while an aimed write is offered.
  task automatic acq_next_rise(input acq_target_t target, inout int unsigned written,
                               inout int unsigned taken, output longint unsigned rise,
                               output bit seen);
    longint unsigned waited = 0;
    logic [1:0] resp;
    seen = 1'b0;
    while (env.monitor.irq_rise_cycles.size() <= taken) begin
      if (waited >= 3_000_000) begin
        tb_log::fail($sformatf("no search interrupt within %0d cycles", waited));
        return;
      end
      env.cycles(1000);
      waited += 1000;
    end
    seen = 1'b1;
    rise = env.monitor.irq_rise_cycles[taken];
    taken++;
    env.wr(R_IRQ_STATUS, 32'(1) << ACQ_IRQ_BIT);
    fw.acq_search(target.slot, 1'b1, 1'b0, target.first_bin, target.bin_count, resp);
    tb_log::check(resp == AXI_RESP_OKAY, $sformatf("search %0d answered %0d", written, resp));
    written++;
  endtask

  // Capture aimed at a search start
  // The start cycle of a queued search is not seen at the pins. Back-to-back searches repeat with a
  // fixed period, so the case predicts the next start from the interrupt and offers the capture
  // one cycle earlier on every search, starting well after it. The first write accepted is decoded
  // in the last cycle before the queued search would run, which is the start cycle itself.
  task acq_capture_at_start();
    acq_target_t target;
    acq_registers_t regs;
    record_board::acq_result_t result;
    logic [31:0] status;
    logic [1:0] resp;
    longint unsigned armed_before;
    longint unsigned armed_after;
    longint unsigned first_snap;
    longint unsigned rise;
    longint unsigned last_rise;
    longint unsigned period;
    longint unsigned offer;
    real truth_before;
    real truth_after;
    int offset = 8;
    int unsigned written = 0;
    int unsigned taken;
    bit accepted = 1'b0;
    bit seen;
    bit ok;
    int bin = int'($urandom_range(40)) - 20;

    bring_up(1, 1024 * 1024);
    acq_center = firmware::center_of(fw.band_if_hz[0]);
    fw.acq_setup(0, 6, acq_center);
    env.wr(R_IRQ_ENABLE, 32'(1) << ACQ_IRQ_BIT);
    acq_add_satellite(0, 2, 45.0, bin, real'(int'($urandom_range(120)) - 60), target);
    target.first_bin = bin;
    target.bin_count = 1;
    env.cycles(40_000);

    // Take the first snapshot
    tb_log::note("arming the first capture");
    fw.acq_capture(armed_before, armed_after, resp);
    tb_log::check(resp == AXI_RESP_OKAY, $sformatf("first capture answered %0d", resp));
    acq_finish_capture(armed_before, armed_after);
    env.rd(R_ACQ_STATUS, status);
    if (status[ACQ_SNAPSHOT] !== 1'b1) begin
      tb_log::fail($sformatf("first capture never ended, STATUS 0x%08h", status));
      return;
    end
    first_snap = acq_snap_index;
    truth_before = bbp_model_acq_code_phase(
        env.model, target.sat, longint'(acq_snap_index), int'(acq_snap_phase));

    // Keep the register port free
    // A record poll in flight would delay the aimed write.
    env.dma_polling = 1'b0;
    env.cycles(8000);

    // Measure the search period
    for (int unsigned k = 0; k < 2; k++) begin
      fw.acq_search(target.slot, 1'b1, 1'b0, target.first_bin, target.bin_count, resp);
      tb_log::check(resp == AXI_RESP_OKAY, $sformatf("search %0d answered %0d", written, resp));
      written++;
    end
    taken = env.monitor.irq_rise_cycles.size();
    acq_next_rise(target, written, taken, last_rise, seen);
    acq_next_rise(target, written, taken, rise, seen);
    period = rise - last_rise;
    last_rise = rise;
    acq_next_rise(target, written, taken, rise, seen);
    if (!seen) return;
    tb_log::note($sformatf("searches of one bin repeat every %0d cycles, then %0d", period,
                           rise - last_rise));
    if (rise - last_rise != period) begin
      tb_log::fail("search period not repeatable, so no start cycle can be aimed at");
      return;
    end
    last_rise = rise;

    // Offer the capture one cycle earlier each time
    while (!accepted && offset >= -8) begin
      offer = last_rise + period + longint'(offset);
      if (env.pins.cycle + 400 >= offer) begin
        tb_log::fail($sformatf("cycle %0d passed before the write could be aimed at it", offer));
        return;
      end
      env.cycles(int'(offer - 200 - env.pins.cycle));
      fw.read_time(armed_before);
      env.cycles(int'(offer - env.pins.cycle));
      tb_log::check(env.pins.cycle == offer, $sformatf(
                    "aimed write offered in cycle %0d, not %0d", env.pins.cycle, offer));
      env.axil.offer_now = 1'b1;
      env.axil.write(R_ACQ_CONTROL, 32'd1, resp, ok, 4'hf, 1'b0);
      tb_log::check(ok && env.axil.write_accept_wait == 0, $sformatf(
                    "aimed write accepted after %0d cycles", env.axil.write_accept_wait));
      tb_log::note($sformatf("capture offered %0d cycles from the predicted interrupt answered %0d",
                             offset, resp));
      if (resp == AXI_RESP_OKAY) begin
        accepted = 1'b1;
        fw.read_time(armed_after);
      end else begin
        acq_next_rise(target, written, taken, rise, seen);
        if (!seen) return;
        if (rise - last_rise != period) begin
          tb_log::fail($sformatf("search ended %0d cycles after the one before, not %0d",
                                 rise - last_rise, period));
          return;
        end
        last_rise = rise;
        offset--;
      end
    end
    if (!accepted) begin
      tb_log::fail("no capture accepted from 8 cycles after to 8 cycles before the predicted interrupt");
      return;
    end
    tb_log::check(offset < 8, "capture accepted at the first offset, so the start cycle was not bracketed");

    // Check that the queued search waits
    env.rd(R_ACQ_STATUS, status);
    tb_log::check(status === {16'(written - 1), 16'h0011}, $sformatf(
                  "STATUS 0x%08h after the capture at the search start, expected 0x%08h",
                  status,
                  {16'(written - 1), 16'h0011}
                  ));
    acq_finish_capture(armed_before, armed_after);
    env.rd(R_ACQ_STATUS, status);
    if (status[ACQ_SNAPSHOT] !== 1'b1) begin
      tb_log::fail($sformatf(
                   "capture accepted at the search start never ended, STATUS 0x%08h", status));
      return;
    end
    truth_after = bbp_model_acq_code_phase(
        env.model, target.sat, longint'(acq_snap_index), int'(acq_snap_phase));
    tb_log::note($sformatf("true code phase %.3f on the first snapshot, %.3f on the second",
                           truth_before, truth_after));

    // Search the new snapshot
    fw.acq_wait_completed(written, 9_000_000, status, seen);
    if (!seen) begin
      tb_log::fail($sformatf("queued search did not complete (STATUS 0x%08h)", status));
      return;
    end
    acq_read_registers(regs);
    expect_value(R_ACQ_STATUS, {16'(written), 16'h0002}, "acquisition STATUS after the last search");
    acq_drain_records();
    tb_log::note(env.board.summary());
    if (env.board.acq_results.size() != written) begin
      tb_log::fail($sformatf("%0d result records, expected %0d", env.board.acq_results.size(),
                             written));
      return;
    end
    for (int unsigned k = 0; k + 1 < written; k++) begin
      tb_log::check(env.board.acq_results[k].snap_index == first_snap, $sformatf(
                    "search %0d reports snapshot %0d, the first snapshot starts at %0d",
                    k,
                    env.board.acq_results[k].snap_index,
                    first_snap
                    ));
    end
    result = env.board.acq_results[written-1];
    acq_compare_registers(result, regs, "search after the capture");
    acq_check_result(result, target, "search after the capture");
    acq_check_counters(written);
  endtask
