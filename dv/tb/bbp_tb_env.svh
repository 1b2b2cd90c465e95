// Testbench environment

class tb_env;
  virtual bbp_tb_pins_if pins;
  axil_master axil;
  axi_mem mem;
  rf_driver rf;
  pin_monitor monitor;
  record_board board;
  tb_coverage coverage;
  chandle model;

  int unsigned num_bands;
  int unsigned num_slices;
  int unsigned fft_paths;
  int unsigned num_channels;

  string scenario;
  int unsigned seed;
  int unsigned duration_ms;
  longint unsigned watchdog_cycles;

  // Generator offset and held samples
  longint time_of_gen0;
  int unsigned path_latency = 4;

  // Sample numbering
  // Sample numbers count clk_sample rises from the sample-domain reset release, behind the top's
  // reset synchronizer.
  int unsigned sample_sync_edges = 2;
  longint unsigned release_edge;

  // Break resume points
  longint breaks[$];
  longint break_estimate;

  // Hold checks over a break
  // The model computes whole blocks, so it must learn where the stream resumes first.
  bit break_pending;

  // Record service and resets
  bit dma_polling;
  int unsigned core_resets;
  int unsigned poll_interval = 3000;
  longint unsigned dma_size = 64 * 1024;

  function new(virtual bbp_tb_pins_if pins_vif, virtual bbp_tb_axil_if axil_vif,
               virtual bbp_tb_axi_if axi_vif, int unsigned bands, int unsigned slices,
               int unsigned paths);
    pins = pins_vif;
    num_bands = bands;
    num_slices = slices;
    fft_paths = paths;
    num_channels = num_slices * CH_PER_SLICE;

    // Take the case settings
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("duration_ms=%d", duration_ms)) duration_ms = 1;
    if (!$value$plusargs("watchdog_cycles=%d", watchdog_cycles)) begin
      watchdog_cycles = longint'(duration_ms + 20) * 368_280;
    end
    tb_log::test_name = scenario;

    if (!$value$plusargs("sample_sync_edges=%d", sample_sync_edges)) sample_sync_edges = 2;
    model = bbp_model_create(longint'(seed), int'(num_bands));
    void'(bbp_model_design_reports(model, 1));
    axil = new(axil_vif);
    mem = new(axi_vif);
    rf = new(pins, model, num_bands);
    monitor = new(pins);
    board = new(mem, model);
    coverage = new(pins, axil_vif, axi_vif);
  endfunction

  // Cycle watchdog
  task watchdog();
    while (pins.cycle < watchdog_cycles) cycles(int'(watchdog_cycles - pins.cycle));
    tb_log::fail($sformatf("watchdog fired after %0d core cycles", pins.cycle));
    tb_log::finish();
  endtask

  // Check readies in reset
  task reset_port_check();
    forever begin
      int unsigned low_cycles = 0;
      wait (pins.rst_n === 1'b0);
      while (1'b1) begin
        @(negedge pins.clk);
        if (pins.rst_n !== 1'b0) break;
        low_cycles++;
        if (low_cycles > 3) begin
          tb_log::check(
              axil.vif.awready !== 1'b1 && axil.vif.wready !== 1'b1 &&
                        axil.vif.arready !== 1'b1 && axil.vif.bvalid !== 1'b1 &&
                        axil.vif.rvalid !== 1'b1,
              "AXI-Lite ready or valid high during core reset");
          tb_log::check(mem.vif.awvalid !== 1'b1 && mem.vif.wvalid !== 1'b1,
                        "DMA AWVALID or WVALID high during core reset");
        end
      end
    end
  endtask

  // Core clock period
  realtime core_period;

  // Wait for core edges
  // A long wait sleeps to a quarter period before its last edge so that the thread does not wake on
  // every edge.
  task cycles(int unsigned count);
    realtime first_edge;
    if (count < 16) begin
      repeat (count) @(negedge pins.clk);
      return;
    end

    // Measure the period
    @(negedge pins.clk);
    count--;
    if (core_period == 0.0) begin
      first_edge = $realtime;
      @(negedge pins.clk);
      count--;
      core_period = $realtime - first_edge;
    end

    #(core_period * (real'(count) - 0.25));
    @(negedge pins.clk);
  endtask

  // Time index estimate
  function longint time_now();
    return time_of_gen0 + rf.gen_next() - longint'(path_latency);
  endfunction

  // Wait for a restore
  task wait_restore(int unsigned round);
    int unsigned seen = pins.restores;
    for (int unsigned cycle = 0; cycle < 2 * 36_828; cycle++) begin
      @(negedge pins.clk);
      if (pins.restores == seen) continue;
      if (pins.restore_round == round) return;
      seen = pins.restores;
    end
    tb_log::note($sformatf("no restore of round %0d in two blocks", round));
  endtask

  // Wait for a dump burst
  // Three dumps within 100 cycles, for at most 12 blocks. The engine takes at most one of them,
  // because an update takes at least 140 cycles.
  task wait_dump_burst();
    for (int unsigned cycle = 0; cycle < 12 * 36_828; cycle++) begin
      @(negedge pins.clk);
      if (pins.dumps >= 3 && pins.cycle - pins.dump_cycle[(pins.dumps-1)%4] <= 2 &&
          pins.cycle - pins.dump_cycle[(pins.dumps-3)%4] < 100) begin
        return;
      end
    end
    tb_log::note("no dump burst in 12 blocks");
  endtask

  // Wait for a coast
  task wait_coasting();
    for (int unsigned cycle = 0; cycle < 100 * 36_828; cycle++) begin
      @(negedge pins.clk);
      if (pins.coasting) return;
    end
    tb_log::note("no coasted round in 100 blocks");
  endtask

  // Wait for a time index
  task wait_time(longint time_index);
    while (time_now() < time_index) cycles(90);
  endtask

  // Generator index
  function longint gen_of_sample(longint unsigned sample_number);
    return rf.gen_at_edge(release_edge + sample_sync_edges + sample_number);
  endfunction

  // Pair time index 0
  task align_time();
    logic [31:0] sample_number;
    longint gen_first;
    cycles(400);
    rd(R_SP_RESTART_SAMPLE, sample_number);
    tb_log::check(sample_number >= 1 && sample_number <= 64, $sformatf(
                  "SP_RESTART_SAMPLE %0d after a reset", sample_number));
    gen_first = gen_of_sample(longint'(sample_number));
    time_of_gen0 = -gen_first;
    breaks.delete();
    tb_log::check(bbp_model_time_map(model, 0, gen_first) >= 0, "model refused the time map");
    tb_log::note($sformatf(
                 "time index 0 is sample %0d, generator sample %0d", sample_number, gen_first));
  endtask

  // Reset the sample domain
  task sample_break(int unsigned phase, int unsigned hold_edges);
    @(posedge pins.clk_sample);
    repeat (phase) @(posedge pins.clk);
    #1ps;
    break_pending = 1'b1;
    pins.rst_sample_n = 1'b0;
    break_estimate = time_now() + longint'(path_latency);
    repeat (hold_edges) @(posedge pins.clk_sample);
    @(negedge pins.clk_sample);
    pins.rst_sample_n = 1'b1;
    release_edge = pins.sample_edge;
  endtask

  // Read the resume point
  task resync_after_break();
    longint estimate = break_estimate;
    longint time_first;
    longint gen_first;
    logic [31:0] sample_number;
    logic [31:0] index_low;

    cycles(400);
    rd(R_SP_RESTART_SAMPLE, sample_number);
    rd(R_SP_RESTART_INDEX, index_low);
    time_first = (estimate & ~64'hFFFF_FFFF) | longint'(index_low);
    if (time_first < estimate - longint'(64'h8000_0000)) time_first += longint'(64'h1_0000_0000);
    if (time_first > estimate + longint'(64'h8000_0000)) time_first -= longint'(64'h1_0000_0000);
    tb_log::check(time_first >= estimate - 16 && time_first <= estimate + 16, $sformatf(
                  "SP_RESTART_INDEX %0d after a break, expected near %0d", time_first, estimate));
    tb_log::check(sample_number == 1, $sformatf(
                  "SP_RESTART_SAMPLE %0d after a sample-domain reset, expected 1", sample_number));
    gen_first = gen_of_sample(longint'(sample_number));
    time_of_gen0 = time_first - gen_first;
    breaks.push_back(time_first);
    tb_log::check(bbp_model_time_map(model, time_first, gen_first) >= 0,
                  "model refused the time map after a break");
    break_pending = 1'b0;
    tb_log::note($sformatf(
                 "break: time index %0d is sample %0d, generator sample %0d",
                 time_first,
                 sample_number,
                 gen_first
                 ));
  endtask

  // Clear the model
  task model_core_reset();
    logic [31:0] sample_number;
    longint gen_first;
    cycles(400);
    rd(R_SP_RESTART_SAMPLE, sample_number);
    gen_first = gen_of_sample(longint'(sample_number));
    time_of_gen0 = -gen_first;
    breaks.delete();
    tb_log::check(bbp_model_core_reset(model, gen_first) >= 0, "model refused the core reset");
    stop_events_read = pins.stop_events;
    foreach (stop_queue[channel]) stop_queue[channel].delete();
    foreach (updates_fed[channel]) updates_fed[channel] = pins.updates[channel];
    tb_log::note($sformatf(
                 "after the core reset, time index 0 is sample %0d, generator sample %0d",
                 sample_number,
                 gen_first
                 ));
  endtask

  // Reset both domains
  // The pins fall from high so that flops with an asynchronous reset see an edge even when their
  // random initial value already matched.
  task reset_all(int unsigned core_cycles = 20);
    pins.rst_n = 1'b1;
    pins.rst_sample_n = 1'b1;
    #1ps;
    pins.rst_n = 1'b0;
    pins.rst_sample_n = 1'b0;
    pins.time_mark_in = 1'b0;
    mem.reset_hold = 1'b1;
    axil.idle_pins();
    cycles(core_cycles);
    pins.rst_n = 1'b1;
    mem.reset_hold = 1'b0;
    cycles(60);
    @(negedge pins.clk_sample);
    pins.rst_sample_n = 1'b1;
    release_edge = pins.sample_edge;
  endtask

  // Assert the core reset
  task core_reset_assert();
    dma_polling = 1'b0;
    core_resets++;
    @(negedge pins.clk);
    #($urandom_range(2000) * 1ps);
    pins.rst_n = 1'b0;
    mem.reset_hold = 1'b1;
  endtask

  // Release the core reset
  task core_reset_release(int unsigned hold_cycles);
    axil.idle_pins();
    axil.release_locks();
    cycles(hold_cycles);
    pins.rst_n = 1'b1;
    mem.reset_hold = 1'b0;
  endtask

  // Read a register
  task automatic rd(input logic [19:0] addr, output logic [31:0] data);
    axil.read_expect(addr, data);
  endtask

  task automatic wr(input logic [19:0] addr, input logic [31:0] data);
    axil.write_expect(addr, data);
  endtask

  // Start the DMA
  task dma_start(logic [39:0] base, longint unsigned size, logic [3:0] awcache = 4'h3);
    dma_size = size;
    mem.window_base = base;
    mem.window_bytes = size;
    mem.clear(base, size);
    board.set_buffer(base, size);
    wr(R_DMA_CTRL, 32'h0);
    wr(R_DMA_BASE_LO, base[31:0]);
    wr(R_DMA_BASE_HI, {24'd0, base[39:32]});
    wr(R_DMA_SIZE, 32'(size));
    wr(R_DMA_RD_INDEX, 32'd0);
    wr(R_DMA_CTRL, {24'd0, awcache, 4'd1});
  endtask

  // Monitored stops and updates
  // A case holds the updates back while rounds coast, because the model runs a channel to its next
  // boundary when it takes an update and could pass a coast it has not been told of.
  bit hold_updates;
  int unsigned stop_events_read;
  longint stop_queue[MAX_CHANNELS][$];
  int unsigned updates_fed[MAX_CHANNELS];

  // Tell whether a restore began
  function bit restore_passed(longint block, int unsigned round);
    if (pins.restores == 0) return 1'b0;
    if (longint'(pins.restore_block) != block) return longint'(pins.restore_block) > block;
    return pins.restore_round >= round;
  endfunction

  // Pass updates to the model
  function void feed_updates();
    string errors;
    for (int unsigned channel = 0; channel < num_channels; channel++) begin
      int unsigned count = pins.updates[channel];
      if (count - updates_fed[channel] > pins.UPDATE_KEEP) begin
        tb_log::fail($sformatf(
                     "channel %0d: %0d updates outran the monitor's %0d entries",
                     channel,
                     count - updates_fed[channel],
                     pins.UPDATE_KEEP
                     ));
        updates_fed[channel] = count - pins.UPDATE_KEEP;
      end
      while (updates_fed[channel] != count) begin
        int unsigned entry = updates_fed[channel] % pins.UPDATE_KEEP;
        longint boundary = longint'(pins.update_time[channel][entry]);
        updates_fed[channel]++;
        tb_log::check(bbp_model_command(model, int'(channel), time_now(), "updated", boundary, 0
                      ) >= 0, $sformatf(
                      "model refused the update of channel %0d at %0d", channel, boundary));
      end
    end
    errors = bbp_model_error(model);
    tb_log::check(errors == "", $sformatf("model after the update reports: %s", errors));
  endfunction

  // Check every update reported
  function void check_updates_reported();
    feed_updates();
    for (int unsigned channel = 0; channel < num_channels; channel++) begin
      longint missing = bbp_model_status(model, int'(channel), "unreported");
      tb_log::check(
          missing == 0, $sformatf(
          "channel %0d: %0d updates of the model never reported by the design", channel, missing));
    end
  endfunction

  // Pass stops to the model
  // A stop served at once to a started channel whose start restore went by without a start has
  // cancelled that start.
  function void feed_stops();
    tb_log::check(pins.stop_events - stop_events_read <= 256, $sformatf(
                  "%0d stops outran the monitor's 256 entries", pins.stop_events - stop_events_read
                  ));
    while (stop_events_read != pins.stop_events) begin
      int unsigned entry = stop_events_read % 256;
      stop_queue[pins.stop_channel[entry]].push_back(longint'(pins.stop_block[entry]));
      stop_events_read++;
    end
    for (int unsigned channel = 0; channel < num_channels; channel++) begin
      longint open;
      while (stop_queue[channel].size() > 0) begin
        longint block = stop_queue[channel].pop_front();
        tb_log::note($sformatf("channel %0d stopped at block %0d", channel, block));
        tb_log::check(bbp_model_command(model, int'(channel), time_now(), "stopped", block, 0) >= 0,
                      $sformatf("model refused the stop of channel %0d at block %0d", channel, block
                      ));
      end
      open = bbp_model_status(model, int'(channel), "stop_open");
      if (open < 0) continue;
      if (pins.starts[channel] > 0 && longint'(pins.start_block[channel]) == open) continue;
      if (!restore_passed(open, channel % CH_PER_SLICE)) continue;
      tb_log::note($sformatf("channel %0d: start at block %0d cancelled", channel, open));
      tb_log::check(bbp_model_command(model, int'(channel), time_now(), "stopped", open, 0) >= 0,
                    $sformatf("model refused the cancelled start of channel %0d", channel));
    end
  endfunction

  // Catch the model up
  // The updates go first, because an update can serve the stop that a restore then delivers.
  function void feed_monitors();
    if (!hold_updates) feed_updates();
    if (pins.restores > 0) void'(bbp_model_restore(model, longint'(pins.restore_block)));
    feed_stops();
  endfunction

  // Check and free the records
  task dma_service();
    logic [31:0] write_index;
    int unsigned resets_before = core_resets;
    if (break_pending) return;
    rd(R_DMA_WR_INDEX, write_index);
    if (core_resets != resets_before || break_pending) return;
    if ($isunknown(write_index) || write_index >= dma_size || write_index[3:0] != 0) begin
      tb_log::fail($sformatf("DMA_WR_INDEX 0x%08h outside the buffer", write_index));
      return;
    end
    feed_monitors();
    board.release_deferred();
    if (write_index == board.read_index) return;
    void'(board.consume(longint'(write_index)));
    wr(R_DMA_RD_INDEX, 32'(board.read_index));
  endtask

  task dma_poll();
    forever begin
      cycles(poll_interval);
      if (dma_polling && pins.rst_n === 1'b1) dma_service();
    end
  endtask

  task start_processes();
    fork
      watchdog();
      reset_port_check();
      mem.run();
      rf.run();
      monitor.run();
      dma_poll();
      coverage.run();
    join_none
  endtask
endclass
