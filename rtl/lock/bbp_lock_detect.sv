// C/N0 estimator and lock detectors

module bbp_lock_detect
  import bbp_pkg::*;
  import bbp_lock_pkg::*;
(
    input logic        clk,
    input logic        accept,
    input lock_state_e state,

    // estimator fields of the update
    input logic signed [LOOP_PHASE_W-1:0] phase,
    input logic signed [LOOP_PHASE_W-1:0] dphase,
    input logic                           dphase_valid,
    input logic        [  LOOP_MAG_W-1:0] mag_prompt,
    input logic        [  LOOP_MAG_W-1:0] mag_noise,
    input logic        [             3:0] avg_shift,
    input logic signed [       CN0_W-1:0] cn0_offset,
    input logic        [       CN0_W-1:0] cn0_threshold,
    input logic        [       PLI_W-1:0] pli_threshold,
    input logic        [LOOP_PHASE_W-1:0] slip_threshold,

    bbp_lock_est_if.detect estimate
);

  localparam int unsigned MUL_W = 18;
  localparam int unsigned POWER_W = 2 * MUL_W;
  localparam int unsigned LOG_W = 16;
  localparam int unsigned EXP_W = 6;
  // Scale the noise mean to RMS by sqrt(4/pi) in Q14, and octaves to decibels by 3.01 in Q8
  localparam logic [MUL_W-1:0] NOISE_RMS_Q14 = 18'd18487;
  localparam logic [MUL_W-1:0] DB_PER_OCTAVE = 18'd771;

  // Latched update
  logic signed [LOOP_PHASE_W-1:0] in_phase;
  logic signed [LOOP_PHASE_W-1:0] in_dphase;
  logic                           in_dphase_valid;
  logic        [  LOOP_MAG_W-1:0] in_mag_prompt;
  logic        [  LOOP_MAG_W-1:0] in_mag_noise;
  logic        [             3:0] in_avg_shift;
  logic signed [       CN0_W-1:0] in_cn0_offset;
  logic        [       CN0_W-1:0] in_cn0_threshold;
  logic        [       PLI_W-1:0] in_pli_threshold;
  logic        [LOOP_PHASE_W-1:0] in_slip_threshold;

  lock_avg_t                      average;
  logic        [       CN0_W-1:0] cn0;
  logic        [       PLI_W-1:0] pli;
  logic                           phase_lock;
  logic                           code_lock;
  logic                           slip_now;
  logic                           first;
  logic signed [         AVG_W:0] diff_prompt;
  logic signed [         AVG_W:0] diff_noise;
  logic signed [      AVG_PH_W:0] diff_phase;
  logic        [       AVG_W-1:0] peak;
  logic        [       EXP_W-1:0] norm_shift;
  logic        [       MUL_W-1:0] amp_prompt;
  logic        [       MUL_W-1:0] amp_noise;
  logic signed [       MUL_W-1:0] mul_x;
  logic signed [       MUL_W-1:0] mul_y;
  logic signed [     POWER_W-1:0] product;
  logic        [     POWER_W-1:0] power_prompt;
  logic        [     POWER_W-1:0] power_noise;
  logic signed [       POWER_W:0] power_diff;
  logic        [       EXP_W-1:0] exp_diff;
  logic        [       EXP_W-1:0] exp_noise;
  logic signed [       LOG_W-1:0] log_diff;
  logic signed [       LOG_W-1:0] log_noise;
  logic signed [       LOG_W-1:0] snr;
  logic signed [       POWER_W:0] cn0_wide;
  logic        [  LOOP_PHASE_W:0] abs_phase;
  logic        [  LOOP_PHASE_W:0] abs_dphase;

  function automatic logic [EXP_W-1:0] bit_length(input logic [AVG_W-1:0] value);
    logic [EXP_W-1:0] length;
    length = '0;
    for (int index = 0; index < AVG_W; index++) begin
      if (value[index]) begin
        length = EXP_W'(index + 1);
      end
    end
    return length;
  endfunction

  function automatic logic [7:0] log_fraction(input logic [4:0] index);
    unique case (index)
      5'd0: return 8'd0;
      5'd1: return 8'd11;
      5'd2: return 8'd22;
      5'd3: return 8'd33;
      5'd4: return 8'd44;
      5'd5: return 8'd54;
      5'd6: return 8'd63;
      5'd7: return 8'd73;
      5'd8: return 8'd82;
      5'd9: return 8'd92;
      5'd10: return 8'd100;
      5'd11: return 8'd109;
      5'd12: return 8'd118;
      5'd13: return 8'd126;
      5'd14: return 8'd134;
      5'd15: return 8'd142;
      5'd16: return 8'd150;
      5'd17: return 8'd157;
      5'd18: return 8'd165;
      5'd19: return 8'd172;
      5'd20: return 8'd179;
      5'd21: return 8'd186;
      5'd22: return 8'd193;
      5'd23: return 8'd200;
      5'd24: return 8'd207;
      5'd25: return 8'd213;
      5'd26: return 8'd220;
      5'd27: return 8'd226;
      5'd28: return 8'd232;
      5'd29: return 8'd238;
      5'd30: return 8'd244;
      default: return 8'd250;
    endcase
  endfunction

  // Take the log of a positive power with its leading-one position
  function automatic logic signed [LOG_W-1:0] log2_q8(input logic [POWER_W-1:0] value,
                                                      input logic [EXP_W-1:0] exponent);
    logic [4:0] aligned;
    if (exponent >= EXP_W'(5)) begin
      aligned = 5'(value >> (exponent - EXP_W'(5)));
    end else begin
      aligned = 5'(value << (EXP_W'(5) - exponent));
    end
    return LOG_W'({exponent, 8'd0}) + LOG_W'(log_fraction(aligned[4:0]));
  endfunction

  // Latch the estimator fields
  always_ff @(posedge clk) begin
    if (accept) begin
      in_phase <= phase;
      in_dphase <= dphase;
      in_dphase_valid <= dphase_valid;
      in_mag_prompt <= mag_prompt;
      in_mag_noise <= mag_noise;
      in_avg_shift <= avg_shift;
      in_cn0_offset <= cn0_offset;
      in_cn0_threshold <= cn0_threshold;
      in_pli_threshold <= pli_threshold;
      in_slip_threshold <= slip_threshold;
    end
  end

  // Multiply, one product per cycle
  always_ff @(posedge clk) begin
    product <= mul_x * mul_y;
  end

  // Select the operands
  always_ff @(posedge clk) begin
    mul_x <= '0;
    mul_y <= '0;
    unique case (state)
      L_MUL_NOISE: begin
        mul_x <= $signed(amp_noise);
        mul_y <= $signed(NOISE_RMS_Q14);
      end
      L_MUL_PROMPT: begin
        mul_x <= $signed(amp_prompt);
        mul_y <= $signed(amp_prompt);
      end
      L_POWER_PROMPT: begin
        mul_x <= $signed(amp_noise);
        mul_y <= $signed(amp_noise);
      end
      L_MUL_SNR: begin
        mul_x <= MUL_W'(snr);
        mul_y <= $signed(DB_PER_OCTAVE);
      end
      default: ;
    endcase
  end

  // Take the phase magnitudes
  assign abs_phase = in_phase[LOOP_PHASE_W-1] ? (LOOP_PHASE_W + 1)'(-in_phase) :
      (LOOP_PHASE_W + 1)'(in_phase);
  assign abs_dphase = in_dphase[LOOP_PHASE_W-1] ? (LOOP_PHASE_W + 1)'(-in_dphase) :
      (LOOP_PHASE_W + 1)'(in_dphase);

  // Run the estimator datapath
  always_ff @(posedge clk) begin
    unique case (state)
      L_LOAD: begin
        average <= estimate.loaded;
        first   <= !estimate.loaded_valid;
      end
      L_DIFF: begin
        diff_prompt <= $signed({1'b0, in_mag_prompt, 4'd0}) - $signed({1'b0, average.prompt});
        diff_noise  <= $signed({1'b0, in_mag_noise, 4'd0}) - $signed({1'b0, average.noise});
        diff_phase  <= $signed({1'b0, abs_phase, 4'd0}) - $signed({1'b0, average.phase});
      end
      L_SHIFT: begin
        diff_prompt <= diff_prompt >>> in_avg_shift;
        diff_noise  <= diff_noise >>> in_avg_shift;
        diff_phase  <= diff_phase >>> in_avg_shift;
      end
      L_AVERAGE: begin
        if (first) begin
          average.prompt <= {in_mag_prompt, 4'd0};
          average.noise  <= {in_mag_noise, 4'd0};
          average.phase  <= {abs_phase, 4'd0};
        end else begin
          average.prompt <= average.prompt + AVG_W'(diff_prompt);
          average.noise  <= average.noise + AVG_W'(diff_noise);
          average.phase  <= average.phase + AVG_PH_W'(diff_phase);
        end
      end
      L_MAX: peak <= (average.prompt > average.noise) ? average.prompt : average.noise;
      L_NORM: begin
        norm_shift <= (bit_length(peak) > EXP_W'(16)) ? bit_length(peak) - EXP_W'(16) : '0;
      end
      L_SCALE: begin
        amp_prompt <= MUL_W'(average.prompt >> norm_shift);
        amp_noise  <= MUL_W'(average.noise >> norm_shift);
      end
      L_NOISE_RMS: amp_noise <= MUL_W'(product >>> 14);
      L_POWER_PROMPT: power_prompt <= POWER_W'(product);
      L_POWER_NOISE: power_noise <= POWER_W'(product);
      L_POWER_DIFF: power_diff <= $signed({1'b0, power_prompt}) - $signed({1'b0, power_noise});
      L_LOG_EXP: begin
        exp_diff  <= bit_length(AVG_W'(power_diff[POWER_W-1:0])) - 1'b1;
        exp_noise <= bit_length(AVG_W'(power_noise)) - 1'b1;
      end
      L_LOG_TABLE: begin
        log_diff  <= log2_q8(power_diff[POWER_W-1:0], exp_diff);
        log_noise <= log2_q8(power_noise, exp_noise);
      end
      L_SNR: snr <= log_diff - log_noise;
      L_OFFSET: cn0_wide <= (POWER_W + 1)'(product >>> 8) + (POWER_W + 1)'(in_cn0_offset);
      L_DECIDE: begin
        if (power_diff <= 0) begin
          cn0 <= '0;
        end else if (power_noise == '0) begin
          cn0 <= '1;
        end else if (cn0_wide < 0) begin
          cn0 <= '0;
        end else if (cn0_wide > (POWER_W + 1)'(65535)) begin
          cn0 <= '1;
        end else begin
          cn0 <= CN0_W'(cn0_wide);
        end
        pli <= (average.phase[AVG_PH_W-1:4] > (AVG_PH_W - 4)'(32767)) ? PLI_W'(32767) :
            PLI_W'(average.phase[AVG_PH_W-1:4]);
      end
      default: ;
    endcase
  end

  // Decide the lock flags of this update
  always_comb begin
    phase_lock = pli < in_pli_threshold;
    code_lock = cn0 >= in_cn0_threshold;
    slip_now = estimate.was_locked &&
        (!phase_lock || (in_dphase_valid && (abs_dphase > (LOOP_PHASE_W + 1)'(in_slip_threshold))));
  end

  assign estimate.average = average;
  assign estimate.cn0 = cn0;
  assign estimate.pli = pli;
  assign estimate.phase_lock = phase_lock;
  assign estimate.code_lock = code_lock;
  assign estimate.slip_now = slip_now;

endmodule
