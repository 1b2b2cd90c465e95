// Drained block tracker testbench

// Waive lint for the bench
// It keeps bookkeeping in blocking assignments, starts from declared values, names its interface
// like the unit does and mixes integer widths.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

module tb_lock_done;
  import bbp_pkg::*;

  parameter logic [63:0] SEED = 64'hD0E5_B10C_0000_0001;
  parameter int unsigned NUM_SLICES = 16;
  parameter int unsigned DEPTH = 32;
  parameter int unsigned BLOCKS = 60;
  parameter int unsigned ROUND_CYCLES = 4300;
  parameter int unsigned BUSY_LOW = 240;
  parameter int unsigned BUSY_HIGH = 290;
  localparam int unsigned ENTRY_BOUND = DEPTH + 2 + 2 * NUM_SLICES;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // Random numbers from a fixed seed
  logic [63:0] rng_state = SEED;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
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

  // Queue, tracker and their wiring
  bbp_dump_if #(.NUM_SLICES(NUM_SLICES)) dump ();

  logic [NUM_SLICES-1:0][23:0] boundary;
  logic [BLOCK_NUM_W-1:0] block = '0;
  logic pop;
  logic finished;
  logic busy = 1'b0;
  int unsigned busy_left = 0;
  logic not_empty;
  logic done_valid;
  logic [BLOCK_NUM_W-1:0] done_block;
  dump_t head_dump;
  logic [1:0] head_tag;
  logic inflight;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] peak;

  bbp_loop_queue #(
      .NUM_SLICES(NUM_SLICES),
      .DEPTH     (DEPTH),
      .TAG_W     (2)
  ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .dump         (dump),
      .restore_count('0),
      .pop          (pop),
      .head_dump    (head_dump),
      .head_tag     (head_tag),
      .not_empty    (not_empty),
      .inflight     (inflight),
      .count        (count),
      .peak         (peak)
  );

  bbp_loop_done #(
      .NUM_SLICES(NUM_SLICES),
      .BOUND_W   (24)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dump_valid   (dump.valid),
      .dump_ready   (dump.ready),
      .dump_boundary(boundary),
      .block        (block),
      .finished     (finished),
      .done_valid   (done_valid),
      .done_block   (done_block)
  );

  // Slice buffers
  longint unsigned buffer_time[NUM_SLICES][2];
  int unsigned buffer_count[NUM_SLICES];
  logic [NUM_SLICES-1:0] push_request = '0;
  longint unsigned push_time[NUM_SLICES];

  // Bookkeeping of the bench
  int unsigned outstanding[int unsigned];
  int unsigned granted_block[$];
  int unsigned popped_block[$];
  longint unsigned end_cycle[int unsigned];
  longint unsigned end_finished[int unsigned];
  longint unsigned finished_total = 0;
  int unsigned overflows = 0;
  int unsigned worst_entries = 0;
  longint unsigned worst_cycles = 0;
  int unsigned published = 0;
  int unsigned last_published = 0;

  initial begin
    for (int s = 0; s < NUM_SLICES; s++) buffer_count[s] = 0;
  end

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      dump.valid[s] = rst_n && (buffer_count[s] != 0);
      dump.dump[s] = '0;
      dump.dump[s].boundary_time = buffer_time[s][0];
      boundary[s] = dump.dump[s].boundary_time[23:0];
    end
  end

  assign pop = rst_n && !busy && not_empty;
  assign finished = busy && (busy_left == 1);

  // Step one edge
  always @(posedge clk) begin
    if (rst_n) begin
      automatic longint unsigned times[NUM_SLICES][2] = buffer_time;
      automatic int unsigned counts[NUM_SLICES] = buffer_count;

      // Check a new publication
      if (done_valid && (done_block != last_published || published == 0)) begin
        automatic int unsigned k = done_block;
        last_published = k;
        published++;
        foreach (outstanding[b]) begin
          if (b <= k && outstanding[b] != 0) begin
            check(0, $sformatf(
                  "block %0d published with %0d dumps of block %0d in flight", k, outstanding[b], b
                  ));
          end
        end
        if (end_cycle.exists(k)) begin
          automatic int unsigned entries = finished_total - end_finished[k];
          automatic longint unsigned cycles = cycle - end_cycle[k];
          if (entries > worst_entries) worst_entries = entries;
          if (cycles > worst_cycles) worst_cycles = cycles;
          check(entries <= ENTRY_BOUND, $sformatf(
                "block %0d published after %0d entries", k, entries));
        end
      end

      // Move dumps to the queue
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (dump.valid[s] && dump.ready[s]) begin
          granted_block.push_back(int'(times[s][0] / 4092));
          times[s][0] = times[s][1];
          counts[s]--;
        end
        if (push_request[s]) begin
          if (counts[s] == 2) begin
            overflows++;
          end else begin
            automatic int unsigned b = int'(push_time[s] / 4092);
            times[s][counts[s]] = push_time[s];
            counts[s]++;
            if (!outstanding.exists(b)) outstanding[b] = 0;
            outstanding[b]++;
          end
        end
      end
      buffer_time  <= times;
      buffer_count <= counts;

      // Serve the engine
      if (finished) begin
        automatic int unsigned b = popped_block.pop_front();
        outstanding[b]--;
        finished_total++;
      end
      if (pop) begin
        popped_block.push_back(granted_block.pop_front());
        busy <= 1'b1;
        busy_left <= BUSY_LOW + rnd() % (BUSY_HIGH - BUSY_LOW + 1);
      end else if (finished) begin
        busy <= 1'b0;
      end else if (busy) begin
        busy_left <= busy_left - 1;
      end
    end
  end

  // Run rounds back to back
  task automatic run_blocks(int unsigned first, bit burst);
    for (int unsigned k = first; k < first + BLOCKS; k++) begin
      @(posedge clk);
      block <= k;
      end_cycle[k-1] = cycle + 1;
      end_finished[k-1] = finished_total;
      for (int r = 0; r < ROUNDS; r++) begin
        int unsigned due[NUM_SLICES];
        for (int s = 0; s < NUM_SLICES; s++) begin
          due[s] = burst ? ROUND_CYCLES - 700 + rnd() % 600 : 100 + rnd() % (ROUND_CYCLES - 200);
        end
        for (int t = 0; t < ROUND_CYCLES; t++) begin
          @(posedge clk);
          for (int s = 0; s < NUM_SLICES; s++) begin
            push_request[s] <= (t == due[s]);
            push_time[s] <= 64'(k) * 4092 + (rnd() % 4092);
          end
        end
      end
      if (k % 10 == 0) begin
        $display("block %0d: %0d published, queue peak %0d, longest %0d entries and %0d cycles", k,
                 published, peak, worst_entries, worst_cycles);
      end
    end
  endtask

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    $display("tracker: %0d slices, queue of %0d, %0d blocks of spread dumps", NUM_SLICES, DEPTH,
             BLOCKS);
    run_blocks(1, 1'b0);
    $display("tracker: %0d blocks of dumps in a burst at the end of every round", BLOCKS);
    run_blocks(BLOCKS + 1, 1'b1);
    repeat (ENTRY_BOUND * BUSY_HIGH + 100) @(posedge clk);
    check(overflows == 0, $sformatf("%0d dumps found a full slice buffer", overflows));
    check(done_valid && done_block == 2 * BLOCKS - 1, $sformatf(
          "last block published %0d, expected %0d", done_block, 2 * BLOCKS - 1));
    check(published >= 2 * BLOCKS - 1, $sformatf("%0d blocks published", published));
    $display("longest wait %0d entries (bound %0d), %0d cycles", worst_entries, ENTRY_BOUND,
             worst_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
