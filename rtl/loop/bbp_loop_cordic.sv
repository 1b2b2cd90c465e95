// Loop vectoring CORDIC

module bbp_loop_cordic
  import bbp_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start,
    input  logic signed [       ACC_W-1:0] in_i,
    input  logic signed [       ACC_W-1:0] in_q,
    output logic                           done,
    output logic        [  LOOP_MAG_W-1:0] magnitude,
    output logic signed [LOOP_PHASE_W-1:0] phase
);

  localparam int unsigned ITERATIONS = 16;
  localparam int unsigned ITER_W = 4;
  localparam int unsigned XY_W = LOOP_MAG_W;
  localparam int unsigned Z_W = 20;

  typedef logic [Z_W-1:0] angle_t;

  function automatic angle_t angle_step(input logic [ITER_W-1:0] index);
    unique case (index)
      4'd0: return 20'd131072;
      4'd1: return 20'd77376;
      4'd2: return 20'd40884;
      4'd3: return 20'd20753;
      4'd4: return 20'd10417;
      4'd5: return 20'd5213;
      4'd6: return 20'd2607;
      4'd7: return 20'd1304;
      4'd8: return 20'd652;
      4'd9: return 20'd326;
      4'd10: return 20'd163;
      4'd11: return 20'd81;
      4'd12: return 20'd41;
      4'd13: return 20'd20;
      4'd14: return 20'd10;
      default: return 20'd5;
    endcase
  endfunction

  logic signed [  XY_W-1:0] x;
  logic signed [  XY_W-1:0] y;
  angle_t                   z;
  logic        [ITER_W-1:0] iteration;
  logic                     busy;
  logic signed [  XY_W-1:0] load_x;
  logic signed [  XY_W-1:0] load_y;
  logic signed [  XY_W-1:0] x_shifted;
  logic signed [  XY_W-1:0] y_shifted;

  // Scale inputs by four
  assign load_x = XY_W'(in_i) <<< 2;
  assign load_y = XY_W'(in_q) <<< 2;
  assign x_shifted = x >>> iteration;
  assign y_shifted = y >>> iteration;

  // Run iterations
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
      iteration <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy <= 1'b1;
        iteration <= '0;
      end else if (busy) begin
        iteration <= iteration + 1'b1;
        if (iteration == ITER_W'(ITERATIONS - 1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  // Rotate toward the x axis
  always_ff @(posedge clk) begin
    if (start) begin
      if (load_x < 0) begin
        x <= -load_x;
        y <= -load_y;
        z <= angle_t'(1) << (Z_W - 1);
      end else begin
        x <= load_x;
        y <= load_y;
        z <= '0;
      end
    end else if (busy) begin
      if (y >= 0) begin
        x <= x + y_shifted;
        y <= y - x_shifted;
        z <= z + angle_step(iteration);
      end else begin
        x <= x - y_shifted;
        y <= y + x_shifted;
        z <= z - angle_step(iteration);
      end
    end
  end

  // Round phase to 16 bits
  assign magnitude = LOOP_MAG_W'(x);
  assign phase = z[Z_W-1:Z_W-LOOP_PHASE_W] + LOOP_PHASE_W'(z[Z_W-LOOP_PHASE_W-1]);

endmodule
