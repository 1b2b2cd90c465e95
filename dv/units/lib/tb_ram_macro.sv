// Macro RAM wrapper testbench

module tb_ram_macro;

  localparam int unsigned SEED = 32'h0b1b_0002;
  localparam int unsigned OPERATIONS = 3000;
  localparam int unsigned MAX_WIDTH = 160;

  // One flop array and one tiling of each fakeregfile shape
  localparam int unsigned CONFIGS = 4;
  localparam int unsigned DEPTHS[CONFIGS] = '{64, 256, 64, 32};
  localparam int unsigned WIDTHS[CONFIGS] = '{12, 100, 120, 130};
  localparam int unsigned SHAPES[CONFIGS] = '{0, 0, 1, 2};
  localparam string NAMES[CONFIGS] = '{
      "64x12 in flops",
      "256x100 on 128x64",
      "64x120 on 64x64",
      "32x130 on 32x46"
  };

  logic                      clk;
  int unsigned               passed;
  int unsigned               failed;
  logic        [CONFIGS-1:0] done;

  function automatic int unsigned next_random(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic logic [MAX_WIDTH-1:0] random_word(ref int unsigned state);
    logic [MAX_WIDTH-1:0] word;
    for (int part = 0; part < MAX_WIDTH; part += 32) begin
      word[part+:32] = next_random(state);
    end
    return word;
  endfunction

  task automatic check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("FAIL %0t: %s", $realtime, message);
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #1.3575ns clk = !clk;
  end

  // Run random traffic against a model on every configuration
  for (genvar k = 0; k < CONFIGS; k++) begin : g_config
    localparam int unsigned DEPTH = DEPTHS[k];
    localparam int unsigned WIDTH = WIDTHS[k];
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic                     we;
    logic        [ADDR_W-1:0] waddr;
    logic        [ WIDTH-1:0] wdata;
    logic        [ WIDTH-1:0] wmask;
    logic                     re;
    logic        [ADDR_W-1:0] raddr;
    logic        [ WIDTH-1:0] rdata;
    logic                     finished;
    int unsigned              rng;

    assign done[k] = finished;

    bbp_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .wmask(wmask),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );

    initial begin
      logic [WIDTH-1:0] model[DEPTH];
      logic [WIDTH-1:0] expect_q;
      bit known;
      rng = SEED + k;
      finished = 1'b0;
      we = 1'b0;
      re = 1'b0;
      waddr = '0;
      raddr = '0;
      wdata = '0;
      wmask = '1;
      known = 1'b0;

      // Check the tiling the wrapper picked
      if (DEPTH * WIDTH > 4096) begin
        check(u_ram.SHAPE == SHAPES[k], $sformatf("%s picked shape %0d", NAMES[k], u_ram.SHAPE));
      end

      // Fill the RAM with whole words
      for (int index = 0; index < int'(DEPTH); index++) begin
        @(negedge clk);
        we = 1'b1;
        waddr = ADDR_W'(index);
        wdata = WIDTH'(random_word(rng));
        wmask = '1;
        model[index] = wdata;
      end

      // Mix reads, whole writes, masked writes and reads of the address being written
      for (int operation = 0; operation < int'(OPERATIONS); operation++) begin
        @(negedge clk);
        if (known) check(rdata == expect_q, $sformatf("%s read data", NAMES[k]));
        we = (next_random(rng) % 2) != 0;
        re = (next_random(rng) % 3) != 0;
        waddr = ADDR_W'(next_random(rng));
        raddr = ((next_random(rng) % 4) == 0) ? waddr : ADDR_W'(next_random(rng));
        wdata = WIDTH'(random_word(rng));
        wmask = ((next_random(rng) % 3) == 0) ? WIDTH'(random_word(rng)) : '1;
        if (re) begin
          expect_q = model[raddr];
          known = 1'b1;
        end
        if (we) model[waddr] = (wdata & wmask) | (model[waddr] & ~wmask);
      end

      // Check that the output holds without a read
      @(negedge clk);
      if (known) check(rdata == expect_q, $sformatf("%s read data", NAMES[k]));
      we = 1'b0;
      re = 1'b0;
      repeat (3) @(negedge clk);
      if (known) check(rdata == expect_q, $sformatf("%s output held", NAMES[k]));
      $display("%s: done, %0d passed, %0d failed so far", NAMES[k], passed, failed);
      finished = 1'b1;
    end
  end

  initial begin
    passed = 0;
    failed = 0;
    $display("tb_ram_macro: seed %08h", SEED);
    wait (&done);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_ram_macro failed");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #1ms;
    $fatal(1, "tb_ram_macro watchdog");
  end

endmodule
