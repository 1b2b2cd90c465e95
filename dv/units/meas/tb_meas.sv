// Measurement unit testbench

// Waive lint for the models
// They keep state in blocking assignments inside clocked processes, start from declared initial
// values, mix 32- and 64-bit arithmetic and ignore unused interface lanes.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

module tb_meas;
  import bbp_pkg::*;

  parameter logic [63:0] SEED = 64'h9E37_79B9_7F4A_7C15;
  parameter int unsigned NUM_SLICES = 2;
  localparam int unsigned NUM_CHANNELS = NUM_SLICES * CH_PER_SLICE;
  localparam int unsigned NUM_PROD = 3;
  localparam int unsigned PROD_INDEX = 1;
  localparam longint unsigned WATCHDOG_CYCLES = 6_000_000;

  localparam logic [19:0] A_TIME_LO = 20'h0_2000;
  localparam logic [19:0] A_TIME_HI = 20'h0_2004;
  localparam logic [19:0] A_STATUS = 20'h0_2008;
  localparam logic [19:0] A_MEAS_CTRL = 20'h0_2010;
  localparam logic [19:0] A_MEAS_PERIOD = 20'h0_2014;
  localparam logic [19:0] A_MEAS_OFFSET = 20'h0_2018;
  localparam logic [19:0] A_LATCH_LO = 20'h0_201C;
  localparam logic [19:0] A_LATCH_HI = 20'h0_2020;
  localparam logic [19:0] A_SETS = 20'h0_2024;
  localparam logic [19:0] A_LATE_ARMS = 20'h0_2028;
  localparam logic [19:0] A_PPS_CTRL = 20'h0_2030;
  localparam logic [19:0] A_PPS_START_LO = 20'h0_2034;
  localparam logic [19:0] A_PPS_START_HI = 20'h0_2038;
  localparam logic [19:0] A_PPS_PERIOD = 20'h0_203C;
  localparam logic [19:0] A_PPS_WIDTH = 20'h0_2040;
  localparam logic [19:0] A_MARK_LO = 20'h0_2050;
  localparam logic [19:0] A_MARK_HI = 20'h0_2054;
  localparam logic [19:0] A_MARK_PHASE = 20'h0_2058;

  // Random numbers from a fixed seed
  logic [63:0] rng_state = SEED;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int unsigned rnd_range(int unsigned low, int unsigned high);
    return low + (rnd() % (high - low + 1));
  endfunction

  // Clock, reset and results
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("[%0d] FAIL: %s", cycle, message);
    end
  endfunction

  // Interfaces and the unit
  bbp_regbus_if rb ();
  bbp_fe_if #(.NUM_BANDS(1)) fe ();
  bbp_latch_if #(.NUM_SLICES(NUM_SLICES)) latch ();
  bbp_lockq_if lockq ();
  bbp_record_if #(.NUM_PROD(NUM_PROD)) rec ();

  logic pps_out;
  logic time_mark_in = 1'b0;
  logic irq_meas_set;
  logic irq_pps;
  logic irq_time_mark;

  bbp_meas #(
      .NUM_SLICES(NUM_SLICES),
      .PROD_INDEX(PROD_INDEX),
      .NUM_PROD  (NUM_PROD)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs         (rb),
      .fe_in        (fe),
      .latch        (latch),
      .query        (lockq),
      .records      (rec),
      .pps_out      (pps_out),
      .time_mark_in (time_mark_in),
      .irq_meas_set (irq_meas_set),
      .irq_pps      (irq_pps),
      .irq_time_mark(irq_time_mark)
  );

  assign rec.valid[0] = 1'b0;
  assign rec.data[0]  = '0;
  assign rec.last[0]  = 1'b0;
  assign rec.valid[2] = 1'b0;
  assign rec.data[2]  = '0;
  assign rec.last[2]  = 1'b0;

  // Strobes and time base model
  int unsigned strobe_spacing = 2;
  int unsigned strobe_countdown = 0;
  logic fe_valid = 1'b0;
  logic fe_disc = 1'b0;
  longint unsigned samples = 0;
  longint unsigned sample_cycle[longint unsigned];
  longint unsigned last_strobe_cycle = 0;

  assign fe.valid = fe_valid;
  assign fe.discontinuity = fe_disc;
  assign fe.sample = '0;

  wire unused_sample = ^fe.sample;

  always @(posedge clk) begin
    if (fe_valid) begin
      sample_cycle[samples] = cycle;
      last_strobe_cycle = cycle;
    end
    if (!rst_n) begin
      samples <= 0;
    end else begin
      samples <= samples + 64'(fe_valid);
    end
    if (!rst_n || strobe_countdown == 0) begin
      fe_valid <= rst_n;
      strobe_countdown = strobe_spacing - 1;
    end else begin
      fe_valid <= 1'b0;
      strobe_countdown--;
    end
  end

  function automatic longint unsigned block_of(longint unsigned index);
    return index / BLOCK_SAMPLES;
  endfunction

  // Register bus tasks
  longint unsigned last_req_cycle;

  task automatic bus_access(input bit we, input logic [19:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int unsigned waited;
    rb.req   <= 1'b1;
    rb.we    <= we;
    rb.addr  <= addr;
    rb.wdata <= wdata;
    rb.wstrb <= 4'hF;
    @(posedge clk);
    last_req_cycle = cycle;
    rb.req <= 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!rb.ack && waited < REGBUS_TIMEOUT);
    check(rb.ack && waited == 1, $sformatf("0x%05h acknowledged after %0d cycles", addr, waited));
    rdata = rb.rdata;
    err   = rb.err;
  endtask

  task automatic reg_write(input logic [19:0] addr, input logic [31:0] data,
                           input bit expect_err = 0);
    logic [31:0] rdata;
    bit err;
    bus_access(1'b1, addr, data, rdata, err);
    check(err == expect_err, $sformatf("write 0x%05h: err %0b, expected %0b", addr, err, expect_err
          ));
  endtask

  task automatic reg_read(input logic [19:0] addr, output logic [31:0] data,
                          input bit expect_err = 0);
    bit err;
    bus_access(1'b0, addr, 32'h0, data, err);
    check(err == expect_err, $sformatf("read 0x%05h: err %0b, expected %0b", addr, err, expect_err
          ));
  endtask

  task automatic reg_expect(input logic [19:0] addr, input logic [31:0] expected, string what);
    logic [31:0] data;
    reg_read(addr, data);
    check(data === expected, $sformatf("%s = 0x%08h, expected 0x%08h", what, data, expected));
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_sample(longint unsigned index);
    while (samples < index) @(posedge clk);
  endtask

  // Behavioural slices
  snapshot_t snap_table[NUM_CHANNELS];
  bit snap_sent[NUM_CHANNELS];
  int unsigned snaps_taken = 0;
  int unsigned replay_lag_samples = 700;
  int unsigned round_spacing = 30;
  longint unsigned served_latch = '1;
  bit slices_enabled = 1'b1;
  snapshot_t slice_queue[NUM_SLICES][$];
  logic [NUM_SLICES-1:0] slice_valid = '0;
  snapshot_t [NUM_SLICES-1:0] slice_snap;
  int unsigned active_pct = 75;

  assign latch.valid = slice_valid;
  assign latch.snap  = slice_snap;

  function automatic snapshot_t make_snapshot(int unsigned channel);
    snapshot_t snap;
    logic [255:0] bits;
    bits = {rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd()};
    snap = bits[$bits(snapshot_t)-1:0];
    snap.channel = CHAN_W'(channel);
    snap.active = rnd_range(0, 99) < active_pct;
    snap.overrun = rnd_range(0, 19) == 0;
    snap.discontinuity = rnd_range(0, 9) == 0;
    return snap;
  endfunction

  // Emit the snapshots
  int unsigned reset_count = 0;

  always @(negedge rst_n) reset_count++;

  initial begin
    longint unsigned latch_time;
    int unsigned epoch;
    forever begin
      @(posedge clk);
      if (rst_n && slices_enabled && latch.armed && latch.time_index != served_latch &&
          samples >= (block_of(
              latch.time_index
          ) + 1) * BLOCK_SAMPLES + replay_lag_samples) begin
        latch_time = latch.time_index;
        served_latch = latch_time;
        epoch = reset_count;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          snap_table[c] = make_snapshot(c);
          snap_sent[c]  = 1'b0;
        end
        for (int r = 0; r < CH_PER_SLICE && epoch == reset_count; r++) begin
          for (int s = 0; s < NUM_SLICES; s++) begin
            check(latch.armed && latch.time_index == latch_time,
                  "latch changed before the slices were done");
            slice_queue[s].push_back(snap_table[s*CH_PER_SLICE+r]);
          end
          repeat (round_spacing) @(posedge clk);
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (!rst_n) begin
        slice_queue[s].delete();
        slice_valid[s] <= 1'b0;
      end else begin
        if (slice_valid[s] && latch.ready[s]) begin
          void'(slice_queue[s].pop_front());
          snaps_taken++;
          check(latch.armed, "snapshot taken while not armed");
        end
        slice_valid[s] <= slice_queue[s].size() != 0;
        if (slice_queue[s].size() != 0) slice_snap[s] <= slice_queue[s][0];
      end
    end
    if ($countones(latch.ready & slice_valid) > 1) check(1'b0, "two snapshots taken in a cycle");
  end

  // Behavioural lock engine
  int done_lag_blocks = 1;
  longint unsigned done_hold = '1;
  int unsigned queries_seen = 0;
  int unsigned query_channels[$];
  logic ack_pending = 1'b0;

  function automatic lock_state_t lock_result(int unsigned channel, longint unsigned time_index);
    lock_state_t state;
    logic [63:0] mix;
    mix = (64'(channel) * 64'h9E37_79B9_7F4A_7C15) ^ (time_index * 64'hBF58_476D_1CE4_E5B9);
    mix = mix ^ (mix >> 29);
    state.cn0 = mix[15:0];
    state.pli = mix[31:16];
    state.phase_lock = mix[32];
    state.code_lock = mix[33];
    state.bit_sync = mix[34];
    state.slip = mix[35];
    state.bit_offset = mix[40:36];
    state.sym_lock = mix[41];
    state.sym_offset = mix[56:52];
    state.boundary_time = time_index - 64'(mix[47:40]);
    return state;
  endfunction

  always @(posedge clk) begin
    longint unsigned complete;
    if (!rst_n) begin
      lockq.done_valid <= 1'b0;
      lockq.done_block <= '0;
    end else begin
      complete = samples / BLOCK_SAMPLES;
      if (done_hold != '1) begin
        lockq.done_valid <= 1'b1;
        lockq.done_block <= 32'(done_hold);
      end else if (complete >= longint'(done_lag_blocks) + 1) begin
        lockq.done_valid <= 1'b1;
        lockq.done_block <= 32'(complete - longint'(done_lag_blocks) - 1);
      end else begin
        lockq.done_valid <= 1'b0;
      end
    end
  end

  initial begin
    lockq.ack   = 1'b0;
    lockq.state = '0;
    forever begin
      @(posedge clk);
      lockq.ack <= 1'b0;
      if (rst_n && lockq.req && !lockq.ack) begin
        query_channels.push_back(lockq.channel);
        check(lockq.time_index == latch.time_index, "query time differs from the latch time");
        // Answer at the fixed latency
        repeat (LOCK_QUERY_LATENCY - 1) begin
          @(posedge clk);
          check(lockq.req, "query dropped before its acknowledge");
        end
        lockq.ack   <= 1'b1;
        lockq.state <= lock_result(lockq.channel, lockq.time_index);
      end
    end
  end

  // Record sink
  logic [127:0] record_beats[$];
  logic [127:0] records_seen[$][$];
  longint unsigned first_record_cycle = 0;
  bit sink_in_record = 1'b0;
  int unsigned sink_busy_pct = 30;
  logic sink_ready = 1'b0;

  assign rec.ready = {1'b0, sink_ready, 1'b0};

  always @(posedge clk) begin
    if (!rst_n) begin
      sink_in_record = 1'b0;
      record_beats.delete();
      sink_ready <= 1'b0;
    end else begin
      if (rec.valid[PROD_INDEX] && sink_ready) begin
        if (!sink_in_record) first_record_cycle = cycle;
        record_beats.push_back(rec.data[PROD_INDEX]);
        sink_in_record = !rec.last[PROD_INDEX];
        if (rec.last[PROD_INDEX]) begin
          records_seen.push_back(record_beats);
          record_beats.delete();
        end
      end else if (sink_in_record) begin
        check(rec.valid[PROD_INDEX], "record valid dropped inside a record");
      end
      sink_ready <= sink_in_record ? 1'b1 : (rnd_range(0, 99) >= sink_busy_pct);
    end
  end

  // Count set and PPS interrupts
  int unsigned set_irqs = 0;
  longint unsigned last_set_block = 0;
  logic pps_prev = 1'b0;

  always @(posedge clk) begin
    if (rst_n && irq_meas_set) begin
      set_irqs++;
      last_set_block = (samples + 64'(fe_valid)) / BLOCK_SAMPLES;
    end
    pps_prev <= pps_out;
    if (rst_n && irq_pps != (pps_out && !pps_prev)) check(1'b0, "irq_pps off the first high cycle");
  end

  // Expected records
  function automatic logic [127:0] expected_header(longint unsigned latch_time, int unsigned count,
                                                   int unsigned set_number, bit disc, bit late,
                                                   bit overrun);
    logic [127:0] beat;
    beat = '0;
    beat[7:0] = REC_MEAS_HEADER;
    beat[15:8] = 8'd1;
    beat[24] = disc;
    beat[25] = late;
    beat[26] = overrun;
    beat[39:32] = 8'(count);
    beat[63:40] = 24'(set_number);
    beat[127:64] = latch_time;
    return beat;
  endfunction

  function automatic void expected_channel(snapshot_t snap, lock_state_t state,
                                           longint unsigned latch_time,
                                           output logic [127:0] beats[3]);
    beats[0] = '0;
    beats[1] = '0;
    beats[2] = '0;
    beats[0][7:0] = REC_MEAS_CHANNEL;
    beats[0][15:8] = 8'd3;
    beats[0][23:16] = 8'(snap.channel);
    beats[0][24] = snap.overrun;
    beats[0][25] = snap.discontinuity;
    beats[0][26] = state.phase_lock;
    beats[0][27] = state.code_lock;
    beats[0][28] = state.bit_sync;
    beats[0][29] = state.slip;
    beats[0][30] = state.sym_lock;
    beats[0][47:32] = state.cn0;
    beats[0][51:48] = snap.gen;
    beats[0][56:52] = state.bit_offset;
    beats[0][61:57] = state.sym_offset;
    beats[0][127:64] = latch_time;
    beats[1][47:0] = snap.carr_frac;
    beats[1][79:48] = snap.carr_cycles;
    beats[1][127:80] = snap.carr_fcw;
    beats[2][47:0] = snap.code_frac;
    beats[2][61:48] = snap.code_chip;
    beats[2][74:64] = snap.ovl_index;
    beats[2][95:80] = state.pli;
    beats[2][127:96] = snap.epoch;
  endfunction

  // Latch grid
  int unsigned grid_period_ms = 1;
  int unsigned grid_offset_blocks = 3;
  int unsigned grid_offset_sample = 1234;

  function automatic longint unsigned grid_block(longint unsigned current);
    longint unsigned period_blocks;
    longint unsigned block;
    period_blocks = 10 * grid_period_ms;
    block = grid_offset_blocks;
    while (block < current + 2) block += period_blocks;
    return block;
  endfunction

  // Wait for and compare a set
  int unsigned set_sequence = 0;

  task automatic expect_set(longint unsigned latch_block, bit disc, bit late, string what);
    longint unsigned latch_time;
    int unsigned count;
    bit overrun;
    int unsigned tries;
    logic [127:0] beats[3];
    int unsigned record_index;
    int unsigned irqs_before;
    latch_time = BLOCK_SAMPLES * latch_block + grid_offset_sample;

    tries = 0;
    while (!(latch.armed && latch.time_index == latch_time) && tries < 400000) begin
      @(posedge clk);
      tries++;
    end
    check(latch.armed && latch.time_index == latch_time, $sformatf(
          "%s: latch 0x%0h not armed (armed %0b at 0x%0h)",
          what,
          latch_time,
          latch.armed,
          latch.time_index
          ));
    reg_expect(A_LATCH_LO, 32'(latch_time), {what, ": LATCH_LO"});
    reg_expect(A_LATCH_HI, 32'(latch_time >> 32), {what, ": LATCH_HI"});
    irqs_before = set_irqs;
    records_seen.delete();
    query_channels.delete();

    // Wait for the last snapshot
    tries = 0;
    while (latch.armed && tries < 400000) begin
      @(posedge clk);
      tries++;
    end
    tries = 0;
    while (set_irqs == irqs_before && tries < 400000) begin
      @(posedge clk);
      tries++;
    end
    wait_cycles(2);
    check(set_irqs == irqs_before + 1, $sformatf(
          "%s: %0d set interrupts", what, set_irqs - irqs_before));

    count   = 0;
    overrun = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (snap_table[c].active) begin
        count++;
        overrun |= snap_table[c].overrun;
      end
    end
    check(records_seen.size() == count + 1, $sformatf(
          "%s: %0d records, expected %0d", what, records_seen.size(), count + 1));
    if (records_seen.size() != 0) begin
      check(records_seen[0].size() == 1 && records_seen[0][0] == expected_header(
            latch_time, count, set_sequence, disc, late, overrun), $sformatf(
            "%s: header 0x%032h", what, records_seen[0][0]));
    end
    record_index = 1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (snap_table[c].active) begin
        expected_channel(snap_table[c], lock_result(c, latch_time), latch_time, beats);
        if (record_index < records_seen.size()) begin
          check(
              records_seen[record_index].size() == 3 &&
                records_seen[record_index][0] == beats[0] &&
                records_seen[record_index][1] == beats[1] &&
                records_seen[record_index][2] == beats[2],
              $sformatf("%s: channel %0d record differs", what, c));
        end
        if (record_index - 1 < query_channels.size()) begin
          check(query_channels[record_index-1] == c, $sformatf(
                "%s: query %0d for channel %0d, expected %0d",
                what,
                record_index - 1,
                query_channels[record_index-1],
                c
                ));
        end
        record_index++;
      end
    end
    check(query_channels.size() == count, $sformatf(
          "%s: %0d queries, expected %0d", what, query_channels.size(), count));
    set_sequence++;
  endtask

  // Tests
  task automatic test_registers();
    logic [31:0] data;
    longint unsigned expected_time;
    $display("[%0d] registers and time base", cycle);
    reg_expect(A_STATUS, 32'h0, "STATUS reset");
    reg_expect(A_MEAS_CTRL, 32'h0, "MEAS_CTRL reset");
    reg_expect(A_MEAS_PERIOD, 32'd1, "MEAS_PERIOD reset");
    reg_expect(A_MEAS_OFFSET, 32'h0, "MEAS_OFFSET reset");
    reg_expect(A_PPS_PERIOD, 32'd40_920_000, "PPS_PERIOD reset");
    reg_expect(A_PPS_WIDTH, 32'd4_092_000, "PPS_WIDTH reset");
    reg_expect(A_SETS, 32'd0, "SETS reset");
    for (int i = 0; i < 4; i++) begin
      wait_cycles(rnd_range(1, 40));
      reg_read(A_TIME_LO, data);
      expected_time = 0;
      foreach (sample_cycle[n]) if (sample_cycle[n] < last_req_cycle) expected_time++;
      check(data == 32'(expected_time), $sformatf("TIME_LO %0d, expected %0d", data, expected_time
            ));
      reg_expect(A_TIME_HI, 32'h0, "TIME_HI");
    end
    reg_write(A_TIME_LO, 32'h1, 1'b1);
    reg_write(A_SETS, 32'h1, 1'b1);
    reg_write(A_MARK_LO, 32'h1, 1'b1);
    reg_read(20'h0_200C, data, 1'b1);
    reg_read(20'h0_2044, data, 1'b1);
    reg_read(20'h0_2FFC, data, 1'b1);
    reg_read(20'h0_3010, data, 1'b1);
    reg_write(A_MEAS_OFFSET, 32'h0000_0FFC, 1'b1);
    reg_write(A_MEAS_OFFSET, 32'h0005_0FFB);
    reg_expect(A_MEAS_OFFSET, 32'h0005_0FFB, "MEAS_OFFSET");
    reg_write(A_PPS_CTRL, 32'h0000_0900, 1'b1);
    reg_write(A_PPS_CTRL, 32'h0000_0800);
    reg_expect(A_PPS_CTRL, 32'h0000_0800, "PPS_CTRL");
    reg_write(A_PPS_CTRL, 32'h0);
  endtask

  // Grid before the current block
  task automatic enable_latches(int unsigned period_ms, int offset_blocks,
                                int unsigned offset_sample, output longint unsigned first_block);
    longint unsigned enable_block;

    // Enable mid-block
    // The current block is then unambiguous.
    while (samples % BLOCK_SAMPLES < 200 || samples % BLOCK_SAMPLES > 3800) @(posedge clk);
    enable_block = samples / BLOCK_SAMPLES;
    grid_period_ms = period_ms;
    grid_offset_blocks = (offset_blocks < 0) ? int'(enable_block) - offset_blocks : offset_blocks;
    grid_offset_sample = offset_sample;
    reg_write(A_MEAS_PERIOD, 32'(period_ms));
    reg_write(A_MEAS_OFFSET, {16'(grid_offset_blocks), 4'd0, 12'(offset_sample)});
    reg_write(A_MEAS_CTRL, 32'h1);
    check(samples / BLOCK_SAMPLES == enable_block, "enable crossed a block boundary");
    first_block = grid_block(enable_block);
  endtask

  task automatic test_sets();
    longint unsigned block;
    logic [31:0] data;
    $display("[%0d] latch broadcast and set assembly", cycle);
    strobe_spacing = 2;
    @(posedge clk);
    fe_disc <= 1'b1;
    @(posedge clk);
    fe_disc <= 1'b0;
    enable_latches(1, 3, 1234, block);
    for (int i = 0; i < 3; i++) begin
      expect_set(block, (i == 0), 1'b0, $sformatf("set %0d", i));
      block += 10;
    end
    reg_expect(A_SETS, 32'd3, "SETS after three sets");
    reg_read(A_STATUS, data);
    check(data[8] == 1'b1 || data[9] == 1'b1, "STATUS shows no latch in progress");
    reg_read(A_MEAS_PERIOD, data);
    reg_write(A_MEAS_PERIOD, 32'd2, 1'b1);

    // Late lock engine inside the period
    $display("[%0d] lock engine done late", cycle);
    done_hold = block - 1;
    fork
      expect_set(block, 1'b0, 1'b0, "late done");
      begin
        while (latch.armed || latch.time_index != BLOCK_SAMPLES * block + grid_offset_sample) begin
          @(posedge clk);
        end
        wait_sample((block + 4) * BLOCK_SAMPLES);
        check(records_seen.size() == 0 && !rec.valid[PROD_INDEX],
              "set emitted before the lock engine reached the latch block");
        done_hold = block;
      end
    join
    check(first_record_cycle > 0 && samples >= (block + 4) * BLOCK_SAMPLES,
          "set not held back by the lock engine");
    done_hold = '1;
    block += 10;

    // Flag a break in the next header
    $display("[%0d] discontinuity flag", cycle);
    wait_sample((block - 3) * BLOCK_SAMPLES);
    @(posedge clk);
    fe_disc <= 1'b1;
    @(posedge clk);
    fe_disc <= 1'b0;
    expect_set(block, 1'b1, 1'b0, "after discontinuity");
    block += 10;
    expect_set(block, 1'b0, 1'b0, "discontinuity cleared");
    reg_read(A_STATUS, data);
    check(data[0], "STATUS.DISC not set");
    reg_write(A_STATUS, 32'h1);
    reg_read(A_STATUS, data);
    check(!data[0], "STATUS.DISC not cleared");
    block += 10;

    // Skip latches for a late engine
    $display("[%0d] late re-arm", cycle);
    done_hold = block - 1;
    fork
      begin
        while (latch.armed || latch.time_index != BLOCK_SAMPLES * block + grid_offset_sample) begin
          @(posedge clk);
        end
        wait_sample((block + 14) * BLOCK_SAMPLES + 1000);
        done_hold = block;
      end
      expect_set(block, 1'b0, 1'b0, "very late done");
    join
    done_hold = '1;
    block = grid_block(last_set_block);
    expect_set(block, 1'b0, 1'b1, "after a late re-arm");
    reg_read(A_STATUS, data);
    check(data[1], "STATUS.LATE not set");
    reg_expect(A_LATE_ARMS, 32'd1, "LATE_ARMS");
    block += 10;
    expect_set(block, 1'b0, 1'b0, "back on the grid");

    // Disable completes the armed latch
    $display("[%0d] disable", cycle);
    while (!latch.armed) @(posedge clk);
    reg_write(A_MEAS_CTRL, 32'h0);
    block += 10;
    expect_set(block, 1'b0, 1'b0, "armed when disabled");
    wait_cycles(200);
    check(!latch.armed, "armed after disable");
    reg_read(A_STATUS, data);
    check(data[9:8] == 2'b00, "STATUS busy after the last set");
    reg_write(A_MEAS_PERIOD, 32'd2);
    reg_write(A_STATUS, 32'h1F);
  endtask

  task automatic test_period_two();
    longint unsigned block;
    $display("[%0d] two-millisecond period with a large offset", cycle);
    active_pct = 100;
    enable_latches(2, -1, 4091, block);
    check(block == grid_offset_blocks + 20, "grid point one block ahead not skipped");
    expect_set(block, 1'b0, 1'b0, "period 2, first");
    block += 20;
    expect_set(block, 1'b0, 1'b0, "period 2, second");
    reg_write(A_MEAS_CTRL, 32'h0);
    block += 20;
    expect_set(block, 1'b0, 1'b0, "period 2, third");
    active_pct = 75;
    wait_cycles(100);
  endtask

  // PPS model
  task automatic test_pps(int unsigned fine, int unsigned period, int unsigned width);
    longint unsigned start;
    longint unsigned rise_index;
    longint unsigned expect_rise;
    longint unsigned expect_fall;
    longint unsigned seen_rise;
    longint unsigned seen_fall;
    $display("[%0d] PPS fine %0d, period %0d, width %0d", cycle, fine, period, width);
    strobe_spacing = CYCLES_PER_SAMPLE;
    wait_cycles(20);
    start = samples + 300;
    reg_write(A_PPS_START_LO, 32'(start));
    reg_write(A_PPS_START_HI, 32'(start >> 32));
    reg_write(A_PPS_PERIOD, 32'(period));
    reg_write(A_PPS_WIDTH, 32'(width));
    reg_write(A_PPS_CTRL, {20'd0, 4'(fine), 7'd0, 1'b1});
    for (int pulse = 0; pulse < 3; pulse++) begin
      rise_index = start + pulse * period;
      wait_sample(rise_index + 1);
      check(sample_cycle.exists(rise_index), "rise sample not seen");
      expect_rise = sample_cycle[rise_index] + 1 + fine;
      while (!pps_out && cycle < expect_rise + 20) @(posedge clk);
      seen_rise = cycle;
      check(seen_rise == expect_rise, $sformatf(
            "pulse %0d rises in cycle %0d, expected %0d", pulse, seen_rise, expect_rise));
      while (samples < rise_index + width) begin
        @(posedge clk);
        check(pps_out, $sformatf("pulse %0d low before its width", pulse));
      end
      wait_sample(rise_index + width + 1);
      expect_fall = sample_cycle[rise_index+width] + 1 + fine;
      while (pps_out && cycle < expect_fall + 20) @(posedge clk);
      seen_fall = cycle;
      check(seen_fall == expect_fall, $sformatf(
            "pulse %0d falls in cycle %0d, expected %0d", pulse, seen_fall, expect_fall));
    end
    reg_write(A_PPS_CTRL, 32'h0);
    wait_cycles(2);
    check(!pps_out, "pps_out high after disable");
  endtask

  task automatic test_pps_late();
    logic [31:0] data;
    longint unsigned start;
    $display("[%0d] PPS start in the past", cycle);
    reg_write(A_STATUS, 32'h1F);
    start = samples - 5;
    reg_write(A_PPS_START_LO, 32'(start));
    reg_write(A_PPS_START_HI, 32'(start >> 32));
    reg_write(A_PPS_PERIOD, 32'd100);
    reg_write(A_PPS_WIDTH, 32'd10);
    reg_write(A_PPS_CTRL, 32'h1);
    for (int i = 0; i < 3000; i++) begin
      @(posedge clk);
      if (pps_out) begin
        check(1'b0, "pulse after a start in the past");
        break;
      end
    end
    reg_read(A_STATUS, data);
    check(data[2], "STATUS.PPS_LATE not set");
    reg_write(A_PPS_CTRL, 32'h0);
    reg_write(A_STATUS, 32'h1F);
  endtask

  // Time mark model
  // The edge is placed a fraction of a period after the clock edge, which lint cannot see.
  /* verilator lint_off ZERODLY */
  task automatic mark_edge_at(real offset, output longint unsigned capture_cycle);
    @(posedge clk);
    #(offset);
    time_mark_in = 1'b1;
    @(posedge clk);
    @(posedge clk);
    capture_cycle = cycle + 1;
    wait_cycles(6);
    time_mark_in = 1'b0;
    wait_cycles(6);
  endtask
  /* verilator lint_on ZERODLY */

  function automatic void expected_mark(longint unsigned capture_cycle,
                                        output longint unsigned count, output int unsigned phase);
    longint unsigned last_cycle;
    count = 0;
    last_cycle = 0;
    foreach (sample_cycle[n]) begin
      if (sample_cycle[n] <= capture_cycle) begin
        count++;
        last_cycle = sample_cycle[n];
      end
    end
    phase = (capture_cycle - last_cycle > 8) ? 8 : int'(capture_cycle - last_cycle);
  endfunction

  task automatic test_time_mark();
    logic [31:0] data;
    longint unsigned capture_cycle;
    longint unsigned count;
    int unsigned phase;
    int unsigned irqs;
    logic [31:0] first_low;
    $display("[%0d] time mark", cycle);
    strobe_spacing = CYCLES_PER_SAMPLE;
    reg_write(A_STATUS, 32'h1F);
    for (int i = 0; i < 6; i++) begin
      irqs = 0;
      fork
        mark_edge_at(0.3 + 0.9 * i, capture_cycle);
        repeat (20) begin
          @(posedge clk);
          if (irq_time_mark) irqs++;
        end
      join
      expected_mark(capture_cycle, count, phase);
      reg_expect(A_MARK_LO, 32'(count), $sformatf("MARK_LO of mark %0d", i));
      reg_expect(A_MARK_HI, 32'(count >> 32), $sformatf("MARK_HI of mark %0d", i));
      reg_expect(A_MARK_PHASE, 32'(phase), $sformatf("MARK_PHASE of mark %0d", i));
      check(irqs == 1, $sformatf("mark %0d gave %0d interrupts", i, irqs));
      reg_read(A_STATUS, data);
      check(data[3] && !data[4], $sformatf("STATUS 0x%0h after mark %0d", data, i));
      reg_write(A_STATUS, 32'h8);
      wait_cycles(rnd_range(1, 8));
    end

    // Miss an unread mark
    mark_edge_at(0.5, capture_cycle);
    reg_read(A_MARK_LO, first_low);
    irqs = 0;
    fork
      mark_edge_at(0.5, capture_cycle);
      repeat (20) begin
        @(posedge clk);
        if (irq_time_mark) irqs++;
      end
    join
    check(irqs == 0, "interrupt for a missed mark");
    reg_expect(A_MARK_LO, first_low, "MARK_LO after a missed mark");
    reg_read(A_STATUS, data);
    check(data[3] && data[4], "STATUS.MARK_MISSED not set");
    reg_write(A_STATUS, 32'h18);
  endtask

  task automatic test_reset();
    longint unsigned block;
    logic [31:0] data;
    $display("[%0d] reset during a set", cycle);
    strobe_spacing = 2;
    enable_latches(1, 0, 0, block);
    while (snaps_taken == 0 || latch.armed == 1'b0) @(posedge clk);
    while (!latch.armed) @(posedge clk);
    while (latch.ready == '0) @(posedge clk);
    wait_cycles(3);
    rst_n <= 1'b0;
    wait_cycles(4);
    check(!latch.armed && latch.ready == '0 && !rec.valid[PROD_INDEX] && !lockq.req && !rb.ack,
          "outputs active in reset");

    // Request right after reset
    served_latch = '1;
    rb.req   <= 1'b1;
    rb.we    <= 1'b0;
    rb.addr  <= A_MEAS_CTRL;
    rb.wstrb <= 4'h0;
    rst_n    <= 1'b1;
    @(posedge clk);
    rb.req <= 1'b0;
    @(posedge clk);
    check(rb.ack && !rb.err && rb.rdata == 32'h0, "request in the first cycle after reset");
    reg_expect(A_SETS, 32'd0, "SETS after reset");
    reg_expect(A_STATUS, 32'h0, "STATUS after reset");
    reg_read(A_TIME_LO, data);
    check(data < 32'd100, $sformatf("TIME_LO %0d after reset", data));
    set_sequence = 0;
    enable_latches(1, -2, 77, block);
    check(block == grid_offset_blocks, "grid point two blocks ahead not taken");
    expect_set(block, 1'b0, 1'b0, "first set after reset");
    reg_write(A_MEAS_CTRL, 32'h0);
    block += 10;
    expect_set(block, 1'b0, 1'b0, "second set after reset");
  endtask

  // Watchdog
  initial begin
    while (cycle < WATCHDOG_CYCLES) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    $display("tb_meas: seed 0x%016h", SEED);
    rb.req   = 1'b0;
    rb.we    = 1'b0;
    rb.addr  = '0;
    rb.wdata = '0;
    rb.wstrb = '0;
    rst_n    = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(3);

    test_registers();
    test_sets();
    test_period_two();
    test_pps(0, 200, 50);
    test_pps(3, 150, 1);
    test_pps(8, 97, 96);
    test_pps_late();
    test_time_mark();
    test_reset();

    wait_cycles(10);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_meas failed");
    $finish;
  end

endmodule
