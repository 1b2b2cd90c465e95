// FFT core testbench

module tb_acq_fft;

  localparam int unsigned POINTS = 16384;
  localparam int unsigned HALF = POINTS / 2;
  localparam int unsigned FRAMES = 5;
  localparam int unsigned POS_W = 14;
  localparam real RMS_LIMIT = 1.0;
  localparam real MAX_LIMIT = 8.0;
  localparam real MEAN_LIMIT = 0.05;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic clk;
  logic rst_n;

  // Stimulus and results
  int in_re[FRAMES][POINTS];
  int in_im[FRAMES][POINTS];
  int inverse[FRAMES];
  real expect_re[FRAMES][POINTS];
  real expect_im[FRAMES][POINTS];
  int exact_re[FRAMES][POINTS];
  int exact_im[FRAMES][POINTS];
  int one_re[FRAMES][POINTS];
  int one_im[FRAMES][POINTS];
  int two_re[FRAMES][POINTS];
  int two_im[FRAMES][POINTS];
  int one_frames;
  int two_frames;
  int passed;
  int failed;
  string work;

  // Devices under test
  logic one_ready;
  logic two_ready;
  logic [2:0] one_in_tag;
  logic [2:0] two_in_tag;
  logic [POS_W-1:0] one_position;
  logic [POS_W-1:0] two_position;
  logic signed [0:0][15:0] one_in_re;
  logic signed [0:0][15:0] one_in_im;
  logic signed [1:0][15:0] two_in_re;
  logic signed [1:0][15:0] two_in_im;
  logic [2:0] one_out_tag;
  logic [2:0] two_out_tag;
  logic [POS_W-1:0] one_out_position;
  logic [POS_W-1:0] two_out_position;
  logic signed [0:0][17:0] one_out_re;
  logic signed [0:0][17:0] one_out_im;
  logic signed [1:0][17:0] two_out_re;
  logic signed [1:0][17:0] two_out_im;
  logic start;
  logic one_feeding;
  logic two_feeding;
  int one_frame;
  int two_frame;

  bbp_acq_fft #(
      .PATHS(1)
  ) u_one (
      .clk         (clk),
      .rst_n       (rst_n),
      .ready       (one_ready),
      .in_tag      (one_in_tag),
      .in_position (one_position),
      .in_re       (one_in_re),
      .in_im       (one_in_im),
      .out_tag     (one_out_tag),
      .out_position(one_out_position),
      .out_re      (one_out_re),
      .out_im      (one_out_im)
  );

  bbp_acq_fft #(
      .PATHS(2)
  ) u_two (
      .clk         (clk),
      .rst_n       (rst_n),
      .ready       (two_ready),
      .in_tag      (two_in_tag),
      .in_position (two_position),
      .in_re       (two_in_re),
      .in_im       (two_in_im),
      .out_tag     (two_out_tag),
      .out_position(two_out_position),
      .out_re      (two_out_re),
      .out_im      (two_out_im)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  function automatic int bit_reverse(int value);
    int result = 0;
    for (int i = 0; i < POS_W; i++) begin
      result |= ((value >> i) & 1) << (POS_W - 1 - i);
    end
    return result;
  endfunction

  // Feed frames back to back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      one_position <= '0;
      two_position <= '0;
      one_feeding <= 1'b0;
      two_feeding <= 1'b0;
      one_frame <= 0;
      two_frame <= 0;
    end else begin
      one_position <= one_position + 1'b1;
      two_position <= (two_position == POS_W'(HALF - 1)) ? '0 : two_position + 1'b1;
      if (one_position == POS_W'(POINTS - 1)) begin
        if (!one_feeding && start && one_frame == 0) begin
          one_feeding <= 1'b1;
        end else if (one_feeding) begin
          one_frame   <= one_frame + 1;
          one_feeding <= (one_frame + 1 < FRAMES);
        end
      end
      if (two_position == POS_W'(HALF - 1)) begin
        if (!two_feeding && start && two_frame == 0) begin
          two_feeding <= 1'b1;
        end else if (two_feeding) begin
          two_frame   <= two_frame + 1;
          two_feeding <= (two_frame + 1 < FRAMES);
        end
      end
    end
  end

  // Swap parts for an inverse
  always_comb begin
    one_in_tag = {2'b00, one_feeding};
    two_in_tag = {2'b00, two_feeding};
    one_in_re  = '0;
    one_in_im  = '0;
    two_in_re  = '0;
    two_in_im  = '0;
    if (one_feeding) begin
      one_in_re[0] = 16'(inverse[one_frame] ? in_im[one_frame][one_position] :
                                              in_re[one_frame][one_position]);
      one_in_im[0] = 16'(inverse[one_frame] ? in_re[one_frame][one_position] :
                                              in_im[one_frame][one_position]);
    end
    if (two_feeding) begin
      for (int lane = 0; lane < 2; lane++) begin
        int index;
        index = lane * HALF + int'(two_position);
        two_in_re[lane] = 16'(inverse[two_frame] ? in_im[two_frame][index] :
                                                   in_re[two_frame][index]);
        two_in_im[lane] = 16'(inverse[two_frame] ? in_re[two_frame][index] :
                                                   in_im[two_frame][index]);
      end
    end
  end

  // Collect outputs in natural order
  always_ff @(posedge clk) begin
    if (rst_n && one_out_tag[0] && one_frames < FRAMES) begin
      int k;
      k = bit_reverse(int'(one_out_position));
      one_re[one_frames][k] <= inverse[one_frames] ? int'($signed(
          one_out_im[0]
      )) : int'($signed(
          one_out_re[0]
      ));
      one_im[one_frames][k] <= inverse[one_frames] ? int'($signed(
          one_out_re[0]
      )) : int'($signed(
          one_out_im[0]
      ));
      if (one_out_position == POS_W'(POINTS - 1)) begin
        one_frames <= one_frames + 1;
      end
    end
    if (rst_n && two_out_tag[0] && two_frames < FRAMES) begin
      for (int lane = 0; lane < 2; lane++) begin
        int k;
        k = bit_reverse(lane * HALF + int'(two_out_position));
        two_re[two_frames][k] <= inverse[two_frames] ? int'($signed(
            two_out_im[lane]
        )) : int'($signed(
            two_out_re[lane]
        ));
        two_im[two_frames][k] <= inverse[two_frames] ? int'($signed(
            two_out_re[lane]
        )) : int'($signed(
            two_out_im[lane]
        ));
      end
      if (two_out_position == POS_W'(HALF - 1)) begin
        two_frames <= two_frames + 1;
      end
    end
  end

  // Find the model script
  // It is looked up from the repository root or from a build folder below it.
  function automatic string find_model();
    string candidates[6] = '{".", "..", "../..", "../../..", "../../../..", "../../../../.."};
    string path;
    int file;
    if ($value$plusargs("acq_root=%s", path)) return {path, "/dv/units/acq/acq_model.py"};
    foreach (candidates[i]) begin
      path = {candidates[i], "/dv/units/acq/acq_model.py"};
      file = $fopen(path, "r");
      if (file != 0) begin
        $fclose(file);
        return path;
      end
    end
    $fatal(1, "cannot find dv/units/acq/acq_model.py; pass +acq_root=<repository root>");
    return "";
  endfunction

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
      $display("PASS %s", what);
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
    $fflush();
  endtask

  task automatic load_files();
    int file;
    int count;
    int frames;
    string command;
    command = $sformatf("python3 %s fft --work %s", find_model(), work);
    if ($system(command) != 0) begin
      $fatal(1, "stimulus generation failed: %s", command);
    end
    file = $fopen({work, "/fft_in.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/fft_in.txt", work);
    count = $fscanf(file, "%d", frames);
    if (count != 1 || frames != FRAMES) $fatal(1, "bad frame count");
    for (int f = 0; f < FRAMES; f++) begin
      count = $fscanf(file, "%d", inverse[f]);
      for (int n = 0; n < POINTS; n++) begin
        count = $fscanf(file, "%d %d", in_re[f][n], in_im[f][n]);
      end
    end
    $fclose(file);
    file = $fopen({work, "/fft_expect.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/fft_expect.txt", work);
    for (int f = 0; f < FRAMES; f++) begin
      for (int n = 0; n < POINTS; n++) begin
        count = $fscanf(file, "%f %f %d %d", expect_re[f][n], expect_im[f][n], exact_re[f][n],
                        exact_im[f][n]);
        if (count != 4) $fatal(1, "short expectation file");
      end
    end
    $fclose(file);
  endtask

  task automatic compare_frame(int f);
    int  mismatches = 0;
    int  differences = 0;
    real sum_sq = 0.0;
    real sum_re = 0.0;
    real sum_im = 0.0;
    real mean_re;
    real mean_im;
    bit  unbiased;
    real worst = 0.0;
    real error;
    real rms;
    for (int k = 0; k < POINTS; k++) begin
      if (one_re[f][k] != two_re[f][k] || one_im[f][k] != two_im[f][k]) begin
        mismatches++;
      end
      if (one_re[f][k] != exact_re[f][k] || one_im[f][k] != exact_im[f][k]) begin
        differences++;
      end
      sum_re += real'(one_re[f][k]) - expect_re[f][k];
      sum_im += real'(one_im[f][k]) - expect_im[f][k];
      error = real'(one_re[f][k]) - expect_re[f][k];
      sum_sq += error * error;
      if (error < 0.0) error = -error;
      if (error > worst) worst = error;
      error = real'(one_im[f][k]) - expect_im[f][k];
      sum_sq += error * error;
      if (error < 0.0) error = -error;
      if (error > worst) worst = error;
    end
    rms = $sqrt(sum_sq / real'(2 * POINTS));
    mean_re = sum_re / real'(POINTS);
    mean_im = sum_im / real'(POINTS);
    $display("frame %0d (%s): one/two path mismatches %0d, bit-exact model differences %0d", f,
             inverse[f] ? "inverse" : "forward", mismatches, differences);
    $display("frame %0d: error rms %.3f max %.3f LSB, mean %.4f %.4f LSB", f, rms, worst, mean_re,
             mean_im);
    check(mismatches == 0, $sformatf("frame %0d one and two paths bit identical", f));
    check(differences == 0, $sformatf("frame %0d equal to the bit-exact model", f));
    unbiased = (mean_re <= MEAN_LIMIT) && (mean_re >= -MEAN_LIMIT) && (mean_im <= MEAN_LIMIT) &&
        (mean_im >= -MEAN_LIMIT);
    check(unbiased, $sformatf("frame %0d mean error within %.2f LSB of NumPy", f, MEAN_LIMIT));
    check(rms <= RMS_LIMIT && worst <= MAX_LIMIT, $sformatf(
          "frame %0d within %.1f LSB rms and %.1f LSB max of NumPy", f, RMS_LIMIT, MAX_LIMIT));
  endtask

  initial begin
    passed = 0;
    failed = 0;
    one_frames = 0;
    two_frames = 0;
    start = 1'b0;
    if (!$value$plusargs("acq_work=%s", work)) work = "build/acq/fft";
    load_files();
    $display("loaded %0d frames", FRAMES);
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait (one_ready && two_ready);
    $display("pipelines ready at %0t", $time);
    @(posedge clk);
    start = 1'b1;
    fork
      begin
        wait (one_frames == FRAMES && two_frames == FRAMES);
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $display("FAIL watchdog: one path %0d frames, two paths %0d frames", one_frames,
                 two_frames);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog");
      end
    join_any
    disable fork;
    $display("all frames collected at %0t", $time);
    for (int f = 0; f < FRAMES; f++) begin
      compare_frame(f);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "FFT test failed");
    $finish;
  end

endmodule
