// One delay feedback path after the first butterfly

module bbp_acq_fft_path #(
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

  localparam int unsigned STAGES = POS_W;

  logic signed [STAGES-1:0][DATA_W-1:0] stage_re;
  logic signed [STAGES-1:0][DATA_W-1:0] stage_im;
  logic [STAGES-1:0][TAG_W-1:0] stage_tag;
  logic [STAGES-1:0][POS_W-1:0] stage_position;

  // Feed the first stage
  assign stage_re[0] = in_re;
  assign stage_im[0] = in_im;
  assign stage_tag[0] = in_tag;
  assign stage_position[0] = in_position;

  // Chain stages 1 to 13, a twiddle after every second one
  for (genvar s = 1; s < STAGES; s++) begin : g_stage
    logic signed [DATA_W-1:0] bf_re;
    logic signed [DATA_W-1:0] bf_im;
    logic [TAG_W-1:0] bf_tag;
    logic [POS_W-1:0] bf_position;

    bbp_acq_fft_bf #(
        .DELAY  (1 << (STAGES - 1 - s)),
        .ROTATE (s % 2 == 1),
        .DATA_W (DATA_W),
        .TAG_W  (TAG_W),
        .POS_W  (POS_W),
        .FRAME_W(FRAME_W)
    ) u_bf (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_re       ($signed(stage_re[s-1])),
        .in_im       ($signed(stage_im[s-1])),
        .in_tag      (stage_tag[s-1]),
        .in_position (stage_position[s-1]),
        .out_re      (bf_re),
        .out_im      (bf_im),
        .out_tag     (bf_tag),
        .out_position(bf_position)
    );

    if ((s % 2 == 1) && (s < STAGES - 1)) begin : g_twiddle
      logic signed [DATA_W-1:0] rot_re;
      logic signed [DATA_W-1:0] rot_im;

      bbp_acq_fft_rotate #(
          .PAIR  ((s - 1) / 2),
          .DATA_W(DATA_W),
          .TAG_W (TAG_W),
          .POS_W (POS_W)
      ) u_rotate (
          .clk         (clk),
          .in_re       (bf_re),
          .in_im       (bf_im),
          .in_tag      (bf_tag),
          .in_position (bf_position),
          .out_re      (rot_re),
          .out_im      (rot_im),
          .out_tag     (stage_tag[s]),
          .out_position(stage_position[s])
      );

      assign stage_re[s] = rot_re;
      assign stage_im[s] = rot_im;
    end else begin : g_direct
      assign stage_re[s] = bf_re;
      assign stage_im[s] = bf_im;
      assign stage_tag[s] = bf_tag;
      assign stage_position[s] = bf_position;
    end
  end

  // Take the last stage
  assign out_re = stage_re[STAGES-1];
  assign out_im = stage_im[STAGES-1];
  assign out_tag = stage_tag[STAGES-1];
  assign out_position = stage_position[STAGES-1];

endmodule
