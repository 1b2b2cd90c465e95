// Ring testbench

module tb_ring;
  import bbp_pkg::*;

  localparam int unsigned NUM_BANDS = 3;
  localparam int unsigned SEED_SAMPLES = 32'h0a1e_0001;
  localparam int unsigned SEED_BREAKS = 32'h0a1e_0002;
  localparam int unsigned SEED_SPACING = 32'h0a1e_0003;
  localparam int unsigned TRIPLE_BLOCK = 3;
  localparam int unsigned REPLAY_LATENCY = 5;
  localparam int unsigned ROUNDS_PER_BLOCK = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic write_run = 1'b0;

  bbp_fe_if #(.NUM_BANDS(NUM_BANDS)) fe ();
  bbp_replay_if #(.NUM_BANDS(NUM_BANDS)) replay ();

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned rng_samples = SEED_SAMPLES;
  int unsigned rng_breaks = SEED_BREAKS;
  int unsigned rng_spacing = SEED_SPACING;

  // Written samples model
  sample_t [NUM_BANDS-1:0] written[$];
  bit written_break[$];
  int unsigned wait_cycles = 0;
  int unsigned spacing_min = '1;
  int unsigned spacing_max = 0;
  int unsigned since_write = 0;
  int unsigned replays = 0;
  int unsigned flags_seen = 0;

  function automatic int unsigned next_random(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  task automatic check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("FAIL %0t: %s", $realtime, message);
    end
  endtask

  bbp_ring_bank #(
      .NUM_BANDS(NUM_BANDS)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .fe_in (fe.sink),
      .replay(replay.ring)
  );

  always #1.3575ns clk = !clk;

  // Planned breaks
  function automatic bit planned_break(input int unsigned index);
    int unsigned block;
    int unsigned pos;
    block = index / BLOCK_SAMPLES;
    pos   = index % BLOCK_SAMPLES;
    case (block)
      1: return pos == 0;
      2: return pos == BLOCK_SAMPLES - 1;
      TRIPLE_BLOCK: return pos == 100 || pos == 2000 || pos == 3000;
      4: return pos == 777;
      5: return pos == 5 || pos == 6;
      6: return pos == 12 || pos == 15 || pos == 30 || pos == 31 || pos == 35 || pos == 4091;
      default: return (next_random(rng_breaks) % 5000) == 0;
    endcase
  endfunction

  // Write at the highest rate
  // One sample every 8 cycles, with a few longer gaps.
  always @(posedge clk) begin
    if (!rst_n) begin
      wait_cycles <= 0;
      fe.valid <= 1'b0;
    end else if (write_run) begin
      fe.valid <= 1'b0;
      if (wait_cycles != 0) begin
        wait_cycles <= wait_cycles - 1;
      end else begin
        sample_t [NUM_BANDS-1:0] value;
        bit mark;
        int unsigned spacing;
        spacing = MIN_CYCLES_PER_SAMPLE;
        if (next_random(rng_spacing) % 8 == 0) spacing += next_random(rng_spacing) % 3;
        wait_cycles <= spacing - 1;
        check(replay.writer_block == 32'(written.size() / BLOCK_SAMPLES), $sformatf(
              "writer_block %0d after %0d samples", replay.writer_block, written.size()));
        check(replay.blocks_complete == replay.writer_block, "blocks_complete");
        for (int band = 0; band < NUM_BANDS; band++) begin
          value[band] = SAMPLE_BITS'(next_random(rng_samples));
        end
        mark = planned_break(written.size());
        written.push_back(value);
        written_break.push_back(mark);
        fe.valid <= 1'b1;
        fe.sample <= value;
        fe.discontinuity <= mark;
      end
    end else begin
      fe.valid <= 1'b0;
    end
  end

  // Check the spacing of the writes
  always @(posedge clk) begin
    if (!rst_n || !write_run) begin
      since_write <= 0;
    end else if (fe.valid) begin
      if (since_write != 0) begin
        if (since_write < spacing_min) spacing_min = since_write;
        if (since_write > spacing_max) spacing_max = since_write;
      end
      since_write <= 1;
    end else if (since_write != 0) begin
      since_write <= since_write + 1;
    end
  end

  // Expected break flags
  // A word with one break flags that sample, and a word with two or more flags all six.
  task automatic block_flags(input int unsigned block, output bit flags[BLOCK_SAMPLES],
                             output int unsigned breaks);
    breaks = 0;
    for (int word = 0; word < int'(RING_BLOCK_WORDS); word++) begin
      int unsigned count;
      count = 0;
      for (int lane = 0; lane < int'(RING_SAMPLES_PER_WORD); lane++) begin
        count += written_break[block*BLOCK_SAMPLES+word*RING_SAMPLES_PER_WORD+lane];
      end
      breaks += count;
      for (int lane = 0; lane < int'(RING_SAMPLES_PER_WORD); lane++) begin
        int unsigned pos;
        pos = word * RING_SAMPLES_PER_WORD + lane;
        flags[pos] = (count > 1) || written_break[block*BLOCK_SAMPLES+pos];
      end
    end
  endtask

  // Replay and compare a block
  task automatic replay_block(input int unsigned block);
    bit expected_flags[BLOCK_SAMPLES];
    bit seen_flags[BLOCK_SAMPLES];
    int unsigned breaks;
    int unsigned cycles;
    int unsigned received;
    int unsigned mismatches;
    int unsigned flag_errors;
    bit order_ok;

    while (replay.busy) @(posedge clk);
    block_flags(block, expected_flags, breaks);
    replay.start <= 1'b1;
    replay.block <= block;
    @(posedge clk);
    replay.start <= 1'b0;
    cycles = 0;
    while (!replay.valid && cycles < 20) begin
      @(posedge clk);
      cycles++;
    end
    check(cycles == REPLAY_LATENCY, $sformatf(
          "block %0d: first sample after %0d cycles", block, cycles));
    received = 0;
    mismatches = 0;
    flag_errors = 0;
    order_ok = 1'b1;
    while (replay.valid) begin
      check(replay.busy, "busy low while streaming");
      if (replay.pos != BLOCK_POS_W'(received)) order_ok = 1'b0;
      if (replay.last != (received == BLOCK_SAMPLES - 1)) order_ok = 1'b0;
      if (replay.sample != written[block*BLOCK_SAMPLES+received]) mismatches++;
      if (received < BLOCK_SAMPLES) begin
        if (replay.discontinuity != expected_flags[received]) flag_errors++;
        seen_flags[received] = replay.discontinuity;
      end
      if (replay.discontinuity) flags_seen++;
      received++;
      @(posedge clk);
    end
    check(received == BLOCK_SAMPLES, $sformatf("block %0d: %0d samples streamed", block, received));
    check(order_ok, $sformatf("block %0d: positions or last out of order", block));
    check(mismatches == 0, $sformatf("block %0d: %0d samples differ", block, mismatches));
    check(flag_errors == 0, $sformatf(
          "block %0d: %0d break flags wrong for %0d breaks", block, flag_errors, breaks));

    // Isolate each break
    // Each break of the triple block gets its own integration, as three channels with boundaries
    // between the breaks would.
    if (block == TRIPLE_BLOCK) begin
      int unsigned windows[3][2] = '{'{0, 1000}, '{1500, 2500}, '{2600, BLOCK_SAMPLES}};
      for (int w = 0; w < 3; w++) begin
        int unsigned flagged;
        flagged = 0;
        for (int unsigned pos = windows[w][0]; pos < windows[w][1]; pos++) begin
          flagged += seen_flags[pos];
        end
        check(flagged == 1, $sformatf(
              "block %0d: integration %0d to %0d sees %0d break flags",
              block,
              windows[w][0],
              windows[w][1] - 1,
              flagged
              ));
      end
    end
    check(!replay.busy, $sformatf("block %0d: busy after the last sample", block));
    replays++;
  endtask

  task automatic wait_complete(input int unsigned block);
    while (replay.blocks_complete <= block) @(posedge clk);
  endtask

  // Wait for a write position
  task automatic wait_writer(input int unsigned block, input int unsigned pos);
    while (written.size() < block * BLOCK_SAMPLES + pos) @(posedge clk);
  endtask

  initial begin
    int unsigned block;

    $display("tb_ring: seeds %08h %08h %08h", SEED_SAMPLES, SEED_BREAKS, SEED_SPACING);
    replay.start = 1'b0;
    replay.block = '0;
    fe.valid = 1'b0;
    fe.sample = '0;
    fe.discontinuity = 1'b0;

    // Write from the first cycle
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    write_run <= 1'b1;
    @(posedge clk);
    check(!replay.busy && !replay.valid, "idle after reset");
    check(replay.writer_block == 0 && replay.blocks_complete == 0, "block counters after reset");

    // Eight rounds per block
    for (block = 0; block < 7; block++) begin
      wait_complete(block);
      for (int round = 0; round < int'(ROUNDS_PER_BLOCK); round++) begin
        replay_block(block);
      end
      $display("block %0d: %0d replays, %0d break flags, %0d passed, %0d failed", block, replays,
               flags_seen, passed, failed);
    end

    // Fall behind
    wait_writer(11, 10);
    for (int late = 7; late < 11; late++) begin
      bit overrun;
      overrun = (replay.writer_block - 32'(late)) >= RING_BLOCKS;
      check(overrun == (late < 9), $sformatf(
            "block %0d: overrun %0d with writer_block %0d", late, overrun, replay.writer_block));
      if (!overrun) replay_block(late);
    end
    $display("overrun: %0d passed, %0d failed", passed, failed);

    // Start just ahead of the writer
    wait_writer(13, BLOCK_SAMPLES - 3);
    check(replay.writer_block == 13, "writer still in block 13");
    replay_block(11);
    check(replay.writer_block == 14, "writer entered block 14 during the replay");
    wait_writer(14, BLOCK_SAMPLES - 1);
    replay_block(12);
    $display("late start: %0d passed, %0d failed", passed, failed);

    // Start just after the writer re-entered the slot
    // Request block 13 in the edge at which writer_block steps to 16, so that the ring takes it in
    // the next edge, while the scheduler's registered slot check still lets block 13 run.
    wait (u_dut.ram_write && u_dut.pending_last && replay.writer_block == 15);
    @(posedge clk);
    replay_block(13);
    check(replay.writer_block == 16, "writer still in block 16 after the replay of block 13");
    $display("slot re-entered: %0d passed, %0d failed", passed, failed);

    // Reset in mid-replay
    wait_complete(14);
    while (replay.busy) @(posedge clk);
    replay.start <= 1'b1;
    replay.block <= 14;
    @(posedge clk);
    replay.start <= 1'b0;
    repeat (1500) @(posedge clk);
    check(replay.valid && replay.busy, "streaming when the core reset comes");
    rst_n <= 1'b0;
    write_run <= 1'b0;
    repeat (3) @(posedge clk);
    written.delete();
    written_break.delete();
    replay.start <= 1'b0;
    rst_n <= 1'b1;
    write_run <= 1'b1;
    @(posedge clk);
    check(!replay.busy && !replay.valid, "idle in the first cycle after reset");
    check(replay.writer_block == 0, "writer_block cleared by reset");
    for (block = 0; block < 2; block++) begin
      wait_complete(block);
      replay_block(block);
    end
    $display("core reset: %0d passed, %0d failed", passed, failed);

    $display("write spacing %0d to %0d cycles", spacing_min, spacing_max);
    check(spacing_min == MIN_CYCLES_PER_SAMPLE, "writes never reached the highest rate");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_ring failed");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(8ms);
    $fatal(1, "tb_ring watchdog");
  end

endmodule
