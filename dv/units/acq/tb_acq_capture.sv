// Acquisition capture buffer testbench

module tb_acq_capture;

  localparam int unsigned SEED = 32'h0CA9_7001;
  localparam int unsigned POS_W = 14;
  localparam int unsigned BLOCK = 1 << POS_W;
  localparam int unsigned HALF = BLOCK / 2;
  localparam int unsigned IN_W = 18;
  localparam int unsigned SCALE = 13;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always #1 clk = ~clk;

  // Drive both forms from one stimulus
  logic in_valid;
  logic signed [3:0] in_re;
  logic signed [3:0] in_im;
  logic feed_one;
  logic feed_two;
  logic [POS_W-1:0] position_one;
  logic [POS_W-1:0] position_two;
  bit slow = 1'b0;

  logic [2:0] blocks_one;
  logic [2:0] tag_one;
  logic [POS_W-1:0] feed_position_one;
  logic signed [0:0][IN_W-1:0] re_one;
  logic signed [0:0][IN_W-1:0] im_one;

  logic [2:0] blocks_two;
  logic [2:0] tag_two;
  logic [POS_W-1:0] feed_position_two;
  logic signed [1:0][IN_W-1:0] re_two;
  logic signed [1:0][IN_W-1:0] im_two;

  bbp_acq_capture #(
      .PATHS(1)
  ) u_one (
      .clk           (clk),
      .rst_n         (rst_n),
      .restart       (1'b0),
      .in_valid      (in_valid),
      .in_re         (in_re),
      .in_im         (in_im),
      .blocks_written(blocks_one),
      .feed_active   (feed_one),
      .position      (position_one),
      .feed_tag      (tag_one),
      .feed_position (feed_position_one),
      .feed_re       (re_one),
      .feed_im       (im_one)
  );

  bbp_acq_capture #(
      .PATHS(2)
  ) u_two (
      .clk           (clk),
      .rst_n         (rst_n),
      .restart       (1'b0),
      .in_valid      (in_valid),
      .in_re         (in_re),
      .in_im         (in_im),
      .blocks_written(blocks_two),
      .feed_active   (feed_two),
      .position      (position_two),
      .feed_tag      (tag_two),
      .feed_position (feed_position_two),
      .feed_re       (re_two),
      .feed_im       (im_two)
  );

  logic signed [3:0] sample_re[2*BLOCK];
  logic signed [3:0] sample_im[2*BLOCK];
  int unsigned written = 0;
  bit writing = 1'b0;

  function automatic logic signed [IN_W-1:0] scaled(logic signed [3:0] value);
    return IN_W'(value) <<< SCALE;
  endfunction

  // Compare one fed point
  task automatic check_point(string form, int unsigned index, logic signed [IN_W-1:0] re,
                             logic signed [IN_W-1:0] im);
    if (re === scaled(sample_re[index]) && im === scaled(sample_im[index])) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) begin
        $display("capture: FAIL %s point %0d: got %0d,%0d expected %0d,%0d", form, index, re, im,
                 scaled(sample_re[index]), scaled(sample_im[index]));
      end
    end
  endtask

  // Write with random gaps
  always @(posedge clk) begin
    if (!rst_n || !writing || written >= 2 * BLOCK) begin
      in_valid <= 1'b0;
    end else if (slow ? ($urandom_range(0, 9) == 0) : ($urandom_range(0, 3) != 0)) begin
      in_valid <= 1'b1;
      in_re <= sample_re[written];
      in_im <= sample_im[written];
      written <= written + 1;
    end else begin
      in_valid <= 1'b0;
    end
  end

  // Check every fed point of both forms
  always @(posedge clk) begin
    if (rst_n && tag_one[0]) begin
      check_point("one path", int'(feed_position_one), re_one[0], im_one[0]);
    end
    if (rst_n && tag_two[0]) begin
      check_point("two paths low", int'(feed_position_two), re_two[0], im_two[0]);
      check_point("two paths high", int'(feed_position_two) + HALF, re_two[1], im_two[1]);
    end
  end

  initial begin
    void'($urandom(SEED));
    for (int k = 0; k < 2 * BLOCK; k++) begin
      sample_re[k] = 4'($urandom_range(0, 14)) - 4'sd7;
      sample_im[k] = 4'($urandom_range(0, 14)) - 4'sd7;
    end
    rst_n = 1'b0;
    feed_one = 1'b0;
    feed_two = 1'b0;
    position_one = '0;
    position_two = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Fill the first block
    $display("capture: writing block 0 (seed 0x%08x)", SEED);
    writing = 1'b1;
    wait (blocks_one == 3'd1 && blocks_two == 3'd1);

    // Read back both forms
    $display("capture: reading block 0 in both forms while block 1 is written");
    slow = 1'b1;
    for (int unsigned p = 0; p < BLOCK; p++) begin
      @(posedge clk);
      feed_one <= 1'b1;
      position_one <= POS_W'(p);
      feed_two <= (p < HALF);
      position_two <= POS_W'(p % HALF);
    end
    @(posedge clk);
    feed_one <= 1'b0;
    feed_two <= 1'b0;
    repeat (4) @(posedge clk);

    // Fail a silent feed
    if (passed + failed != 2 * BLOCK) begin
      $display("capture: FAIL %0d points checked, expected %0d", passed + failed, 2 * BLOCK);
      failed++;
    end
    $display("capture: %0d passed, %0d failed", passed, failed);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "capture: failed");
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #2_000_000;
    $display("capture: FAIL watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "capture: watchdog");
  end

endmodule
