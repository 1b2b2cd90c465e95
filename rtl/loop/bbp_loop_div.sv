// Loop shift-subtract divider

module bbp_loop_div #(
    parameter int unsigned DIVIDEND_W = 54,
    parameter int unsigned DIVISOR_W  = 38,
    parameter int unsigned COUNT_W    = 6
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start,
    input  logic [ DIVISOR_W-1:0] remainder_init,
    input  logic [DIVIDEND_W-1:0] dividend,
    input  logic [ DIVISOR_W-1:0] divisor,
    input  logic [   COUNT_W-1:0] count,
    output logic                  done,
    output logic [DIVIDEND_W-1:0] quotient,
    output logic [ DIVISOR_W-1:0] remainder
);

  logic [DIVIDEND_W-1:0] bits;
  logic [ DIVISOR_W-1:0] held_divisor;
  logic [   COUNT_W-1:0] left;
  logic                  busy;
  logic [   DIVISOR_W:0] trial;
  logic [   DIVISOR_W:0] difference;

  // Bring down the next dividend bit
  assign trial = {remainder, bits[DIVIDEND_W-1]};
  assign difference = trial - {1'b0, held_divisor};

  // Count the steps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
      left <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy <= 1'b1;
        left <= count;
      end else if (busy) begin
        left <= left - 1'b1;
        if (left == COUNT_W'(1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  // Subtract where it fits
  always_ff @(posedge clk) begin
    if (start) begin
      remainder <= remainder_init;
      bits <= dividend;
      held_divisor <= divisor;
      quotient <= '0;
    end else if (busy) begin
      bits <= bits << 1;
      if (!difference[DIVISOR_W]) begin
        remainder <= difference[DIVISOR_W-1:0];
        quotient  <= {quotient[DIVIDEND_W-2:0], 1'b1};
      end else begin
        remainder <= trial[DIVISOR_W-1:0];
        quotient  <= {quotient[DIVIDEND_W-2:0], 1'b0};
      end
    end
  end

endmodule
