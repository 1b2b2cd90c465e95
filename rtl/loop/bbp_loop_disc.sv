// Loop discriminator front

module bbp_loop_disc
  import bbp_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start,
    input  corr_sum_t                      sum_prompt,
    input  corr_sum_t                      sum_early,
    input  corr_sum_t                      sum_late,
    input  corr_sum_t                      sum_noise,
    input  corr_sum_t                      sum_boc61,
    input  logic                           arctan,
    input  logic                           prompt_pll,
    input  logic                           prompt_cn0,
    input  logic signed [ LOOP_COEF_W-1:0] weight_v,
    input  logic signed [ LOOP_COEF_W-1:0] weight_w,
    input  logic signed [LOOP_PHASE_W-1:0] prev_phase,
    input  logic                           have_prev,
    output logic                           prompt_done,
    output logic                           chain_done,
    output logic signed [LOOP_PHASE_W-1:0] phase_prompt,
    output logic signed [LOOP_PHASE_W-1:0] phase_next,
    output logic signed [LOOP_PHASE_W-1:0] freq_next,
    output logic        [  LOOP_MAG_W-1:0] mag_prompt,
    output logic        [  LOOP_MAG_W-1:0] mag_early,
    output logic        [  LOOP_MAG_W-1:0] mag_late,
    output logic        [  LOOP_MAG_W-1:0] mag_noise,
    output corr_sum_t                      sum_cboc
);

  localparam logic [2:0] RUN_P = 3'd0;
  localparam logic [2:0] RUN_E = 3'd1;
  localparam logic [2:0] RUN_L = 3'd2;
  localparam logic [2:0] RUN_N = 3'd3;
  localparam logic [2:0] RUN_C = 3'd4;

  logic                           cordic_start;
  logic                           cordic_done;
  logic        [             2:0] cordic_index;
  logic                           use_cboc;
  // Leave done to the checker. C is ready 8 cycles after start, long before P's vectoring ends.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           cboc_done;
  /* verilator lint_on UNUSEDSIGNAL */
  corr_sum_t                      cboc_result;
  logic signed [LOOP_PHASE_W-1:0] phase_pilot;
  logic signed [LOOP_PHASE_W-1:0] phase_cboc;
  logic        [  LOOP_MAG_W-1:0] mag_pilot;
  logic        [  LOOP_MAG_W-1:0] mag_cboc;
  logic signed [       ACC_W-1:0] cordic_i;
  logic signed [       ACC_W-1:0] cordic_q;
  logic        [  LOOP_MAG_W-1:0] cordic_mag;
  logic signed [LOOP_PHASE_W-1:0] cordic_phase;

  function automatic logic signed [LOOP_PHASE_W-1:0] fold(input logic signed [LOOP_PHASE_W-1:0] a);
    if (a >= 16'sh4000) begin
      return a - 16'sh8000;
    end else if (a < -16'sh4000) begin
      return a + 16'sh8000;
    end
    return a;
  endfunction

  assign use_cboc = prompt_pll || prompt_cn0;

  // Form the CBOC-matched prompt while P is vectored, whether the profile uses it or not
  bbp_loop_cboc u_cboc (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (start),
      .prompt  (sum_prompt),
      .boc61   (sum_boc61),
      .weight_v(weight_v),
      .weight_w(weight_w),
      .done    (cboc_done),
      .sum     (cboc_result)
  );

  assign sum_cboc = use_cboc ? cboc_result : '0;

  // Select P, C, E, L and N in turn
  always_comb begin
    unique case (cordic_index)
      RUN_P:   {cordic_i, cordic_q} = sum_prompt;
      RUN_C:   {cordic_i, cordic_q} = cboc_result;
      RUN_E:   {cordic_i, cordic_q} = sum_early;
      RUN_L:   {cordic_i, cordic_q} = sum_late;
      default: {cordic_i, cordic_q} = sum_noise;
    endcase
  end

  // Chain the vectorings, with C directly after P when the profile uses it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cordic_start <= 1'b0;
      cordic_index <= RUN_P;
      chain_done   <= 1'b0;
      prompt_done  <= 1'b0;
    end else begin
      cordic_start <= 1'b0;
      prompt_done  <= 1'b0;
      if (start) begin
        cordic_start <= 1'b1;
        cordic_index <= RUN_P;
        chain_done   <= 1'b0;
      end else if (cordic_done) begin
        if ((cordic_index == RUN_P && !prompt_pll) || (cordic_index == RUN_C && prompt_pll)) begin
          prompt_done <= 1'b1;
        end
        unique case (cordic_index)
          RUN_P: begin
            cordic_start <= 1'b1;
            cordic_index <= use_cboc ? RUN_C : RUN_E;
          end
          RUN_C: begin
            cordic_start <= 1'b1;
            cordic_index <= RUN_E;
          end
          RUN_E: begin
            cordic_start <= 1'b1;
            cordic_index <= RUN_L;
          end
          RUN_L: begin
            cordic_start <= 1'b1;
            cordic_index <= RUN_N;
          end
          default: chain_done <= 1'b1;
        endcase
      end
    end
  end

  // Keep the results
  always_ff @(posedge clk) begin
    if (cordic_done) begin
      unique case (cordic_index)
        RUN_P: begin
          phase_pilot <= cordic_phase;
          mag_pilot   <= cordic_mag;
        end
        RUN_C: begin
          phase_cboc <= cordic_phase;
          mag_cboc   <= cordic_mag;
        end
        RUN_E:   mag_early <= cordic_mag;
        RUN_L:   mag_late <= cordic_mag;
        default: mag_noise <= cordic_mag;
      endcase
    end
  end

  assign phase_prompt = prompt_pll ? phase_cboc : phase_pilot;
  assign mag_prompt   = prompt_cn0 ? mag_cboc : mag_pilot;

  // Vector the selected sum
  bbp_loop_cordic u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (cordic_start),
      .in_i     (cordic_i),
      .in_q     (cordic_q),
      .done     (cordic_done),
      .magnitude(cordic_mag),
      .phase    (cordic_phase)
  );

  // Form the phase and frequency discriminators
  always_comb begin
    phase_next = arctan ? fold(phase_prompt) : phase_prompt;
    freq_next  = phase_prompt - prev_phase;
    if (arctan) begin
      freq_next = fold(freq_next);
    end
    if (!have_prev) begin
      freq_next = '0;
    end
  end

endmodule
