// Acquisition peak refinement

module bbp_acq_refine #(
    localparam int unsigned POS_W    = 14,
    localparam int unsigned VALUE_W  = 32,
    localparam int unsigned METRIC_W = VALUE_W + 3,
    localparam int unsigned PHASE_W  = POS_W + 8,
    localparam int unsigned BIN_W    = 16
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start,
    input  logic        [ VALUE_W-1:0] peak_value,
    input  logic        [ VALUE_W-1:0] before_value,
    input  logic        [ VALUE_W-1:0] after_value,
    input  logic        [   POS_W-1:0] peak_phase,
    input  logic        [METRIC_W-1:0] strong_metric,
    input  logic        [METRIC_W-1:0] weak_metric,
    input  logic                       two_sided,
    input  logic                       offset_above,
    input  logic signed [         7:0] chosen_bin,
    output logic                       done,
    output logic        [ PHASE_W-1:0] refined_phase,
    output logic signed [   BIN_W-1:0] refined_doppler
);

  localparam int unsigned ROOT_W = (METRIC_W + 1) / 2;
  localparam int unsigned RADICAND_W = 2 * ROOT_W;
  localparam int unsigned REM_W = ROOT_W + 3;
  localparam int unsigned QUOT_W = 8;
  localparam int unsigned DIVIDEND_W = VALUE_W + 1 + QUOT_W;
  localparam int unsigned DIVISOR_W = VALUE_W + 1;
  localparam int unsigned HALF_SAMPLE = 128;
  localparam int unsigned HALF_BIN = 128;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_ROOT_STRONG,
    ST_ROOT_WEAK,
    ST_DIVIDE_PHASE,
    ST_DIVIDE_DOPPLER,
    ST_DONE
  } state_e;

  state_e state;
  logic [$clog2(ROOT_W)-1:0] step;

  // Operands
  logic [VALUE_W-1:0] lower_side;
  logic after_larger;
  logic [DIVISOR_W-1:0] spread;
  logic [DIVISOR_W-1:0] slope;
  logic [POS_W-1:0] phase_hold;
  logic signed [7:0] bin_hold;
  logic above_hold;
  logic two_sided_hold;
  logic after_hold;
  logic [METRIC_W-1:0] weak_hold;

  // Root datapath
  logic [RADICAND_W-1:0] radicand;
  logic [REM_W-3:0] root_rem;
  logic [ROOT_W-1:0] root;
  logic [ROOT_W-1:0] strong_root;
  logic [REM_W-1:0] root_shifted;
  logic [REM_W-1:0] root_trial;

  // Divide datapath
  logic [DIVIDEND_W-1:0] dividend;
  logic [DIVISOR_W-1:0] divisor;
  logic [QUOT_W-1:0] quotient;
  logic [DIVIDEND_W-1:0] divisor_shifted;
  logic [QUOT_W-1:0] phase_offset;
  logic [QUOT_W-1:0] doppler_offset;

  // Form the code phase operands
  always_comb begin
    after_larger = after_value >= before_value;
    lower_side = after_larger ? before_value : after_value;
    spread = after_larger ? DIVISOR_W'(after_value - before_value) :
        DIVISOR_W'(before_value - after_value);
    slope = DIVISOR_W'(peak_value - lower_side);
  end

  // Step the root and quotient one bit a cycle. The unit runs once per search, after the overlay
  // rerun, so its 55 cycles hardly add to the search time.
  assign root_shifted = {root_rem, radicand[RADICAND_W-1-:2]};
  assign root_trial = REM_W'({root, 2'b01});
  assign divisor_shifted = DIVIDEND_W'(divisor) << step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      done <= 1'b0;
      step <= '0;
      refined_doppler <= '0;
    end else begin
      done <= 1'b0;
      unique case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_ROOT_STRONG;
            step <= '0;
            radicand <= RADICAND_W'(strong_metric);
            root_rem <= '0;
            root <= '0;
            weak_hold <= weak_metric;
            above_hold <= offset_above;
            two_sided_hold <= two_sided;
            bin_hold <= chosen_bin;
            phase_hold <= peak_phase;
            dividend <= DIVIDEND_W'(spread) << (QUOT_W - 1);
            divisor <= slope;
            quotient <= '0;
          end
        end

        ST_ROOT_STRONG, ST_ROOT_WEAK: begin
          radicand <= radicand << 2;
          if (root_shifted >= root_trial) begin
            root_rem <= (REM_W - 2)'(root_shifted - root_trial);
            root <= {root[ROOT_W-2:0], 1'b1};
          end else begin
            root_rem <= (REM_W - 2)'(root_shifted);
            root <= {root[ROOT_W-2:0], 1'b0};
          end
          step <= step + 1'b1;
          if (step == ($clog2(ROOT_W))'(ROOT_W - 1)) begin
            step <= '0;
            if (state == ST_ROOT_STRONG) begin
              state <= ST_ROOT_WEAK;
              strong_root <= {root[ROOT_W-2:0], root_shifted >= root_trial};
              radicand <= RADICAND_W'(weak_hold);
              root_rem <= '0;
              root <= '0;
            end else begin
              state <= ST_DIVIDE_PHASE;
              step  <= ($clog2(ROOT_W))'(QUOT_W - 1);
            end
          end
        end

        ST_DIVIDE_PHASE, ST_DIVIDE_DOPPLER: begin
          if ((divisor != '0) && (dividend >= divisor_shifted)) begin
            dividend <= dividend - divisor_shifted;
            quotient[step[2:0]] <= 1'b1;
          end
          step <= step - 1'b1;
          if (step == '0) begin
            if (state == ST_DIVIDE_PHASE) begin
              state <= ST_DIVIDE_DOPPLER;
              step <= ($clog2(ROOT_W))'(QUOT_W - 1);
              dividend <= two_sided_hold ? DIVIDEND_W'(strong_root - root) << QUOT_W :
                  DIVIDEND_W'(root) << QUOT_W;
              divisor <= DIVISOR_W'(strong_root) + DIVISOR_W'(root);
              quotient <= '0;
            end else begin
              state <= ST_DONE;
            end
          end
        end

        ST_DONE: begin
          state <= ST_IDLE;
          done <= 1'b1;
          refined_doppler <= above_hold ? {bin_hold, 8'd0} + BIN_W'(doppler_offset) :
              {bin_hold, 8'd0} - BIN_W'(doppler_offset);
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // Hold the two-sided offset within half a bin
  assign doppler_offset = (two_sided_hold && quotient > QUOT_W'(HALF_BIN)) ? QUOT_W'(HALF_BIN) :
      quotient;

  // Keep the code phase offset when its division ends
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refined_phase <= '0;
    end else if (state == ST_DONE) begin
      refined_phase <= after_hold ? {phase_hold, 8'(HALF_SAMPLE)} + PHASE_W'(phase_offset) :
          {phase_hold, 8'(HALF_SAMPLE)} - PHASE_W'(phase_offset);
    end
  end

  // Round the phase quotient and note the larger side
  always_ff @(posedge clk) begin
    if (state == ST_DIVIDE_PHASE && step == '0) begin
      phase_offset <= ((divisor != '0) && (dividend >= divisor_shifted)) ?
          quotient | QUOT_W'(1) : quotient;
    end
    if (start && state == ST_IDLE) after_hold <= after_larger;
  end

endmodule
