// Loop code aiding and divider

module bbp_loop_aid
  import bbp_pkg::*;
#(
    localparam int unsigned SUM_W = LOOP_MAG_W + 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input loop_step_e                             step,
    input logic       [    BAND_W-1:0]            band,
    input logic       [CODE_DIV_W-1:0]            code_div,
    input logic       [ MAX_BANDS-1:0][FCW_W-1:0] fcw_if,

    // filter results
    input logic signed [FCW_W-1:0] fcw,
    input logic signed [FCW_W-1:0] dll_term,
    input logic        [SUM_W-1:0] dll_abs,
    input logic        [SUM_W-1:0] dll_den,

    // shared divider
    output logic                    div_done,
    output logic [LOOP_PHASE_W-1:0] div_quotient_low,

    // code rate terms
    output logic [ CODE_FRAC_W-1:0] rate_int,
    output logic [  CODE_DIV_W-1:0] rate_rem,
    output logic [CODE_BLOCK_W-1:0] block_int,
    output logic [  CODE_DIV_W-1:0] block_rem
);

  localparam int unsigned AID_W = 54;
  localparam int unsigned DIVISOR_W = LOOP_MAG_W + 2;
  localparam int unsigned DIV_COUNT_W = 6;
  localparam int unsigned BLOCK_PRODUCT_W = 24;
  localparam int unsigned DLL_BITS = 15;

  logic signed [            FCW_W:0] aid_diff;
  logic        [          AID_W-1:0] aid_dividend;
  logic        [    CODE_FRAC_W-1:0] rate_q;
  logic        [BLOCK_PRODUCT_W-1:0] block_product;
  logic        [   CODE_BLOCK_W-1:0] block_base;
  logic        [                7:0] band_k;
  logic        [          FCW_W-1:0] band_fcw_if;

  logic                              div_start;
  logic        [      DIVISOR_W-1:0] div_rem_init;
  logic        [          AID_W-1:0] div_dividend;
  logic        [      DIVISOR_W-1:0] div_divisor;
  logic        [    DIV_COUNT_W-1:0] div_count;
  // Drop quotient bits above 48 and remainder bits above 12. Only the DLL division or an unusable
  // divider sets them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [          AID_W-1:0] div_quotient;
  logic        [      DIVISOR_W-1:0] div_remainder;
  /* verilator lint_on UNUSEDSIGNAL */

  // Look up the band
  always_comb begin
    unique case (band)
      BAND_L1E1: begin
        band_k = 8'(BAND_K_L1E1);
        band_fcw_if = fcw_if[0];
      end
      BAND_L5E5A: begin
        band_k = 8'(BAND_K_L5E5A);
        band_fcw_if = fcw_if[1];
      end
      BAND_L2: begin
        band_k = 8'(BAND_K_L2);
        band_fcw_if = fcw_if[2];
      end
      default: begin
        band_k = 8'd0;
        band_fcw_if = '0;
      end
    endcase
  end

  // Aid the code rate with the carrier
  always_ff @(posedge clk) begin
    unique case (step)
      E_AID0: aid_diff <= {fcw[FCW_W-1], fcw} - {band_fcw_if[FCW_W-1], band_fcw_if};
      E_AID1: aid_dividend <= {band_k, 46'd0} + {{(AID_W - FCW_W - 1) {aid_diff[FCW_W]}}, aid_diff};
      E_DIV_CODE: begin
        if (div_done) begin
          rate_q   <= div_quotient[CODE_FRAC_W-1:0];
          rate_rem <= div_remainder[CODE_DIV_W-1:0];
        end
      end
      // Scale the rate terms by the 4,092-sample block with two shifts
      E_BLOCK0: begin
        rate_int <= rate_q + dll_term;
        block_product <= {rate_rem, 12'd0} - {10'd0, rate_rem, 2'd0};
      end
      E_BLOCK1: block_base <= {rate_int, 12'd0} - {10'd0, rate_int, 2'd0};
      E_BLOCK2: begin
        if (div_done) begin
          block_rem <= div_remainder[CODE_DIV_W-1:0];
          block_int <= CODE_BLOCK_W'(div_quotient[BLOCK_PRODUCT_W-1:0]);
        end
      end
      E_BLOCK3: block_int <= block_base + block_int;
      default: ;
    endcase
  end

  // Share the divider
  always_comb begin
    div_start = 1'b0;
    div_rem_init = '0;
    div_dividend = aid_dividend;
    div_divisor = DIVISOR_W'(code_div);
    div_count = DIV_COUNT_W'(AID_W);
    unique case (step)
      E_AID2:  div_start = 1'b1;
      E_DLL2: begin
        div_start = (dll_den != '0) && (dll_abs < dll_den);
        div_rem_init = DIVISOR_W'(dll_abs);
        div_dividend = '0;
        div_divisor = DIVISOR_W'(dll_den);
        div_count = DIV_COUNT_W'(DLL_BITS);
      end
      E_BLOCK1: begin
        div_start = 1'b1;
        div_dividend = {block_product, (AID_W - BLOCK_PRODUCT_W)'(0)};
        div_count = DIV_COUNT_W'(BLOCK_PRODUCT_W);
      end
      default: ;
    endcase
  end

  bbp_loop_div #(
      .DIVIDEND_W(AID_W),
      .DIVISOR_W (DIVISOR_W),
      .COUNT_W   (DIV_COUNT_W)
  ) u_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (div_start),
      .remainder_init(div_rem_init),
      .dividend      (div_dividend),
      .divisor       (div_divisor),
      .count         (div_count),
      .done          (div_done),
      .quotient      (div_quotient),
      .remainder     (div_remainder)
  );

  assign div_quotient_low = div_quotient[LOOP_PHASE_W-1:0];

endmodule
