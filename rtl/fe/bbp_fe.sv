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
    localparam int unsigned COUNT_W = 32,
    localparam int unsigned NOTCHES = 2,
    localparam int unsigned POLE_SHIFT_W = 3,
    localparam int unsigned STEP_SHIFT_W = 4,
    localparam int unsigned ZERO_W = 16
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               in_valid,
    input  rf_sample_t                                         in_sample,
    input  logic                                               in_mark,
    input  logic                                               enable,
    input  logic        [    DC_SHIFT_W-1:0]                   dc_shift,
    input  logic        [      THRESH_W-1:0]                   thresh_1,
    input  logic        [      THRESH_W-1:0]                   thresh_2,
    input  logic        [      THRESH_W-1:0]                   thresh_3,
    input  logic        [BLANK_THRESH_W-1:0]                   blank_thresh,
    input  logic        [  BLANK_HOLD_W-1:0]                   blank_hold,
    input  logic        [ WINDOW_LOG2_W-1:0]                   window_log2,
    input  logic        [       NOTCHES-1:0]                   notch_enable,
    input  logic        [       NOTCHES-1:0][POLE_SHIFT_W-1:0] pole_shift,
    input  logic        [       NOTCHES-1:0][STEP_SHIFT_W-1:0] step_shift,
    input  logic        [       NOTCHES-1:0]                   notch_write,
    input  logic        [       NOTCHES-1:0]                   zero_write,
    input  logic        [      2*ZERO_W-1:0]                   zero_wdata,
    input  logic        [               3:0]                   zero_wstrb,
    output logic                                               out_valid,
    output sample_t                                            out_sample,
    output logic                                               out_mark,
    output logic signed [          DC_W-1:0]                   dc_i,
    output logic signed [          DC_W-1:0]                   dc_q,
    output logic        [       COUNT_W-1:0]                   blank_count,
    output logic        [       COUNT_W-1:0]                   agc_power,
    output logic        [        LEVELS-1:0][     COUNT_W-1:0] agc_hist,
    output logic        [       COUNT_W-1:0]                   agc_windows,
    output logic        [       NOTCHES-1:0][    2*ZERO_W-1:0] notch_zero,
    output logic        [       NOTCHES-1:0]                   notch_lock,
    output logic        [       NOTCHES-1:0]                   notch_settling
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
  localparam int unsigned MAG_MAX = 2 ** THRESH_W - 1;
  localparam int unsigned DIFF_W = Y_W + 2;
  localparam int unsigned CANCEL_W = Y_W + 1;
  localparam int unsigned ZERO_FRAC_W = 14;
  localparam int unsigned STATE_W = 16;
  localparam int unsigned PRODUCT_W = ZERO_W + STATE_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned FEEDBACK_W = SUM_W - ZERO_FRAC_W;
  localparam int unsigned SHIFTED_W = SUM_W - ZERO_FRAC_W + 1;
  localparam int unsigned STEP_W = ZERO_W + 2;
  localparam int unsigned STEP_SHIFT_MAX = ZERO_FRAC_W - 1;
  localparam int unsigned LOCK_COUNT_W = 12;
  localparam int unsigned LOCK_SUM_W = LOCK_COUNT_W + Y_W + 1;
  localparam int unsigned PHASE_W = 3;
  localparam logic [PHASE_W-1:0] PHASE_LAST = 3'd5;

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
  logic signed [         Y_W-1:0]              stage3_y_i;
  logic signed [         Y_W-1:0]              stage3_y_q;
  logic        [     POWER_W-1:0]              stage3_power;

  logic                                        stats_valid;
  logic        [     LEVEL_W-1:0]              stats_level_i;
  logic        [     LEVEL_W-1:0]              stats_level_q;
  logic        [     POWER_W-1:0]              stats_power;

  logic signed [        DC_W-1:0]              dc_acc_i;
  logic signed [        DC_W-1:0]              dc_acc_q;
  logic signed [         Y_W-1:0]              dc_round_i;
  logic signed [         Y_W-1:0]              dc_round_q;

  logic                                        notch_in_valid [NOTCHES];
  logic                                        notch_in_update[NOTCHES];
  logic signed [         Y_W-1:0]              notch_x_i      [NOTCHES];
  logic signed [         Y_W-1:0]              notch_x_q      [NOTCHES];
  logic signed [         Y_W-1:0]              notch_y_i      [NOTCHES];
  logic signed [         Y_W-1:0]              notch_y_q      [NOTCHES];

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

  // Thresholds stop at MAG_MAX, so clipping the magnitude there leaves every level unchanged.
  function automatic logic [THRESH_W-1:0] magnitude(logic signed [Y_W-1:0] value);
    logic [Y_W-1:0] positive;
    positive = value[Y_W-1] ? Y_W'(-value) : Y_W'(value);
    return (positive > Y_W'(MAG_MAX)) ? THRESH_W'(MAG_MAX) : positive[THRESH_W-1:0];
  endfunction

  function automatic logic [Y_W-1:0] notch_magnitude(logic signed [Y_W-1:0] value);
    return value[Y_W-1] ? Y_W'(-value) : Y_W'(value);
  endfunction

  function automatic logic signed [Y_W-1:0] saturate_y(logic signed [DIFF_W-1:0] value);
    if (value > DIFF_W'(2 ** (Y_W - 1) - 1)) return Y_W'(2 ** (Y_W - 1) - 1);
    if (value < -DIFF_W'(2 ** (Y_W - 1))) return Y_W'(-(2 ** (Y_W - 1)));
    return Y_W'(value);
  endfunction

  function automatic logic signed [STATE_W-1:0] saturate_state(logic signed [FEEDBACK_W:0] value);
    if (value > (FEEDBACK_W + 1)'(2 ** (STATE_W - 1) - 1)) return STATE_W'(2 ** (STATE_W - 1) - 1);
    if (value < -(FEEDBACK_W + 1)'(2 ** (STATE_W - 1))) return STATE_W'(-(2 ** (STATE_W - 1)));
    return STATE_W'(value);
  endfunction

  function automatic logic signed [ZERO_W-1:0] saturate_zero(logic signed [STEP_W-1:0] value);
    if (value > STEP_W'(2 ** (ZERO_W - 1) - 1)) return ZERO_W'(2 ** (ZERO_W - 1) - 1);
    if (value < -STEP_W'(2 ** (ZERO_W - 1))) return ZERO_W'(-(2 ** (ZERO_W - 1)));
    return ZERO_W'(value);
  endfunction

  function automatic logic signed [1:0] sign_of(logic signed [Y_W-1:0] value);
    if (value == '0) return 2'sd0;
    return value[Y_W-1] ? -2'sd1 : 2'sd1;
  endfunction

  function automatic logic signed [1:0] state_sign(logic signed [STATE_W-1:0] value);
    if (value == '0) return 2'sd0;
    return value[STATE_W-1] ? -2'sd1 : 2'sd1;
  endfunction

  // Scale a sign-sign direction of -2 to +2 by the adaptation step
  function automatic logic signed [STEP_W-1:0] zero_step(logic signed [1:0] term_a,
                                                         logic signed [1:0] term_b, logic negate_b,
                                                         logic [STEP_SHIFT_W-1:0] shift);
    logic signed [2:0] direction;
    logic signed [STEP_W-1:0] unit;
    logic signed [STEP_W-1:0] size;
    direction = 3'(term_a) + (negate_b ? -3'(term_b) : 3'(term_b));
    unit = STEP_W'(1) <<< (STEP_SHIFT_MAX - 32'(shift));
    case (direction)
      3'sd0: size = '0;
      3'sd2, -3'sd2: size = unit <<< 1;
      default: size = unit;
    endcase
    return direction[2] ? -size : size;
  endfunction

  // Any cancel term beyond CANCEL_W bits saturates the filter output exactly as the clipped one
  // does, so it is clipped here to keep the output adder narrow.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [CANCEL_W-1:0] round_cancel(logic signed [SUM_W-1:0] sum,
                                                              logic [POLE_SHIFT_W-1:0] shift);
    logic signed [SUM_W-1:0] shifted;
    logic signed [SHIFTED_W-1:0] rounded;
    shifted = sum >>> (ZERO_FRAC_W - 1 + 32'(shift));
    rounded = (SHIFTED_W'(shifted) + SHIFTED_W'(1)) >>> 1;
    if (rounded > SHIFTED_W'(2 ** (CANCEL_W - 1) - 1)) return CANCEL_W'(2 ** (CANCEL_W - 1) - 1);
    if (rounded < -SHIFTED_W'(2 ** (CANCEL_W - 1))) return CANCEL_W'(-(2 ** (CANCEL_W - 1)));
    return CANCEL_W'(rounded);
  endfunction

  function automatic logic signed [FEEDBACK_W-1:0] round_feedback(logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-1:0] rounded;
    rounded = (sum + SUM_W'(2 ** (ZERO_FRAC_W - 1))) >>> ZERO_FRAC_W;
    return FEEDBACK_W'(rounded);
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

  // Hold the blanking after a pulse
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
      stage2_err_i  <= (ERR_W'(stage1_x.i) <<< DC_FRAC_W) - ERR_W'(dc_acc_i);
      stage2_err_q  <= (ERR_W'(stage1_x.q) <<< DC_FRAC_W) - ERR_W'(dc_acc_q);
      stage2_power  <= POWER_W'(stage1_x.i * stage1_x.i) + POWER_W'(stage1_x.q * stage1_x.q);
    end
  end

  // Update DC estimate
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
      stage3_power  <= stage2_power;
    end
  end

  // Chain the two notch filters
  assign notch_in_valid[0] = stage1_valid;
  assign notch_in_update[0] = stage1_enable && !stage1_blank;
  assign notch_x_i[0] = (Y_W'(stage1_x.i) <<< Y_FRAC_W) - dc_round_i;
  assign notch_x_q[0] = (Y_W'(stage1_x.q) <<< Y_FRAC_W) - dc_round_q;

  assign notch_in_valid[1] = stage2_valid;
  assign notch_in_update[1] = stage2_enable && !stage2_blank;
  assign notch_x_i[1] = stage2_y_i;
  assign notch_x_q[1] = stage2_y_q;

  assign stage2_y_i = notch_y_i[0];
  assign stage2_y_q = notch_y_q[0];
  assign stage3_y_i = notch_y_i[1];
  assign stage3_y_q = notch_y_q[1];

  for (genvar notch = 0; notch < NOTCHES; notch++) begin : g_notch
    logic                           filter_on;
    logic signed [         Y_W-1:0] y_i;
    logic signed [         Y_W-1:0] y_q;
    logic signed [         Y_W-1:0] x_held_i;
    logic signed [         Y_W-1:0] x_held_q;
    logic signed [    CANCEL_W-1:0] cancel_i;
    logic signed [    CANCEL_W-1:0] cancel_q;
    logic signed [    CANCEL_W-1:0] cancel_used_i;
    logic signed [    CANCEL_W-1:0] cancel_used_q;
    logic signed [  FEEDBACK_W-1:0] feedback_i;
    logic signed [  FEEDBACK_W-1:0] feedback_q;
    logic signed [     STATE_W-1:0] state_i;
    logic signed [     STATE_W-1:0] state_q;
    logic signed [      ZERO_W-1:0] zero_re;
    logic signed [      ZERO_W-1:0] zero_im;
    logic        [    2*ZERO_W-1:0] zero_written;
    logic                           update;
    logic                           adapt;
    logic signed [             1:0] sign_y_i;
    logic signed [             1:0] sign_y_q;
    logic signed [             1:0] sign_state_i;
    logic signed [             1:0] sign_state_q;

    logic                           running;
    logic                           settling;
    logic        [     PHASE_W-1:0] phase;
    logic signed [      ZERO_W-1:0] operand_zero;
    logic signed [     STATE_W-1:0] operand_state;
    logic signed [   PRODUCT_W-1:0] product_0;
    logic signed [   PRODUCT_W-1:0] product_1;
    logic signed [       SUM_W-1:0] sum;

    logic        [LOCK_COUNT_W-1:0] lock_count;
    logic        [  LOCK_SUM_W-1:0] in_sum;
    logic        [  LOCK_SUM_W-1:0] out_sum;
    logic                           window_done;
    logic                           lock;

    assign filter_on = notch_enable[notch];

    // Subtract the tone estimate
    assign cancel_used_i = filter_on ? cancel_i : '0;
    assign cancel_used_q = filter_on ? cancel_q : '0;

    always_ff @(posedge clk) begin
      if (notch_in_valid[notch]) begin
        y_i      <= saturate_y(DIFF_W'(notch_x_i[notch]) - DIFF_W'(cancel_used_i));
        y_q      <= saturate_y(DIFF_W'(notch_x_q[notch]) - DIFF_W'(cancel_used_q));
        x_held_i <= notch_x_i[notch];
        x_held_q <= notch_x_q[notch];
      end
    end

    assign notch_y_i[notch] = y_i;
    assign notch_y_q[notch] = y_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        update <= 1'b0;
      end else begin
        update <= notch_in_valid[notch] && notch_in_update[notch] && filter_on;
      end
    end

    assign adapt = update && filter_on;

    // Adapt the zero
    assign sign_y_i = sign_of(y_i);
    assign sign_y_q = sign_of(y_q);
    assign sign_state_i = state_sign(state_i);
    assign sign_state_q = state_sign(state_q);

    // Merge the written zero bytes
    assign zero_written = {
      zero_wstrb[3] ? zero_wdata[31:24] : zero_im[15:8],
      zero_wstrb[2] ? zero_wdata[23:16] : zero_im[7:0],
      zero_wstrb[1] ? zero_wdata[15:8] : zero_re[15:8],
      zero_wstrb[0] ? zero_wdata[7:0] : zero_re[7:0]
    };

    // A register write in the cycle of an update wins, so the update of that sample is lost.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        zero_re <= '0;
        zero_im <= '0;
      end else if (zero_write[notch]) begin
        zero_re <= zero_written[ZERO_W-1:0];
        zero_im <= zero_written[2*ZERO_W-1:ZERO_W];
      end else if (adapt && (step_shift[notch] <= STEP_SHIFT_W'(STEP_SHIFT_MAX))) begin
        zero_re <= saturate_zero(
            STEP_W'(zero_re) + zero_step(
                sign_y_i * sign_state_i, sign_y_q * sign_state_q, 1'b0, step_shift[notch])
        );
        zero_im <= saturate_zero(
            STEP_W'(zero_im) + zero_step(
                sign_y_q * sign_state_i, sign_y_i * sign_state_q, 1'b1, step_shift[notch])
        );
      end
    end

    // Advance the pole state
    always_ff @(posedge clk) begin
      if (!rst_n || !filter_on) begin
        state_i <= '0;
        state_q <= '0;
      end else if (adapt) begin
        state_i <= saturate_state((FEEDBACK_W + 1)'(y_i) + (FEEDBACK_W + 1)'(feedback_i));
        state_q <= saturate_state((FEEDBACK_W + 1)'(y_q) + (FEEDBACK_W + 1)'(feedback_q));
      end
    end

    // Sequence the shared multiplier
    // The products are recomputed after every update and every register write. The terms for
    // the next sample are ready in exactly the cycle in which a sample popped 8 cycles after
    // this one reaches the filter, so pops must never come closer than that.
    always_ff @(posedge clk) begin
      if (!rst_n || !filter_on) begin
        running  <= 1'b0;
        settling <= 1'b0;
        phase    <= '0;
      end else if (adapt || notch_write[notch]) begin
        running  <= 1'b1;
        settling <= adapt;
        phase    <= '0;
      end else if (running) begin
        running  <= phase != PHASE_LAST;
        settling <= settling && (phase != PHASE_LAST);
        phase    <= phase + 1'b1;
      end
    end

    // Select the multiplier operands
    always_comb begin
      case (phase)
        3'd0: begin
          operand_zero  = zero_re;
          operand_state = state_i;
        end
        3'd1: begin
          operand_zero  = zero_im;
          operand_state = state_q;
        end
        3'd2: begin
          operand_zero  = zero_re;
          operand_state = state_q;
        end
        default: begin
          operand_zero  = zero_im;
          operand_state = state_i;
        end
      endcase
    end

    // Multiply and combine the complex product
    always_ff @(posedge clk) begin
      if (running) begin
        product_0 <= operand_zero * operand_state;
        product_1 <= product_0;
        if (phase == 3'd2) sum <= SUM_W'(product_1) - SUM_W'(product_0);
        if (phase == 3'd4) sum <= SUM_W'(product_1) + SUM_W'(product_0);
      end
    end

    // Round the feedback and cancel terms
    always_ff @(posedge clk) begin
      if (!rst_n || !filter_on) begin
        feedback_i <= '0;
        feedback_q <= '0;
        cancel_i   <= '0;
        cancel_q   <= '0;
      end else if (running && (phase == 3'd3)) begin
        feedback_i <= round_feedback(sum);
        cancel_i   <= round_cancel(sum, pole_shift[notch]);
      end else if (running && (phase == PHASE_LAST)) begin
        feedback_q <= round_feedback(sum);
        cancel_q   <= round_cancel(sum, pole_shift[notch]);
      end
    end

    // Compare output and input over the lock window
    always_ff @(posedge clk) begin
      if (!rst_n || !filter_on) begin
        lock_count  <= '0;
        in_sum      <= '0;
        out_sum     <= '0;
        window_done <= 1'b0;
        lock        <= 1'b0;
      end else begin
        window_done <= adapt && (lock_count == '1);
        if (adapt) begin
          lock_count <= lock_count + 1'b1;
          in_sum <= in_sum + LOCK_SUM_W'(notch_magnitude(
              x_held_i
          )) + LOCK_SUM_W'(notch_magnitude(
              x_held_q
          ));
          out_sum <= out_sum + LOCK_SUM_W'(notch_magnitude(
              y_i
          )) + LOCK_SUM_W'(notch_magnitude(
              y_q
          ));
        end
        if (window_done) begin
          lock    <= out_sum < (in_sum - (in_sum >> 2));
          in_sum  <= '0;
          out_sum <= '0;
        end
      end
    end

    assign notch_zero[notch] = {zero_im, zero_re};
    assign notch_lock[notch] = lock;
    assign notch_settling[notch] = settling;
  end

  // Round DC estimate for the next sample
  // The rounded copy lags dc_acc by one cycle. Samples arrive at least eight cycles apart, so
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
      magnitude(stage3_y_i), thresh_1, thresh_2, thresh_3
  ) : '0;
  assign level_q = (stage3_enable && !stage3_blank) ? quantize_level(
      magnitude(stage3_y_q), thresh_1, thresh_2, thresh_3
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
      out_sample.i  <= signed_level(level_i, stage3_y_i[Y_W-1]);
      out_sample.q  <= signed_level(level_q, stage3_y_q[Y_W-1]);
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

  // Count levels into the histogram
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
