// Band front end

module bbp_fe
  import bbp_pkg::*;
#(
    localparam int unsigned DC_SHIFT_W = 4,
    localparam int unsigned THRESH_W = 8,
    localparam int unsigned DC_FRAC_W = 16,
    localparam int unsigned DC_W = RF_W + DC_FRAC_W + 2,
    localparam int unsigned BLANK_THRESH_W = 4,
    localparam int unsigned BLANK_HOLD_W = 8,
    localparam int unsigned WINDOW_LOG2_W = 5,
    localparam int unsigned LEVELS = 4,
    localparam int unsigned COUNT_W = 32
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          in_valid,
    input  rf_sample_t                                    in_sample,
    input  logic                                          in_mark,
    input  logic                                          enable,
    input  logic        [    DC_SHIFT_W-1:0]              dc_shift,
    input  logic        [      THRESH_W-1:0]              thresh_1,
    input  logic        [      THRESH_W-1:0]              thresh_2,
    input  logic        [      THRESH_W-1:0]              thresh_3,
    input  logic        [BLANK_THRESH_W-1:0]              blank_thresh,
    input  logic        [  BLANK_HOLD_W-1:0]              blank_hold,
    input  logic        [ WINDOW_LOG2_W-1:0]              window_log2,
    output logic                                          out_valid,
    output sample_t                                       out_sample,
    output logic                                          out_mark,
    output logic signed [          DC_W-1:0]              dc_i,
    output logic signed [          DC_W-1:0]              dc_q,
    output logic        [       COUNT_W-1:0]              blank_count,
    output logic        [       COUNT_W-1:0]              agc_power,
    output logic        [        LEVELS-1:0][COUNT_W-1:0] agc_hist,
    output logic        [       COUNT_W-1:0]              agc_windows
);

  localparam int unsigned Y_FRAC_W = 4;
  localparam int unsigned Y_W = RF_W + Y_FRAC_W + 2;
  localparam int unsigned ROUND_SHIFT = DC_FRAC_W - Y_FRAC_W;
  localparam int unsigned ERR_W = DC_W + 1;
  localparam logic signed [DC_W-1:0] ROUND_HALF = DC_W'(1) <<< (ROUND_SHIFT - 1);
  localparam int unsigned LEVEL_W = 2;
  localparam int unsigned POWER_W = 2 * RF_W;
  localparam int unsigned WINDOW_LOG2_MAX = 20;
  localparam int unsigned WINDOW_W = WINDOW_LOG2_MAX + 1;

  logic                                        stage1_valid;
  logic                                        stage1_mark;
  logic                                        stage1_enable;
  logic                                        stage1_blank;
  rf_sample_t                                  stage1_x;

  logic                                        stage2_valid;
  logic                                        stage2_mark;
  logic                                        stage2_enable;
  logic                                        stage2_blank;
  logic signed [         Y_W-1:0]              stage2_y_i;
  logic signed [         Y_W-1:0]              stage2_y_q;
  logic signed [       ERR_W-1:0]              stage2_err_i;
  logic signed [       ERR_W-1:0]              stage2_err_q;
  logic        [     POWER_W-1:0]              stage2_power;

  logic                                        stage3_valid;
  logic                                        stage3_mark;
  logic                                        stage3_enable;
  logic                                        stage3_blank;
  logic        [    THRESH_W-1:0]              stage3_mag_i;
  logic        [    THRESH_W-1:0]              stage3_mag_q;
  logic                                        stage3_neg_i;
  logic                                        stage3_neg_q;
  logic        [     POWER_W-1:0]              stage3_power;

  logic                                        stats_valid;
  logic        [     LEVEL_W-1:0]              stats_level_i;
  logic        [     LEVEL_W-1:0]              stats_level_q;
  logic        [     POWER_W-1:0]              stats_power;

  logic signed [        DC_W-1:0]              dc_acc_i;
  logic signed [        DC_W-1:0]              dc_acc_q;
  logic signed [         Y_W-1:0]              dc_round_i;
  logic signed [         Y_W-1:0]              dc_round_q;

  logic        [          RF_W:0]              raw_mag_i;
  logic        [          RF_W:0]              raw_mag_q;
  logic                                        blank_hit;
  logic        [BLANK_HOLD_W-1:0]              hold_count;
  logic        [     LEVEL_W-1:0]              level_i;
  logic        [     LEVEL_W-1:0]              level_q;

  logic        [    WINDOW_W-1:0]              window_count;
  logic        [    WINDOW_W-1:0]              window_length;
  logic                                        window_end;
  logic        [     COUNT_W-1:0]              power_acc;
  logic        [      LEVELS-1:0][COUNT_W-1:0] hist_acc;
  logic        [      LEVELS-1:0][COUNT_W-1:0] hist_next;

  // The DC-free value stays within +-240, so its magnitude always fits THRESH_W bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [THRESH_W-1:0] magnitude(logic signed [Y_W-1:0] value);
    logic signed [Y_W-1:0] positive;
    positive = value[Y_W-1] ? -value : value;
    return positive[THRESH_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [LEVEL_W-1:0] quantize_level(
      logic [THRESH_W-1:0] mag, logic [THRESH_W-1:0] t1, logic [THRESH_W-1:0] t2,
      logic [THRESH_W-1:0] t3);
    return LEVEL_W'(mag >= t1) + LEVEL_W'(mag >= t2) + LEVEL_W'(mag >= t3);
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] signed_level(logic [LEVEL_W-1:0] level,
                                                              logic negative);
    logic signed [SAMPLE_W-1:0] value;
    value = SAMPLE_W'(level);
    return negative ? -value : value;
  endfunction

  function automatic logic [RF_W:0] raw_magnitude(logic signed [RF_W-1:0] value);
    logic signed [RF_W:0] wide;
    wide = (RF_W + 1)'(value);
    return wide[RF_W] ? -wide : wide;
  endfunction

  // Detect pulses on the raw sample
  assign raw_mag_i = raw_magnitude(in_sample.i);
  assign raw_mag_q = raw_magnitude(in_sample.q);
  assign blank_hit = (blank_thresh != '0) && ((raw_mag_i >= (RF_W + 1)'(blank_thresh))
      || (raw_mag_q >= (RF_W + 1)'(blank_thresh)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_count <= '0;
    end else if (in_valid && enable) begin
      if (blank_hit) begin
        hold_count <= blank_hold;
      end else if (hold_count != '0) begin
        hold_count <= hold_count - 1'b1;
      end
    end
  end

  // Capture popped sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage1_x      <= in_sample;
      stage1_mark   <= in_mark;
      stage1_enable <= enable;
      stage1_blank  <= enable && (blank_hit || (hold_count != '0));
    end
  end

  // Subtract DC estimate and form update error
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_valid) begin
      stage2_mark   <= stage1_mark;
      stage2_enable <= stage1_enable;
      stage2_blank  <= stage1_blank;
      stage2_y_i    <= (Y_W'(stage1_x.i) <<< Y_FRAC_W) - dc_round_i;
      stage2_y_q    <= (Y_W'(stage1_x.q) <<< Y_FRAC_W) - dc_round_q;
      stage2_err_i  <= (ERR_W'(stage1_x.i) <<< DC_FRAC_W) - ERR_W'(dc_acc_i);
      stage2_err_q  <= (ERR_W'(stage1_x.q) <<< DC_FRAC_W) - ERR_W'(dc_acc_q);
      stage2_power  <= POWER_W'(stage1_x.i * stage1_x.i) + POWER_W'(stage1_x.q * stage1_x.q);
    end
  end

  // Update DC estimate and take magnitude
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage3_valid <= 1'b0;
      dc_acc_i     <= '0;
      dc_acc_q     <= '0;
    end else begin
      stage3_valid <= stage2_valid;
      if (stage2_valid && stage2_enable && !stage2_blank) begin
        if (dc_shift == '0) begin
          dc_acc_i <= '0;
          dc_acc_q <= '0;
        end else begin
          dc_acc_i <= dc_acc_i + DC_W'(stage2_err_i >>> dc_shift);
          dc_acc_q <= dc_acc_q + DC_W'(stage2_err_q >>> dc_shift);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage2_valid) begin
      stage3_mark   <= stage2_mark;
      stage3_enable <= stage2_enable;
      stage3_blank  <= stage2_blank;
      stage3_mag_i  <= magnitude(stage2_y_i);
      stage3_mag_q  <= magnitude(stage2_y_q);
      stage3_neg_i  <= stage2_y_i[Y_W-1];
      stage3_neg_q  <= stage2_y_q[Y_W-1];
      stage3_power  <= stage2_power;
    end
  end

  // Round DC estimate for the next sample
  // The rounded copy lags dc_acc by one cycle. Samples arrive at least nine cycles apart, so
  // every sample sees the estimate left by the one before it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dc_round_i <= '0;
      dc_round_q <= '0;
    end else begin
      dc_round_i <= Y_W'((dc_acc_i + ROUND_HALF) >>> ROUND_SHIFT);
      dc_round_q <= Y_W'((dc_acc_q + ROUND_HALF) >>> ROUND_SHIFT);
    end
  end

  // Requantize
  assign level_i = (stage3_enable && !stage3_blank) ? quantize_level(
      stage3_mag_i, thresh_1, thresh_2, thresh_3
  ) : '0;
  assign level_q = (stage3_enable && !stage3_blank) ? quantize_level(
      stage3_mag_q, thresh_1, thresh_2, thresh_3
  ) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      stats_valid <= 1'b0;
    end else begin
      out_valid   <= stage3_valid;
      stats_valid <= stage3_valid && stage3_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (stage3_valid) begin
      out_mark      <= stage3_mark;
      out_sample.i  <= signed_level(level_i, stage3_neg_i);
      out_sample.q  <= signed_level(level_q, stage3_neg_q);
      stats_level_i <= level_i;
      stats_level_q <= level_q;
      stats_power   <= stage3_power;
    end
  end

  assign dc_i = dc_acc_i;
  assign dc_q = dc_acc_q;

  // Count blanked samples
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blank_count <= '0;
    end else if (stage3_valid && stage3_enable && stage3_blank) begin
      blank_count <= blank_count + 1'b1;
    end
  end

  // Accumulate statistics over the window
  assign window_length = (window_log2 > WINDOW_LOG2_W'(WINDOW_LOG2_MAX)) ?
      WINDOW_W'(1) << WINDOW_LOG2_MAX : WINDOW_W'(1) << window_log2;
  assign window_end = (window_count + 1'b1) >= window_length;

  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      hist_next[level] = hist_acc[level] + COUNT_W'(stats_level_i == LEVEL_W'(level))
          + COUNT_W'(stats_level_q == LEVEL_W'(level));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_count <= '0;
      power_acc    <= '0;
      hist_acc     <= '0;
      agc_power    <= '0;
      agc_hist     <= '0;
      agc_windows  <= '0;
    end else if (stats_valid) begin
      if (window_end) begin
        window_count <= '0;
        power_acc    <= '0;
        hist_acc     <= '0;
        agc_power    <= power_acc + COUNT_W'(stats_power);
        agc_hist     <= hist_next;
        agc_windows  <= agc_windows + 1'b1;
      end else begin
        window_count <= window_count + 1'b1;
        power_acc    <= power_acc + COUNT_W'(stats_power);
        hist_acc     <= hist_next;
      end
    end
  end

endmodule
