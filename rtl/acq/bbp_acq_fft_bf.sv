// Radix-2 delay feedback butterfly

module bbp_acq_fft_bf #(
    parameter int unsigned DELAY   = 8192,
    parameter bit          ROTATE  = 1'b0,
    parameter int unsigned DATA_W  = 18,
    parameter int unsigned TAG_W   = 3,
    parameter int unsigned POS_W   = 14,
    parameter int unsigned FRAME_W = 14
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic signed [DATA_W-1:0] in_re,
    input  logic signed [DATA_W-1:0] in_im,
    input  logic        [ TAG_W-1:0] in_tag,
    input  logic        [ POS_W-1:0] in_position,
    output logic signed [DATA_W-1:0] out_re,
    output logic signed [DATA_W-1:0] out_im,
    output logic        [ TAG_W-1:0] out_tag,
    output logic        [ POS_W-1:0] out_position
);

  localparam int unsigned SPAN_BIT = $clog2(DELAY);
  localparam int unsigned ENTRY_W = 2 * DATA_W + TAG_W;
  localparam int unsigned SUM_W = DATA_W + 1;

  logic butterfly;
  logic minus_j;
  logic signed [DATA_W-1:0] held_re;
  logic signed [DATA_W-1:0] held_im;
  logic [TAG_W-1:0] held_tag;
  logic signed [DATA_W-1:0] feed_re;
  logic signed [DATA_W-1:0] feed_im;
  logic [TAG_W-1:0] feed_tag;
  logic signed [SUM_W-1:0] b_re;
  logic signed [SUM_W-1:0] b_im;
  logic [1:0] low_sum_re;
  logic [1:0] low_sum_im;
  logic [1:0] low_diff_re;
  logic [1:0] low_diff_im;
  // Drop bit 0 of each rounded sum
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;
  logic signed [SUM_W-1:0] diff_re;
  logic signed [SUM_W-1:0] diff_im;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode the frame position
  assign butterfly = in_position[SPAN_BIT];

  if (ROTATE) begin : g_rotate
    assign minus_j = in_position[SPAN_BIT+1];
  end else begin : g_plain
    assign minus_j = 1'b0;
  end

  // Multiply the second input by -j where the stage asks for it
  assign b_re = minus_j ? SUM_W'(in_im) : SUM_W'(in_re);
  assign b_im = minus_j ? -SUM_W'(in_re) : SUM_W'(in_im);

  // Halve with round half to even, taking the carry in from the two low bits alone to avoid a
  // second adder
  assign low_sum_re = held_re[1:0] + b_re[1:0];
  assign low_sum_im = held_im[1:0] + b_im[1:0];
  assign low_diff_re = held_re[1:0] - b_re[1:0];
  assign low_diff_im = held_im[1:0] - b_im[1:0];
  assign sum_re = SUM_W'(held_re) + b_re + SUM_W'(&low_sum_re);
  assign sum_im = SUM_W'(held_im) + b_im + SUM_W'(&low_sum_im);
  assign diff_re = SUM_W'(held_re) - b_re + SUM_W'(&low_diff_re);
  assign diff_im = SUM_W'(held_im) - b_im + SUM_W'(&low_diff_im);

  // Register the feedback and the output
  always_ff @(posedge clk) begin
    if (butterfly) begin
      feed_re <= diff_re[SUM_W-1:1];
      feed_im <= diff_im[SUM_W-1:1];
      out_re  <= sum_re[SUM_W-1:1];
      out_im  <= sum_im[SUM_W-1:1];
      out_tag <= in_tag;
    end else begin
      feed_re <= in_re;
      feed_im <= in_im;
      out_re  <= held_re;
      out_im  <= held_im;
      out_tag <= held_tag;
    end
    feed_tag <= in_tag;
    out_position <= in_position;
    out_position[FRAME_W-1:0] <= in_position[FRAME_W-1:0] - FRAME_W'(DELAY);
  end

  // Close the loop through DELAY - 1 more cycles
  bbp_acq_delay #(
      .LENGTH(DELAY - 1),
      .WIDTH (ENTRY_W)
  ) u_line (
      .clk  (clk),
      .rst_n(rst_n),
      .din  ({feed_tag, feed_im, feed_re}),
      .dout ({held_tag, held_im, held_re})
  );

endmodule
