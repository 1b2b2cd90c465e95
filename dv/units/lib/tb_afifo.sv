// Asynchronous FIFO testbench

module tb_afifo;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned DEPTH_LOG2 = 3;
  localparam int unsigned SEED_WRITE = 32'h5eed_0a01;
  localparam int unsigned SEED_READ = 32'h5eed_0a02;
  localparam int unsigned SEED_RESET = 32'h5eed_0a03;
  localparam int unsigned PROGRESS_LIMIT = 400;

  typedef struct {
    logic [WIDTH-1:0] value;
    int unsigned      restart;
  } entry_t;

  logic                    wclk = 1'b0;
  logic                    rclk = 1'b0;
  logic                    wrst_n = 1'b0;
  logic                    rrst_n = 1'b0;
  logic                    winc = 1'b0;
  logic        [WIDTH-1:0] wdata = '0;
  logic                    wfull;
  logic                    wbusy;
  logic                    rinc = 1'b0;
  logic        [WIDTH-1:0] rdata;
  logic                    rempty;

  realtime                 wclk_half = 12.2;
  realtime                 rclk_half = 1.36;
  int unsigned             write_percent = 100;
  int unsigned             read_percent = 100;

  int unsigned             passed = 0;
  int unsigned             failed = 0;
  entry_t                  model                  [$];
  logic        [WIDTH-1:0] next_value = '0;
  int unsigned             restarts = 0;
  int unsigned             reads = 0;
  int unsigned             writes = 0;
  int unsigned             rng_write = SEED_WRITE;
  int unsigned             rng_read = SEED_READ;
  int unsigned             rng_reset = SEED_RESET;
  logic                    was_busy = 1'b1;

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
      $display("FAIL %0t: %s", $realtime, message);
    end
  endtask

  bbp_afifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_dut (
      .wclk  (wclk),
      .wrst_n(wrst_n),
      .winc  (winc),
      .wdata (wdata),
      .wfull (wfull),
      .wbusy (wbusy),
      .rclk  (rclk),
      .rrst_n(rrst_n),
      .rinc  (rinc),
      .rdata (rdata),
      .rempty(rempty)
  );

  // Clocks
  always #(wclk_half * 1ns) wclk = !wclk;
  always #(rclk_half * 1ns) rclk = !rclk;

  // Write side
  always @(posedge wclk) begin
    if (!wrst_n) begin
      check(wbusy, "write side accepts while in reset");
    end
    if (was_busy && !wbusy) begin
      restarts++;
    end
    was_busy <= wbusy;
    if (winc && !wfull && !wbusy) begin
      model.push_back('{value: wdata, restart: restarts});
      writes++;
      next_value = next_value + 1'b1;
    end
    winc  <= (next_random(rng_write) % 100) < write_percent;
    wdata <= next_value;
  end

  // Read side
  always @(posedge rclk) begin
    if (!rrst_n) begin
      check(rempty, "read side not empty while in reset");
    end
    if (rinc && !rempty) begin
      int skipped;
      bit found;
      bit legal;
      skipped = 0;
      found   = 1'b0;
      legal   = 1'b1;
      foreach (model[index]) begin
        if (!found && model[index].value == rdata) begin
          found   = 1'b1;
          skipped = index;
        end
      end
      if (found) begin
        for (int index = 0; index < skipped; index++) begin
          if (model[index].restart >= restarts) begin
            legal = 1'b0;
          end
        end
      end
      check(found && legal, $sformatf(
            "read %04h: expected %04h (%0d queued)",
            rdata,
            (model.size() != 0) ? model[0].value : '0,
            model.size()
            ));
      if (found) begin
        for (int index = 0; index <= skipped; index++) begin
          void'(model.pop_front());
        end
      end
      reads++;
    end
    rinc <= (next_random(rng_read) % 100) < read_percent;
  end

  // Run a phase
  task automatic run_phase(input string name, input realtime duration);
    int unsigned reads_before;
    reads_before = reads;
    #(duration);
    check(reads > reads_before, {name, ": no data moved"});
    $display("%s: %0d reads, %0d writes, %0d queued, %0d passed, %0d failed", name, reads, writes,
             model.size(), passed, failed);
  endtask

  // Pulse resets in traffic
  task automatic pulse_resets(input bit write_side, input bit read_side, input int unsigned count,
                              input int unsigned max_cycles);
    for (int pulse = 0; pulse < count; pulse++) begin
      int unsigned gap_ns;
      int unsigned write_cycles;
      int unsigned read_cycles;
      int unsigned reads_before;

      gap_ns = 200 + next_random(rng_reset) % 800;
      write_cycles = 1 + next_random(rng_reset) % max_cycles;
      read_cycles = 1 + next_random(rng_reset) % max_cycles;
      #(gap_ns * 1ns);
      fork
        if (write_side) begin
          @(posedge wclk) wrst_n <= 1'b0;
          repeat (write_cycles) @(posedge wclk);
          wrst_n <= 1'b1;
        end
        if (read_side) begin
          @(posedge rclk) rrst_n <= 1'b0;
          repeat (read_cycles) @(posedge rclk);
          rrst_n <= 1'b1;
        end
      join
      reads_before = reads;
      repeat (PROGRESS_LIMIT) @(posedge rclk);
      check(reads > reads_before, "no data moved after a reset");
    end
  endtask

  initial begin
    $display("tb_afifo: seeds %08h %08h %08h", SEED_WRITE, SEED_READ, SEED_RESET);

    // Release both resets
    repeat (6) @(posedge wclk);
    wrst_n <= 1'b1;
    rrst_n <= 1'b1;

    // Sample-rate writes, fast reader
    run_phase("slow writer", 20us);

    // Fast writer, slow reader
    wclk_half = 1.65;
    rclk_half = 3.95;
    read_percent = 60;
    run_phase("full FIFO", 20us);

    // Random traffic on both sides
    wclk_half = 2.3;
    rclk_half = 1.7;
    write_percent = 70;
    read_percent = 70;
    run_phase("random traffic", 20us);

    // Write side resets alone
    pulse_resets(1'b1, 1'b0, 12, 12);
    run_phase("write resets", 2us);

    // Read side resets alone
    pulse_resets(1'b0, 1'b1, 12, 12);
    run_phase("read resets", 2us);

    // Single-cycle resets
    pulse_resets(1'b1, 1'b0, 8, 1);
    pulse_resets(1'b0, 1'b1, 8, 1);
    run_phase("single-cycle resets", 2us);

    // Overlapping resets, slow writer
    wclk_half = 12.2;
    rclk_half = 1.36;
    write_percent = 100;
    read_percent = 100;
    pulse_resets(1'b1, 1'b1, 10, 8);
    run_phase("overlapping resets", 4us);

    // Resets with a slow reader
    wclk_half = 1.9;
    rclk_half = 5.3;
    pulse_resets(1'b1, 1'b0, 6, 6);
    pulse_resets(1'b0, 1'b1, 6, 6);
    run_phase("slow reader resets", 4us);

    // Write resets, slow reader
    wclk_half = 1.1;
    rclk_half = 23.3;
    pulse_resets(1'b1, 1'b0, 6, 1);
    pulse_resets(1'b1, 1'b0, 6, 3);
    run_phase("very slow reader resets", 20us);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_afifo failed");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(5ms);
    $fatal(1, "tb_afifo watchdog");
  end

endmodule
