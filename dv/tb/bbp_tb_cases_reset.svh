// Reset scenarios

// Dispatch the reset cases
task reset_cases(output bit handled);
  handled = 1'b1;
  case (env.scenario)
    "reset_sample": reset_in_traffic(1'b0, 1'b1);
    "reset_core": reset_in_traffic(1'b1, 1'b0);
    "reset_both": reset_in_traffic(1'b1, 1'b1);
    default: handled = 1'b0;
  endcase
endtask

// Core edges in reset
int unsigned reset_edges;

// Sample edges in reset
longint unsigned core_release_edges;
bit core_release_tie;

// Count sample edges
// A sample edge in the same instant as the second core edge may be seen by either side first.
task automatic watch_core_release(longint unsigned rise_edge);
  realtime release_time;
  @(posedge env.pins.clk);
  @(posedge env.pins.clk);
  release_time = $realtime;
  #(0.001);
  core_release_edges = env.pins.sample_edge - rise_edge;
  core_release_tie   = env.pins.sample_edge_time == release_time;
endtask

// Reset in full traffic
// The first cycle after the reset offers a register read and write, a sample and any owed DMA
// response.
task reset_in_traffic(bit core, bit sample);
  int unsigned count = 4;
  int unsigned band_mask = (1 << env.num_bands) - 1;
  string name = core && sample ? "both resets" : core ? "the core reset" :
        "the sample-domain reset";
  logic [1:0] resp;
  logic [31:0] data;

  bring_up(band_mask);
  env.wr(R_IRQ_ENABLE, 32'(1 << IRQ_SAMPLE_DISC));
  start_short_codes(count);
  run_for_ms(2);

  // Start a capture
  tb_log::note($sformatf("loading every port before %s", name));
  env.wr(R_ACQ_CONTROL, 32'd1);
  env.rd(R_ACQ_STATUS, data);
  tb_log::check(data[ACQ_CAPTURING], "acquisition not capturing before the reset");

  // Hold the DMA responses, then write a switch
  // Hold first, because a switch written before a burst waits can be served before the reset.
  hold_responses();
  wait_mid_integration(0);
  fw.profile_switch(0, fw.channels[0].loop_profile, resp);
  tb_log::check(resp == AXI_RESP_OKAY, $sformatf("profile switch answered %0d", resp));
  env.rd(fw.page(0) + R_CMD_STATUS, data);
  tb_log::check(data[0], $sformatf("profile switch no longer pending (CMD_STATUS 0x%08h)", data));

  fork
    watch_core_edges();
  join_none
  if (core) core_in_traffic(sample, count, band_mask, name);
  else sample_in_traffic(count, name);
endtask

// Start the channels
task start_short_codes(int unsigned count);
  longint start_block;
  for (int unsigned channel = 0; channel < count; channel++) begin
    int unsigned band = channel % env.num_bands;
    add_channel(channel, band, band == 0 ? SIG_BPSK1 : SIG_BPSK10, channel, 45.0, random_doppler(),
                real'($urandom_range(1000)) + 0.61);
  end
  fw.measure(meas_period_ms, meas_offset_blocks, meas_offset_sample);
  start_block = env.time_now() / 4092 + 4;
  tb_log::note($sformatf("starting %0d channels at block %0d", count, start_block));
  for (int unsigned channel = 0; channel < count; channel++) start_near(channel, start_block);
endtask

// Wait for an owed response
task hold_responses();
  int unsigned waited = 0;
  env.mem.b_hold = 1'b1;
  while (env.mem.b_queue.size() == 0 && waited < 200_000) begin
    env.cycles(100);
    waited += 100;
  end
  tb_log::check(env.mem.b_queue.size() > 0, "no DMA write waited for its response");
  tb_log::note($sformatf("%0d DMA bursts wait for their responses", env.mem.b_queue.size()));
endtask

// Check ports before every reset edge
// No transfer may complete, and from the second edge on every register port ready and valid is low.
// The rising edge comes 1,357.66 ps after the falling one, so a sample at 1,357.5 ps sees what the
// edge sees.
task watch_core_edges();
  bit reset_before = 1'b0;
  forever begin
    @(negedge env.pins.clk);
    #1357.5ps;
    if (env.pins.rst_n !== 1'b0) begin
      reset_before = 1'b0;
      continue;
    end
    reset_edges++;
    tb_log::check(
        !(env.axil.vif.awvalid === 1'b1 && env.axil.vif.awready === 1'b1) &&
              !(env.axil.vif.wvalid === 1'b1 && env.axil.vif.wready === 1'b1) &&
              !(env.axil.vif.arvalid === 1'b1 && env.axil.vif.arready === 1'b1) &&
              !(env.axil.vif.bvalid === 1'b1 && env.axil.vif.bready === 1'b1) &&
              !(env.axil.vif.rvalid === 1'b1 && env.axil.vif.rready === 1'b1),
        $sformatf("AXI-Lite transfer at cycle %0d with the core in reset", env.pins.cycle));
    tb_log::check(!(env.mem.vif.bvalid === 1'b1 && env.mem.vif.bready === 1'b1), $sformatf(
                  "DMA write response taken at cycle %0d with the core in reset", env.pins.cycle));
    if (reset_before) begin
      tb_log::check(
          env.axil.vif.awready === 1'b0 && env.axil.vif.wready === 1'b0 &&
                env.axil.vif.arready === 1'b0 && env.axil.vif.bvalid === 1'b0 &&
                env.axil.vif.rvalid === 1'b0,
          $sformatf("AXI-Lite ready or valid not low at cycle %0d in core reset", env.pins.cycle));
    end
    reset_before = 1'b1;
  end
endtask

// Write and read SCRATCH together
// The write must go first, because the last access to start was a read or the core was reset.
task automatic first_cycle_pair(logic [31:0] value, string after, int unsigned accept_wait);
  logic [31:0] data;
  logic [1:0] write_resp;
  logic [1:0] read_resp;
  bit write_ok;
  bit read_ok;

  env.axil.offer_pair_now = 1'b1;
  fork
    env.axil.write(R_SCRATCH, value, write_resp, write_ok, 4'hF, 1'b0);
    env.axil.read(R_SCRATCH, data, read_resp, read_ok);
    begin
      #1ps;
      env.axil.offer_pair_now = 1'b0;
    end
  join
  tb_log::check(write_ok && write_resp === AXI_RESP_OKAY, $sformatf(
                "write in the first cycle after %s: ok %0b resp %0d", after, write_ok, write_resp));
  tb_log::check(read_ok && read_resp === AXI_RESP_OKAY && data === value, $sformatf(
                "read in the first cycle after %s: ok %0b resp %0d data 0x%08h, written 0x%08h",
                after,
                read_ok,
                read_resp,
                data,
                value
                ));
  tb_log::check(
      env.axil.write_accept_wait == accept_wait && env.axil.read_accept_wait == accept_wait,
      $sformatf(
      "write and read offered as %s ends accepted after %0d and %0d cycles, expected %0d",
      after,
      env.axil.write_accept_wait,
      env.axil.read_accept_wait,
      accept_wait
      ));
endtask

// Check the response is taken
task automatic check_response_taken(string after);
  #1ps;
  tb_log::check(env.mem.vif.bvalid === 1'b1 && env.mem.vif.bready === 1'b1, $sformatf(
                "DMA response in the first cycle after %s: BVALID %b, BREADY %b",
                after,
                env.mem.vif.bvalid,
                env.mem.vif.bready
                ));
endtask

task automatic expect_bits(logic [19:0] addr, logic [31:0] mask, logic [31:0] value, string what);
  logic [31:0] data;
  env.rd(addr, data);
  tb_log::check(
      (data & mask) === (value & mask), $sformatf(
      "%s (0x%05h) read 0x%08h, expected 0x%08h under mask 0x%08h", what, addr, data, value, mask));
endtask

// Sample-domain reset alone
task sample_in_traffic(int unsigned count, string name);
  logic [31:0] value = $urandom;

  // End with a read
  env.dma_polling = 1'b0;
  env.cycles(200);
  expect_value(R_ID, ID_VALUE, "ID before the reset");

  env.sample_break($urandom_range(CYCLES_PER_SAMPLE - 1), 3);
  env.mem.b_countdown = 0;
  env.mem.b_hold = 1'b0;
  @(negedge env.pins.clk);
  fork
    check_response_taken(name);
    first_cycle_pair(value, name, 0);
  join
  env.resync_after_break();
  env.dma_polling = 1'b1;

  // Break flags and counters
  tb_log::note("checking the outcome of the sample-domain reset");
  expect_bits(R_SP_STATUS, 32'h3, 32'h2, "SP_STATUS");
  expect_value(R_SP_DISCONTINUITIES, 32'd1, "SP_DISCONTINUITIES");
  expect_value(R_SP_OVERFLOWS, 32'd0, "SP_OVERFLOWS");
  expect_bits(R_IRQ_STATUS, 32'(1 << IRQ_SAMPLE_DISC), 32'(1 << IRQ_SAMPLE_DISC), "IRQ_STATUS");
  tb_log::check(env.pins.irq === 1'b1, "irq low with the discontinuity cause pending");
  expect_bits(R_MEAS_STATUS, 32'(1 << MEAS_DISC), 32'(1 << MEAS_DISC), "measurement STATUS");
  expect_bits(R_ACQ_STATUS, 32'h81, 32'h81, "acquisition STATUS");
  expect_value(R_TIME_HI, 32'd0, "TIME_HI");
  expect_bits(R_DMA_STATUS, 32'h3, 32'h0, "DMA_STATUS");

  // Clear and serve the command
  env.wr(R_SP_STATUS, 32'h3);
  env.wr(R_IRQ_STATUS, 32'(1 << IRQ_SAMPLE_DISC));
  env.wr(R_MEAS_STATUS, 32'(1 << MEAS_DISC));
  env.cycles(4);
  tb_log::check(env.pins.irq === 1'b0, "irq high after the discontinuity cause was cleared");
  expect_result(0, 1, "profile switch pending across the sample-domain reset");

  run_for_ms(2);
  finish_records(1'b0);
  check_breaks_flagged(count);
  check_invariants(0, count, count);
endtask

// Core reset in register traffic
task core_in_traffic(bit sample, int unsigned count, int unsigned band_mask, string name);
  logic [31:0] value = $urandom;
  logic [31:0] data;
  longint unsigned rise_edge;
  longint unsigned rise_cycle;
  longint capture_edge;
  longint first_edge;
  longint sample_first_edge = 0;

  // Offer owed responses
  // The DMA must take and ignore them after a core reset.
  env.mem.keep_response_in_reset = 1'b1;
  env.mem.keep_response_after_reset = !sample;
  fork
    begin
      fork
        forever env.axil.write_expect(R_SCRATCH, $urandom);
        forever env.rd(R_ID, data);
      join_none
      env.cycles(20 + $urandom_range(40));
      env.core_reset_assert();
      if (sample) env.pins.rst_sample_n = 1'b0;
      disable fork;
    end
  join

  // Release both pins together
  env.axil.idle_pins();
  env.axil.release_locks();
  env.cycles(12 + $urandom_range(8));
  rise_edge = env.pins.sample_edge;
  rise_cycle = env.pins.cycle;
  env.pins.rst_n = 1'b1;
  if (sample) begin
    env.pins.rst_sample_n = 1'b1;
    env.release_edge = env.pins.sample_edge;
  end
  fork
    watch_core_release(rise_edge);
  join_none
  env.mem.reset_hold = 1'b0;
  first_cycle_pair(value, name, 3);
  env.mem.keep_response_in_reset = 1'b0;
  env.mem.keep_response_after_reset = 1'b0;
  env.mem.b_hold = 1'b0;
  tb_log::note($sformatf("%0d core edges checked with the reset pin low", reset_edges));
  tb_log::check(reset_edges > 0, "no core edge seen in reset");

  // Check the first sample
  env.cycles(400);
  tb_log::check(env.mem.b_queue.size() == 0, $sformatf(
                "%0d responses owed from before %s still offered", env.mem.b_queue.size(), name));
  env.rd(R_SP_RESTART_SAMPLE, data);
  capture_edge = longint'(env.release_edge + env.sample_sync_edges + data) - longint'(rise_edge);
  tb_log::note($sformatf(
               "first sample after %s: sample %0d, captured at sample edge %0d after rst_n rose",
               name,
               data,
               capture_edge
               ));
  first_edge = longint'(core_release_edges) + 2;
  if (sample) begin
    sample_first_edge = longint'(env.release_edge + env.sample_sync_edges + 1) - longint'(rise_edge);
    if (sample_first_edge > first_edge) first_edge = sample_first_edge;
  end
  tb_log::check(
      capture_edge == first_edge ||
                  (core_release_tie && capture_edge == first_edge - 1 &&
                   capture_edge >= sample_first_edge),
      $sformatf(
      "first sample after %s captured at edge %0d after rst_n rose, %0d edges before the core reset ended%s",
      name,
      capture_edge,
      core_release_edges,
      core_release_tie ? ", one of them in the same instant" : ""
      ));
  if (sample) tb_log::check(data == 1, $sformatf("SP_RESTART_SAMPLE %0d after both resets", data));
  expect_value(R_SP_RESTART_INDEX, 32'd0, "SP_RESTART_INDEX");

  // Every register the reset returns
  tb_log::note($sformatf("checking the registers after %s", name));
  env.rd(R_TIME_LO, data);
  tb_log::check(data <= (env.pins.cycle - rise_cycle) / MIN_CYCLES_PER_SAMPLE, $sformatf(
                "TIME_LO %0d, %0d cycles after the reset", data, env.pins.cycle - rise_cycle));
  expect_value(R_TIME_HI, 32'd0, "TIME_HI");
  expect_value(R_SCRATCH, value, "SCRATCH");
  expect_value(R_DMA_CTRL, 32'h0000_0030, "DMA_CTRL");
  expect_value(R_DMA_STATUS, 32'd0, "DMA_STATUS");
  expect_value(R_DMA_BASE_LO, 32'd0, "DMA_BASE_LO");
  expect_value(R_DMA_SIZE, 32'd0, "DMA_SIZE");
  expect_value(R_DMA_RD_INDEX, 32'd0, "DMA_RD_INDEX");
  expect_value(R_DMA_WR_INDEX, 32'd0, "DMA_WR_INDEX");
  expect_value(R_FIFO_LEVEL, 32'd0, "FIFO_LEVEL");
  expect_value(R_RECORDS, 32'd0, "RECORDS");
  for (int unsigned t = 1; t <= 3; t++) begin
    expect_value(20'(R_DROP_FIFO + 4 * (t - 1)), 32'd0, $sformatf("DROP_FIFO[%0d]", t));
    expect_value(20'(R_DROP_BUFFER + 4 * (t - 1)), 32'd0, $sformatf("DROP_BUFFER[%0d]", t));
  end
  expect_value(R_IRQ_ENABLE, 32'd0, "IRQ_ENABLE");
  expect_value(R_IRQ_COAL_COUNT, 32'd1, "IRQ_COAL_COUNT");
  expect_value(R_SP_OVERFLOWS, 32'd0, "SP_OVERFLOWS");
  for (int unsigned band = 0; band < env.num_bands; band++) begin
    expect_value(20'(R_BAND_CTRL + 'h100 * band), 32'h0000_0A01, "BAND_CTRL");
    expect_value(20'(R_BAND_THRESH + 'h100 * band), 32'h0028_1808, "BAND_THRESH");
  end
  expect_value(R_LOOP_UPDATE_COUNT, 32'd0, "UPDATE_COUNT");
  expect_value(R_LOOP_STALE_COUNT, 32'd0, "STALE_COUNT");
  expect_value(R_LOOP_LATE_COUNT, 32'd0, "LATE_COUNT");
  for (int unsigned channel = 0; channel < count; channel++) begin
    expect_value(fw.page(channel) + R_CMD_STATUS, 32'd0, $sformatf(
                 "CMD_STATUS of channel %0d", channel));
  end
  expect_value(R_ACQ_STATUS, 32'd0, "acquisition STATUS");
  expect_value(R_ACQ_CONFIG, 32'h0000_0060, "acquisition CONFIG");
  expect_value(R_ACQ_CENTER, 32'd0, "acquisition CENTER");
  tb_log::check(env.pins.irq === 1'b0, "irq high after the reset");

  // Check the first sample unflagged
  expect_value(R_SP_DISCONTINUITIES, 32'd0, "SP_DISCONTINUITIES");
  expect_value(R_SP_STATUS, 32'd0, "SP_STATUS");
  expect_value(R_IRQ_STATUS, 32'd0, "IRQ_STATUS");
  expect_value(R_MEAS_STATUS, 32'd0, "measurement STATUS");

  env.model_core_reset();
  finish_core_restart(count, band_mask, 3);
endtask
