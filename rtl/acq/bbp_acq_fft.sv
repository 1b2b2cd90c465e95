// 16,384-point radix-2^2 delay feedback FFT

module bbp_acq_fft #(
    parameter  int unsigned PATHS  = 2,
    parameter  int unsigned IN_W   = 16,
    parameter  int unsigned DATA_W = 18,
    parameter  int unsigned TAG_W  = 3,
    localparam int unsigned POS_W  = 14
) (
    input  logic                                clk,
    input  logic                                rst_n,
    output logic                                ready,
    input  logic        [TAG_W-1:0]             in_tag,
    input  logic        [POS_W-1:0]             in_position,
    input  logic signed [PATHS-1:0][  IN_W-1:0] in_re,
    input  logic signed [PATHS-1:0][  IN_W-1:0] in_im,
    output logic        [TAG_W-1:0]             out_tag,
    output logic        [POS_W-1:0]             out_position,
    output logic signed [PATHS-1:0][DATA_W-1:0] out_re,
    output logic signed [PATHS-1:0][DATA_W-1:0] out_im
);

  localparam int unsigned HALF = 1 << (POS_W - 1);
  localparam int unsigned SUM_W = DATA_W + 1;
  localparam int unsigned WARM_W = POS_W + 2;

  logic signed [PATHS-1:0][DATA_W-1:0] first_re;
  logic signed [PATHS-1:0][DATA_W-1:0] first_im;
  logic [PATHS-1:0][TAG_W-1:0] first_tag;
  logic [PATHS-1:0][POS_W-1:0] first_position;
  // Read only path 0. Every path carries the same tag, and the positions differ in the path bit.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PATHS-1:0][TAG_W-1:0] path_tag;
  logic [PATHS-1:0][POS_W-1:0] path_position;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WARM_W-1:0] warm_count;
  logic fft_rst_n;

  // Retime the reset once, so that its fan-out over the delay lines starts from a local register
  always_ff @(posedge clk) begin
    fft_rst_n <= rst_n;
  end

  // Count out the pipeline after reset
  always_ff @(posedge clk) begin
    if (!fft_rst_n) begin
      warm_count <= '0;
    end else if (!warm_count[WARM_W-1]) begin
      warm_count <= warm_count + 1'b1;
    end
  end

  assign ready = warm_count[WARM_W-1];

  // Align frames to in_position. The feeder advances it by one every cycle whether or not a frame
  // is present, and invalid slots run through the pipeline with tag bit 0 low.
  if (PATHS == 1) begin : g_one
    // Run the first stage as a delay feedback butterfly over x[t - 8192] and x[t]
    bbp_acq_fft_bf #(
        .DELAY (HALF),
        .ROTATE(1'b0),
        .DATA_W(DATA_W),
        .TAG_W (TAG_W),
        .POS_W (POS_W)
    ) u_first (
        .clk         (clk),
        .rst_n       (fft_rst_n),
        .in_re       (DATA_W'($signed(in_re[0]))),
        .in_im       (DATA_W'($signed(in_im[0]))),
        .in_tag      (in_tag),
        .in_position (in_position),
        .out_re      (first_re[0]),
        .out_im      (first_im[0]),
        .out_tag     (first_tag[0]),
        .out_position(first_position[0])
    );
  end else begin : g_two
    // Drop the rounding bit of each sum
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [SUM_W-1:0] sum_re;
    logic signed [SUM_W-1:0] sum_im;
    logic signed [SUM_W-1:0] diff_re;
    logic signed [SUM_W-1:0] diff_im;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [1:0] low_sum_re;
    logic [1:0] low_sum_im;
    logic [1:0] low_diff_re;
    logic [1:0] low_diff_im;
    // Leave in_position[13] unused, because each path sets its own bit 13
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_position;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_position = in_position[POS_W-1];

    // Run the first stage feed forward over x[t] and x[t + 8192], halved with round half to even
    assign low_sum_re = in_re[0][1:0] + in_re[1][1:0];
    assign low_sum_im = in_im[0][1:0] + in_im[1][1:0];
    assign low_diff_re = in_re[0][1:0] - in_re[1][1:0];
    assign low_diff_im = in_im[0][1:0] - in_im[1][1:0];
    assign sum_re = SUM_W'($signed(in_re[0])) + SUM_W'($signed(in_re[1])) + SUM_W'(&low_sum_re);
    assign sum_im = SUM_W'($signed(in_im[0])) + SUM_W'($signed(in_im[1])) + SUM_W'(&low_sum_im);
    assign diff_re = SUM_W'($signed(in_re[0])) - SUM_W'($signed(in_re[1])) + SUM_W'(&low_diff_re);
    assign diff_im = SUM_W'($signed(in_im[0])) - SUM_W'($signed(in_im[1])) + SUM_W'(&low_diff_im);

    always_ff @(posedge clk) begin
      first_re[0] <= DATA_W'(sum_re[SUM_W-1:1]);
      first_im[0] <= DATA_W'(sum_im[SUM_W-1:1]);
      first_re[1] <= DATA_W'(diff_re[SUM_W-1:1]);
      first_im[1] <= DATA_W'(diff_im[SUM_W-1:1]);
      first_tag[0] <= in_tag;
      first_tag[1] <= in_tag;
      first_position[0] <= {1'b0, in_position[POS_W-2:0]};
      first_position[1] <= {1'b1, in_position[POS_W-2:0]};
    end
  end

  // Run the remaining stages per path
  for (genvar p = 0; p < PATHS; p++) begin : g_path
    // Two paths each run frames of 8,192 slots, so position bit 13 names the path
    bbp_acq_fft_path #(
        .DATA_W (DATA_W),
        .TAG_W  (TAG_W),
        .POS_W  (POS_W),
        .FRAME_W(POS_W + 1 - PATHS)
    ) u_path (
        .clk         (clk),
        .rst_n       (fft_rst_n),
        .in_re       ($signed(first_re[p])),
        .in_im       ($signed(first_im[p])),
        .in_tag      (first_tag[p]),
        .in_position (first_position[p]),
        .out_re      (out_re[p]),
        .out_im      (out_im[p]),
        .out_tag     (path_tag[p]),
        .out_position(path_position[p])
    );
  end

  // Report slot t from path 0. Slot t + 8192 comes out on path 1 in the same cycle.
  assign out_tag = ready ? path_tag[0] : '0;
  assign out_position = path_position[0];

endmodule
