// Lock engine drained block hand-over

module bbp_lock_done
  import bbp_pkg::*;
  import bbp_lock_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        accept,
    input lock_state_e state,

    // drained block of the loop engine
    input logic                   drained_valid,
    input logic [BLOCK_NUM_W-1:0] drained_block,

    output logic                   done_valid,
    output logic [BLOCK_NUM_W-1:0] done_block
);

  logic                   last_valid;
  logic [BLOCK_NUM_W-1:0] last_block;
  logic                   arrive;
  logic                   busy;
  logic                   finish;
  logic                   held;
  logic [BLOCK_NUM_W-1:0] held_block;

  // Pass a drained block on once the update in progress is written
  assign arrive = drained_valid && (!last_valid || (drained_block != last_block));
  assign busy   = (state != L_IDLE) || accept;
  assign finish = (state == L_WRITE) || (state == L_CLEAR);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_block <= '0;
      held <= 1'b0;
      held_block <= '0;
      done_valid <= 1'b0;
      done_block <= '0;
    end else begin
      last_valid <= drained_valid;
      last_block <= drained_block;
      if (arrive && (!busy || finish)) begin
        held <= 1'b0;
        done_valid <= 1'b1;
        done_block <= drained_block;
      end else if (arrive) begin
        held <= 1'b1;
        held_block <= drained_block;
      end else if (held && finish) begin
        held <= 1'b0;
        done_valid <= 1'b1;
        done_block <= held_block;
      end
    end
  end

endmodule
