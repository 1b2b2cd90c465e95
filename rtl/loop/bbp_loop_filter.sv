// Loop filters and DLL error

module bbp_loop_filter
  import bbp_pkg::*;
#(
    localparam int unsigned SUM_W = LOOP_MAG_W + 1
) (
    input logic       clk,
    input loop_step_e step,

    // profile coefficients
    input loop_coef_t pll_p,
    input loop_coef_t pll_i,
    input loop_coef_t pll_a,
    input loop_coef_t fll,
    input loop_coef_t dll,

    // discriminators
    input  logic signed [LOOP_PHASE_W-1:0] phase_next,
    input  logic signed [LOOP_PHASE_W-1:0] freq_next,
    input  logic        [  LOOP_MAG_W-1:0] mag_early,
    input  logic        [  LOOP_MAG_W-1:0] mag_late,
    output logic signed [LOOP_PHASE_W-1:0] phase_disc,
    output logic signed [LOOP_PHASE_W-1:0] freq_disc,

    // channel state and commands
    input logic signed [FCW_W-1:0] chan_w,
    input logic signed [FCW_W-1:0] chan_rate,
    input logic                    retune,
    input logic signed [FCW_W-1:0] arg_fcw,

    // DLL division
    output logic                    dll_direct,
    output logic [       SUM_W-1:0] dll_abs,
    output logic [       SUM_W-1:0] dll_den,
    input  logic                    div_done,
    input  logic [LOOP_PHASE_W-1:0] div_quotient,

    // results
    output logic signed [FCW_W-1:0] fcw,
    output logic signed [FCW_W-1:0] w_next,
    output logic signed [FCW_W-1:0] rate_next,
    output logic signed [FCW_W-1:0] dll_term
);

  logic signed [  LOOP_COEF_W-1:0] mul_a;
  logic signed [  LOOP_COEF_W-1:0] mul_b;
  logic        [ LOOP_SHIFT_W-1:0] mul_shift;
  logic signed [2*LOOP_COEF_W-1:0] product;
  logic        [ LOOP_SHIFT_W-1:0] product_shift;
  logic signed [        FCW_W-1:0] scaled;
  logic signed [        FCW_W-1:0] accum;
  logic signed [        FCW_W-1:0] proportional;
  logic signed [        SUM_W-1:0] dll_num;
  logic                            dll_neg;
  logic signed [ LOOP_PHASE_W-1:0] dll_error;

  function automatic logic signed [FCW_W-1:0] scale_term(input logic signed [2*LOOP_COEF_W-1:0] p,
                                                         input logic [LOOP_SHIFT_W-1:0] s);
    logic signed [63:0] wide;
    wide = 64'(p);
    wide = wide <<< s;
    wide = wide >>> 16;
    return wide[FCW_W-1:0];
  endfunction

  assign dll_direct = (dll_den == '0) || (dll_abs >= dll_den);

  // Multiply and scale, one product per cycle
  always_ff @(posedge clk) begin
    product <= mul_a * mul_b;
    product_shift <= mul_shift;
    scaled <= scale_term(product, product_shift);
  end

  // Select the operands
  always_ff @(posedge clk) begin
    mul_a <= '0;
    mul_b <= '0;
    mul_shift <= '0;
    unique case (step)
      E_FILTER0: begin
        mul_a <= phase_disc;
        mul_b <= pll_i.coef;
        mul_shift <= pll_i.shift;
      end
      E_FILTER1: begin
        mul_a <= freq_disc;
        mul_b <= fll.coef;
        mul_shift <= fll.shift;
      end
      E_FILTER2: begin
        mul_a <= phase_disc;
        mul_b <= pll_p.coef;
        mul_shift <= pll_p.shift;
      end
      E_FILTER3: begin
        mul_a <= phase_disc;
        mul_b <= pll_a.coef;
        mul_shift <= pll_a.shift;
      end
      E_DLL3: begin
        mul_a <= dll_error;
        mul_b <= dll.coef;
        mul_shift <= dll.shift;
      end
      default: ;
    endcase
  end

  // Filter the carrier
  always_ff @(posedge clk) begin
    unique case (step)
      E_CORDIC_P: begin
        phase_disc <= phase_next;
        freq_disc  <= freq_next;
      end
      E_FILTER3: accum <= chan_w + scaled;
      E_FILTER4: accum <= accum + scaled;
      E_FILTER5: proportional <= scaled;
      E_FILTER6: rate_next <= chan_rate + scaled;
      E_FILTER7: w_next <= accum + rate_next;
      E_FILTER8: fcw <= w_next + proportional;
      E_FILTER9: begin
        if (retune) begin
          w_next <= arg_fcw;
          fcw <= arg_fcw;
          rate_next <= '0;
        end
      end
      E_START_CHECK: begin
        w_next <= arg_fcw;
        fcw <= arg_fcw;
        dll_term <= '0;
      end
      E_DLL6: dll_term <= scaled;
      default: ;
    endcase
  end

  // Form the normalized early-minus-late error
  always_ff @(posedge clk) begin
    unique case (step)
      E_DLL0: begin
        dll_num <= SUM_W'(mag_early) - SUM_W'(mag_late);
        dll_den <= SUM_W'(mag_early) + SUM_W'(mag_late);
      end
      E_DLL1: begin
        dll_neg <= dll_num < 0;
        dll_abs <= (dll_num < 0) ? SUM_W'(-dll_num) : SUM_W'(dll_num);
      end
      E_DLL2: begin
        if (dll_den == '0) begin
          dll_error <= '0;
        end else if (dll_abs >= dll_den) begin
          // Saturate at full scale
          dll_error <= dll_neg ? -16'sd32767 : 16'sd32767;
        end
      end
      E_DLL_DIV: begin
        if (div_done) begin
          dll_error <= dll_neg ? -$signed(div_quotient) : $signed(div_quotient);
        end
      end
      default: ;
    endcase
  end

endmodule
