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
    input  logic                           arctan,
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
    output logic        [  LOOP_MAG_W-1:0] mag_noise
);

  logic                           cordic_start;
  logic                           cordic_done;
  logic        [             1:0] cordic_index;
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

  // Select P, E, L and N in turn
  always_comb begin
    unique case (cordic_index)
      2'd0: {cordic_i, cordic_q} = sum_prompt;
      2'd1: {cordic_i, cordic_q} = sum_early;
      2'd2: {cordic_i, cordic_q} = sum_late;
      default: {cordic_i, cordic_q} = sum_noise;
    endcase
  end

  // Chain the four vectorings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cordic_start <= 1'b0;
      cordic_index <= '0;
      chain_done   <= 1'b0;
      prompt_done  <= 1'b0;
    end else begin
      cordic_start <= 1'b0;
      prompt_done  <= 1'b0;
      if (start) begin
        cordic_start <= 1'b1;
        cordic_index <= 2'd0;
        chain_done   <= 1'b0;
      end else if (cordic_done) begin
        if (cordic_index == 2'd0) begin
          prompt_done <= 1'b1;
        end
        if (cordic_index == 2'd3) begin
          chain_done <= 1'b1;
        end else begin
          cordic_start <= 1'b1;
          cordic_index <= cordic_index + 1'b1;
        end
      end
    end
  end

  // Keep the results
  always_ff @(posedge clk) begin
    if (cordic_done) begin
      unique case (cordic_index)
        2'd0: begin
          phase_prompt <= cordic_phase;
          mag_prompt   <= cordic_mag;
        end
        2'd1: mag_early <= cordic_mag;
        2'd2: mag_late <= cordic_mag;
        default: mag_noise <= cordic_mag;
      endcase
    end
  end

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
