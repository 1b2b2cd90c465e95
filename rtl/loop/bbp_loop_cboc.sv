// CBOC-matched prompt

module bbp_loop_cboc
  import bbp_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,
    input  corr_sum_t                     prompt,
    input  corr_sum_t                     boc61,
    input  logic signed [LOOP_COEF_W-1:0] weight_v,
    input  logic signed [LOOP_COEF_W-1:0] weight_w,
    output logic                          done,
    output corr_sum_t                     sum
);

  localparam int unsigned PRODUCT_W = ACC_W + LOOP_COEF_W;
  localparam int unsigned TOTAL_W = PRODUCT_W + 1;
  localparam int unsigned WEIGHT_SHIFT = 15;
  localparam int unsigned TERMS = 4;

  logic        [            2:0] issue;
  logic                          issue_active;
  logic                          operand_valid;
  logic        [            1:0] operand_term;
  logic signed [      ACC_W-1:0] operand_sum;
  logic signed [LOOP_COEF_W-1:0] operand_weight;
  logic                          product_valid;
  logic        [            1:0] product_term;
  logic signed [  PRODUCT_W-1:0] product;
  logic signed [  PRODUCT_W-1:0] first;
  logic                          total_valid;
  logic                          total_quadrature;
  logic signed [    TOTAL_W-1:0] total;

  // Issue V P.i, W B.i, V P.q and W B.q in turn
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue <= '0;
      issue_active <= 1'b0;
      operand_valid <= 1'b0;
      product_valid <= 1'b0;
      total_valid <= 1'b0;
      done <= 1'b0;
    end else begin
      operand_valid <= issue_active;
      product_valid <= operand_valid;
      total_valid <= product_valid && product_term[0];
      done <= total_valid && total_quadrature;
      if (start) begin
        issue_active <= 1'b1;
        issue <= '0;
      end else if (issue_active) begin
        issue <= issue + 1'b1;
        if (issue == 3'(TERMS - 1)) begin
          issue_active <= 1'b0;
        end
      end
    end
  end

  // Select the operands
  always_ff @(posedge clk) begin
    operand_term <= issue[1:0];
    unique case (issue[1:0])
      2'd0: begin
        operand_sum <= prompt.i;
        operand_weight <= weight_v;
      end
      2'd1: begin
        operand_sum <= boc61.i;
        operand_weight <= weight_w;
      end
      2'd2: begin
        operand_sum <= prompt.q;
        operand_weight <= weight_v;
      end
      default: begin
        operand_sum <= boc61.q;
        operand_weight <= weight_w;
      end
    endcase
  end

  // Multiply, one product per cycle
  always_ff @(posedge clk) begin
    product <= operand_sum * operand_weight;
    product_term <= operand_term;
  end

  // Add each pair and drop the weight scale
  always_ff @(posedge clk) begin
    if (product_valid && !product_term[0]) begin
      first <= product;
    end
    if (product_valid && product_term[0]) begin
      total <= TOTAL_W'(first) + TOTAL_W'(product);
      total_quadrature <= product_term[1];
    end
    if (total_valid) begin
      if (total_quadrature) begin
        sum.q <= ACC_W'(total >>> WEIGHT_SHIFT);
      end else begin
        sum.i <= ACC_W'(total >>> WEIGHT_SHIFT);
      end
    end
  end

endmodule
