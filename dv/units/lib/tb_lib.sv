// Wrapper testbench

module tb_lib;

  localparam int unsigned SEED = 32'h0b1b_0001;
  localparam int unsigned DEPTH = 64;
  localparam int unsigned WIDTH = 12;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned OPERATIONS = 4000;

  logic                     clk;
  logic                     rst_in_n;
  logic                     rst_out_n;
  logic                     sync_rst_n;
  logic        [       3:0] sync_d;
  logic        [       3:0] sync_q;

  logic                     sp_en;
  logic                     sp_we;
  logic        [ADDR_W-1:0] sp_addr;
  logic        [ WIDTH-1:0] sp_wdata;
  logic        [ WIDTH-1:0] sp_rdata;


  logic                     tp_start = 1'b0;
  logic                     tp_finished;
  int unsigned              tp_passed;
  int unsigned              tp_failed;

  int unsigned              passed;
  int unsigned              failed;
  int unsigned              rng;
  bit                       run_clock;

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

  bbp_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_in_n),
      .rst_out_n(rst_out_n)
  );

  bbp_sync #(
      .WIDTH(4),
      .RESET(4'hA)
  ) u_sync (
      .clk  (clk),
      .rst_n(sync_rst_n),
      .d    (sync_d),
      .q    (sync_q)
  );

  bbp_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram_sp (
      .clk  (clk),
      .en   (sp_en),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );

  tb_ram_1r1w_bench #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .SEED      (SEED),
      .OPERATIONS(OPERATIONS),
      .NAME      ("1R1W RAM")
  ) u_ram_1r1w (
      .clk     (clk),
      .start   (tp_start),
      .finished(tp_finished),
      .passed  (tp_passed),
      .failed  (tp_failed)
  );

  // Clock that can be held low
  initial begin
    clk = 1'b0;
    forever begin
      #1.3575ns;
      if (run_clock || clk) clk = !clk;
    end
  end

  // Check the reset synchronizer
  task automatic test_rst_sync();
    run_clock = 1'b0;
    rst_in_n  = 1'b1;
    #20ns;
    rst_in_n = 1'b0;
    #1ns;
    check(rst_out_n == 1'b0, "reset output not low without a clock");
    #20ns;
    run_clock = 1'b1;
    repeat (3) @(posedge clk);
    check(rst_out_n == 1'b0, "reset output released while the input is low");
    @(negedge clk);
    rst_in_n = 1'b1;
    @(posedge clk);
    #0.1ns;
    check(rst_out_n == 1'b0, "reset released after one edge");
    @(posedge clk);
    #0.1ns;
    check(rst_out_n == 1'b1, "reset not released after two edges");
    @(negedge clk);
    rst_in_n = 1'b0;
    #0.2ns;
    check(rst_out_n == 1'b0, "reset not asserted between edges");
    @(negedge clk);
    rst_in_n = 1'b1;
    repeat (2) @(posedge clk);
    #0.1ns;
    check(rst_out_n == 1'b1, "reset not released again");
    $display("reset synchronizer: %0d passed, %0d failed", passed, failed);
  endtask

  // Check the level synchronizer
  task automatic test_sync();
    logic [3:0] history[3];
    sync_rst_n = 1'b0;
    sync_d = 4'h3;
    @(posedge clk);
    @(posedge clk);
    #0.1ns;
    check(sync_q == 4'hA, "synchronizer reset value");
    @(negedge clk);
    sync_rst_n = 1'b1;
    for (int step = 0; step < 200; step++) begin
      @(negedge clk);
      history[2] = history[1];
      history[1] = history[0];
      history[0] = sync_d;
      sync_d = 4'(next_random(rng));
      if (step >= 2) check(sync_q == history[1], "synchronizer latency is not two edges");
    end
    $display("level synchronizer: %0d passed, %0d failed", passed, failed);
  endtask

  // Check both RAMs
  task automatic test_rams();
    logic [WIDTH-1:0] sp_model[DEPTH];
    logic [WIDTH-1:0] sp_expect;
    bit sp_known;
    tp_start = 1'b1;

    // Fill the one-port RAM
    for (int index = 0; index < int'(DEPTH); index++) begin
      @(negedge clk);
      sp_en = 1'b1;
      sp_we = 1'b1;
      sp_addr = ADDR_W'(index);
      sp_wdata = WIDTH'(next_random(rng));
      sp_model[index] = sp_wdata;
    end

    // Random traffic
    sp_known = 1'b0;
    for (int operation = 0; operation < int'(OPERATIONS); operation++) begin
      @(negedge clk);
      if (sp_known) check(sp_rdata == sp_expect, "one-port RAM read data");
      sp_en = (next_random(rng) % 4) != 0;
      sp_we = (next_random(rng) % 2) != 0;
      sp_addr = ADDR_W'(next_random(rng));
      sp_wdata = WIDTH'(next_random(rng));
      if (sp_en) begin
        sp_expect = sp_model[sp_addr];
        sp_known  = 1'b1;
        if (sp_we) sp_model[sp_addr] = sp_wdata;
      end
    end

    // Add the 1R1W results
    wait (tp_finished);
    passed += tp_passed;
    failed += tp_failed;
    $display("RAMs: %0d passed, %0d failed", passed, failed);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    rng = SEED;
    run_clock = 1'b0;
    sync_rst_n = 1'b0;
    sync_d = '0;
    sp_en = 1'b0;
    sp_we = 1'b0;
    sp_addr = '0;
    sp_wdata = '0;
    $display("tb_lib: seed %08h", SEED);

    test_rst_sync();
    test_sync();
    test_rams();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_lib failed");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #1ms;
    $fatal(1, "tb_lib watchdog");
  end

endmodule
