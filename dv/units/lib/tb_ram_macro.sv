// Macro RAM wrapper testbench

module tb_ram_macro;

  localparam int unsigned SEED = 32'h0b1b_0002;
  localparam int unsigned OPERATIONS = 3000;
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Shapes under test
  localparam int unsigned CONFIGS = 4;
  localparam int unsigned DEPTHS[CONFIGS] = '{64, 256, 64, 32};
  localparam int unsigned WIDTHS[CONFIGS] = '{12, 100, 120, 130};
  localparam int unsigned SHAPES[CONFIGS] = '{0, 0, 1, 2};
  localparam string NAMES[CONFIGS] = '{
      "flops 64x12",
      "macros 128x64 for 256x100",
      "macros 64x64 for 64x120",
      "macros 32x46 for 32x130"
  };

  logic                      clk;
  logic                      start = 1'b0;
  logic        [CONFIGS-1:0] shape_ok;
  int unsigned               passed;
  int unsigned               failed;
  logic        [CONFIGS-1:0] finished;
  int unsigned               bench_passed [CONFIGS];
  int unsigned               bench_failed [CONFIGS];

  initial begin
    clk = 1'b0;
    forever #1.3575ns clk = !clk;
  end

  // Run every configuration
  for (genvar k = 0; k < CONFIGS; k++) begin : g_config
    tb_ram_1r1w_bench #(
        .DEPTH     (DEPTHS[k]),
        .WIDTH     (WIDTHS[k]),
        .SEED      (SEED + k),
        .OPERATIONS(OPERATIONS),
        .NAME      (NAMES[k])
    ) u_bench (
        .clk     (clk),
        .start   (start),
        .finished(finished[k]),
        .passed  (bench_passed[k]),
        .failed  (bench_failed[k])
    );

    // Check the tiling
    assign shape_ok[k] = (u_bench.u_ram.SHAPE == SHAPES[k]);
  end

  initial begin
    passed = 0;
    failed = 0;
    $display("tb_ram_macro: seed %08h", SEED);
    #10ns;
    start = 1'b1;
    wait (&finished);
    for (int k = 0; k < int'(CONFIGS); k++) begin
      passed += bench_passed[k];
      failed += bench_failed[k];
      if (DEPTHS[k] * WIDTHS[k] > FLOP_MAX_BITS) begin
        if (shape_ok[k]) begin
          passed++;
        end else begin
          failed++;
          $display("FAIL: %s tiled with another shape", NAMES[k]);
        end
      end
    end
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
