// Acquisition input mixer and resampler

module bbp_acq_front
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_BANDS = 3
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic        [   BAND_W-1:0] band,
    input  logic        [         31:0] center_fcw,
    input  logic        [          3:0] requant_shift,
    input  logic                        arm,
    input  logic                        fe_valid,
    input  sample_t     [NUM_BANDS-1:0] fe_sample,
    output logic                        started,
    output logic        [   TIME_W-1:0] start_index,
    output logic        [         12:0] start_phase,
    output logic                        out_valid,
    output logic signed [          3:0] out_re,
    output logic signed [          3:0] out_im
);

  localparam logic [12:0] RATE_UP = 13'd512;
  localparam logic [12:0] RATE_DOWN = 13'd5115;
  localparam int unsigned PRODUCT_W = 9;
  localparam int unsigned MIX_W = 10;
  localparam int unsigned ACCUM_W = 14;
  localparam int unsigned ROUNDED_W = ACCUM_W + 1;
  localparam int signed LEVEL_MAX = 7;

  logic [TIME_W-1:0] sample_index;
  logic [31:0] mixer_phase;
  logic [12:0] resample_phase;
  logic [13:0] phase_sum;
  logic integration_start;
  logic capturing;
  logic take;
  sample_t picked;

  logic s0_valid;
  logic s0_dump;
  logic s0_capture;
  logic [5:0] s0_phase;
  logic signed [SAMPLE_W-1:0] s0_i;
  logic signed [SAMPLE_W-1:0] s0_q;
  logic s1_valid;
  logic s1_dump;
  logic s1_capture;
  logic signed [SAMPLE_W-1:0] s1_i;
  logic signed [SAMPLE_W-1:0] s1_q;
  logic signed [5:0] cosine;
  logic signed [5:0] sine;
  logic s2_valid;
  logic s2_dump;
  logic s2_capture;
  logic signed [PRODUCT_W-1:0] product_ic;
  logic signed [PRODUCT_W-1:0] product_qs;
  logic signed [PRODUCT_W-1:0] product_qc;
  logic signed [PRODUCT_W-1:0] product_is;
  logic s3_valid;
  logic s3_dump;
  logic s3_capture;
  logic signed [MIX_W-1:0] mixed_re;
  logic signed [MIX_W-1:0] mixed_im;
  logic fresh;
  logic signed [ACCUM_W-1:0] acc_re;
  logic signed [ACCUM_W-1:0] acc_im;
  logic signed [ACCUM_W-1:0] next_re;
  logic signed [ACCUM_W-1:0] next_im;
  logic s4_valid;
  logic signed [ACCUM_W-1:0] dump_re;
  logic signed [ACCUM_W-1:0] dump_im;
  logic s5_valid;
  logic signed [ROUNDED_W-1:0] scaled_re;
  logic signed [ROUNDED_W-1:0] scaled_im;
  logic signed [ROUNDED_W-1:0] rounded_re;
  logic signed [ROUNDED_W-1:0] rounded_im;

  // Pick the band
  assign picked = fe_sample[band];
  assign phase_sum = {1'b0, resample_phase} + {1'b0, RATE_UP};
  assign take = arm && !capturing && integration_start;

  // Step the mixer and the 512/5115 resampler phase per input sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_index <= '0;
      mixer_phase <= '0;
      resample_phase <= '0;
      integration_start <= 1'b1;
      capturing <= 1'b0;
      started <= 1'b0;
      start_index <= '0;
      start_phase <= '0;
      s0_valid <= 1'b0;
    end else begin
      s0_valid <= fe_valid;
      started  <= 1'b0;
      if (!arm) begin
        capturing <= 1'b0;
      end
      if (fe_valid) begin
        sample_index <= sample_index + 1'b1;
        mixer_phase  <= take ? center_fcw : mixer_phase + center_fcw;
        if (phase_sum >= {1'b0, RATE_DOWN}) begin
          resample_phase <= 13'(phase_sum - {1'b0, RATE_DOWN});
          integration_start <= 1'b1;
        end else begin
          resample_phase <= phase_sum[12:0];
          integration_start <= 1'b0;
        end
        if (take) begin
          capturing <= 1'b1;
          started <= 1'b1;
          start_index <= sample_index;
          start_phase <= resample_phase;
        end
      end
    end
  end

  // Latch the sample, restarting the mixer at phase 0 with the first sample of the snapshot
  always_ff @(posedge clk) begin
    s0_i <= picked.i;
    s0_q <= picked.q;
    s0_dump <= phase_sum >= {1'b0, RATE_DOWN};
    s0_capture <= take || (capturing && arm);
    s0_phase <= (fe_valid && take) ? '0 : mixer_phase[31:26];
  end

  // Look up cos and sin of the mixer phase
  bbp_acq_mixer_rom u_mixer (
      .clk   (clk),
      .phase (s0_phase),
      .cosine(cosine),
      .sine  (sine)
  );

  // Delay the flags to the product
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s1_valid <= s0_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
    end
    s1_i <= s0_i;
    s1_q <= s0_q;
    s1_dump <= s0_dump;
    s1_capture <= s0_capture;
    s2_dump <= s1_dump;
    s2_capture <= s1_capture;
    s3_dump <= s2_dump;
    s3_capture <= s2_capture;
  end

  // Multiply by exp(-j phase)
  always_ff @(posedge clk) begin
    product_ic <= s1_i * cosine;
    product_qs <= s1_q * sine;
    product_qc <= s1_q * cosine;
    product_is <= s1_i * sine;
  end

  // Add the cross products
  always_ff @(posedge clk) begin
    mixed_re <= MIX_W'(product_ic) + MIX_W'(product_qs);
    mixed_im <= MIX_W'(product_qc) - MIX_W'(product_is);
  end

  // Integrate and dump
  assign next_re = (fresh ? '0 : acc_re) + ACCUM_W'(mixed_re);
  assign next_im = (fresh ? '0 : acc_im) + ACCUM_W'(mixed_im);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh <= 1'b1;
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid && s3_dump && s3_capture;
      if (s3_valid) begin
        fresh <= s3_dump;
      end
    end
    if (s3_valid) begin
      acc_re <= next_re;
      acc_im <= next_im;
    end
    dump_re <= next_re;
    dump_im <= next_im;
  end

  // Requantize with round half up and saturation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      s5_valid  <= s4_valid;
      out_valid <= s5_valid;
    end
    if (requant_shift == 4'd0) begin
      scaled_re <= ROUNDED_W'(dump_re) <<< 1;
      scaled_im <= ROUNDED_W'(dump_im) <<< 1;
    end else begin
      scaled_re <= ROUNDED_W'(dump_re) >>> (requant_shift - 4'd1);
      scaled_im <= ROUNDED_W'(dump_im) >>> (requant_shift - 4'd1);
    end
  end

  assign rounded_re = (scaled_re + ROUNDED_W'(1)) >>> 1;
  assign rounded_im = (scaled_im + ROUNDED_W'(1)) >>> 1;

  always_ff @(posedge clk) begin
    out_re <= rounded_re > ROUNDED_W'(LEVEL_MAX) ? 4'(LEVEL_MAX) :
        rounded_re < -ROUNDED_W'(LEVEL_MAX) ? -4'(LEVEL_MAX) : 4'(rounded_re);
    out_im <= rounded_im > ROUNDED_W'(LEVEL_MAX) ? 4'(LEVEL_MAX) :
        rounded_im < -ROUNDED_W'(LEVEL_MAX) ? -4'(LEVEL_MAX) : 4'(rounded_im);
  end

endmodule
