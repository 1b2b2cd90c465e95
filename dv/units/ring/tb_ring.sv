// Ring testbench

module tb_ring;
  import bbp_pkg::*;

  localparam int unsigned NUM_BANDS = 3;
  localparam int unsigned SEED_SAMPLES = 32'h0a1e_0001;
  localparam int unsigned SEED_BREAKS = 32'h0a1e_0002;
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

  // Model: every sample written since the last core reset
  sample_t [NUM_BANDS-1:0] written[$];
  bit written_break[$];
  int unsigned phase = 0;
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

  // Planned breaks by global sample index
  function automatic bit planned_break(input int unsigned index);
    int unsigned block;
    int unsigned pos;
    block = index / BLOCK_SAMPLES;
    pos   = index % BLOCK_SAMPLES;
    case (block)
      1: return pos == 0;
      2: return pos == BLOCK_SAMPLES - 1;
      3: return pos == 100 || pos == 2000 || pos == 3000;
      4: return pos == 777;
      5: return pos == 5 || pos == 6;
      default: return (next_random(rng_breaks) % 5000) == 0;
    endcase
  endfunction

  // Write one sample every nine cycles
  always @(posedge clk) begin
    if (!rst_n) begin
      phase <= 0;
      fe.valid <= 1'b0;
    end else if (write_run) begin
      phase <= (phase == CYCLES_PER_SAMPLE - 1) ? 0 : phase + 1;
      fe.valid <= 1'b0;
      if (phase == 0) begin
        sample_t [NUM_BANDS-1:0] value;
        bit mark;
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

  // Expected break flags of one block: its first and last break
  task automatic block_breaks(input int unsigned block, output int first, output int last);
    first = -1;
    last  = -1;
    for (int pos = 0; pos < int'(BLOCK_SAMPLES); pos++) begin
      if (written_break[block*BLOCK_SAMPLES+pos]) begin
        if (first < 0) first = pos;
        last = pos;
      end
    end
  endtask

  // Replay one block and compare it with the model
  task automatic replay_block(input int unsigned block);
    int first;
    int last;
    int unsigned cycles;
    int unsigned received;
    int unsigned mismatches;
    int unsigned flag_errors;
    bit order_ok;

    while (replay.busy) @(posedge clk);
    block_breaks(block, first, last);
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
      bit expected_flag;
      check(replay.busy, "busy low while streaming");
      if (replay.pos != BLOCK_POS_W'(received)) order_ok = 1'b0;
      if (replay.last != (received == BLOCK_SAMPLES - 1)) order_ok = 1'b0;
      if (replay.sample != written[block*BLOCK_SAMPLES+received]) mismatches++;
      expected_flag = (int'(received) == first) || (int'(received) == last);
      if (replay.discontinuity != expected_flag) flag_errors++;
      if (replay.discontinuity) flags_seen++;
      received++;
      @(posedge clk);
    end
    check(received == BLOCK_SAMPLES, $sformatf("block %0d: %0d samples streamed", block, received));
    check(order_ok, $sformatf("block %0d: positions or last out of order", block));
    check(mismatches == 0, $sformatf("block %0d: %0d samples differ", block, mismatches));
    check(flag_errors == 0, $sformatf(
          "block %0d: %0d break flags wrong (first %0d last %0d)", block, flag_errors, first, last
          ));
    check(!replay.busy, $sformatf("block %0d: busy after the last sample", block));
    replays++;
  endtask

  task automatic wait_complete(input int unsigned block);
    while (replay.blocks_complete <= block) @(posedge clk);
  endtask

  // Wait until the writer reaches a position of a block
  task automatic wait_writer(input int unsigned block, input int unsigned pos);
    while (written.size() < block * BLOCK_SAMPLES + pos) @(posedge clk);
  endtask

  initial begin
    int unsigned block;

    $display("tb_ring: seeds %08h %08h", SEED_SAMPLES, SEED_BREAKS);
    replay.start = 1'b0;
    replay.block = '0;
    fe.valid = 1'b0;
    fe.sample = '0;
    fe.discontinuity = 1'b0;

    // Leave reset and write from the first cycle after it
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    write_run <= 1'b1;
    @(posedge clk);
    check(!replay.busy && !replay.valid, "idle after reset");
    check(replay.writer_block == 0 && replay.blocks_complete == 0, "block counters after reset");

    // Eight rounds on every block, as the scheduler runs them
    for (block = 0; block < 7; block++) begin
      wait_complete(block);
      for (int round = 0; round < int'(ROUNDS_PER_BLOCK); round++) begin
        replay_block(block);
      end
      $display("block %0d: %0d replays, %0d break flags, %0d passed, %0d failed", block, replays,
               flags_seen, passed, failed);
    end

    // Fall behind: a block whose slot the writer has entered is seen as overrun
    wait_writer(11, 10);
    for (int late = 7; late < 11; late++) begin
      bit overrun;
      overrun = (replay.writer_block - 32'(late)) >= RING_BLOCKS;
      check(overrun == (late < 9), $sformatf(
            "block %0d: overrun %0d with writer_block %0d", late, overrun, replay.writer_block));
      if (!overrun) replay_block(late);
    end
    $display("overrun: %0d passed, %0d failed", passed, failed);

    // Start a block just before the writer enters its slot
    wait_writer(13, BLOCK_SAMPLES - 3);
    check(replay.writer_block == 13, "writer still in block 13");
    replay_block(11);
    check(replay.writer_block == 14, "writer entered block 14 during the replay");
    wait_writer(14, BLOCK_SAMPLES - 1);
    replay_block(12);
    $display("late start: %0d passed, %0d failed", passed, failed);

    // Core reset in the middle of a replay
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
