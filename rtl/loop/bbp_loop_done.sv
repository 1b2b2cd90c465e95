// Drained block tracker

module bbp_loop_done
  import bbp_pkg::*;
#(
    parameter  int unsigned NUM_SLICES = 16,
    parameter  int unsigned BOUND_W    = 24,
    localparam int unsigned COUNT_W    = 8
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [ NUM_SLICES-1:0]              dump_valid,
    input  logic [ NUM_SLICES-1:0]              dump_ready,
    input  logic [ NUM_SLICES-1:0][BOUND_W-1:0] dump_boundary,
    input  logic [BLOCK_NUM_W-1:0]              block,
    input  logic                                finished,
    output logic                                done_valid,
    output logic [BLOCK_NUM_W-1:0]              done_block
);

  typedef enum logic [1:0] {
    T_IDLE,
    T_LIMIT,
    T_WATCH,
    T_DRAIN
  } track_state_e;

  track_state_e                   state;
  logic                           block_seen;
  logic         [BLOCK_NUM_W-1:0] block_q;
  logic                           ended_valid;
  logic         [BLOCK_NUM_W-1:0] ended_block;
  logic         [BLOCK_NUM_W-1:0] ended_next;
  logic         [BLOCK_NUM_W-1:0] tracked_block;
  logic         [BLOCK_NUM_W-1:0] tracked_next;
  logic         [    BOUND_W-1:0] limit;
  logic         [ NUM_SLICES-1:0] pending;
  logic         [ NUM_SLICES-1:0] clear_now;
  logic         [    COUNT_W-1:0] accepted;
  logic         [    COUNT_W-1:0] finished_count;
  logic         [    COUNT_W-1:0] mark;
  logic         [    COUNT_W-1:0] behind;
  logic                           block_end;
  logic                           tracking;
  logic                           take;

  assign block_end = block_seen && (block_q != block);
  assign take = (state == T_IDLE) && (ended_valid || block_end);

  // Count dumps taken from the slices and entries finished by the engine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= '0;
      finished_count <= '0;
    end else begin
      if ((dump_valid & dump_ready) != '0) begin
        accepted <= accepted + 1'b1;
      end
      if (finished) begin
        finished_count <= finished_count + 1'b1;
      end
    end
  end

  // Keep the newest ended block until it can be followed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_seen <= 1'b0;
      block_q <= '0;
      ended_valid <= 1'b0;
      ended_block <= '0;
      ended_next <= '0;
    end else begin
      block_seen <= 1'b1;
      block_q <= block;
      if (block_end && !take) begin
        ended_valid <= 1'b1;
        ended_block <= block_q;
        ended_next  <= block;
      end else if (take) begin
        ended_valid <= 1'b0;
      end
    end
  end

  // Mark a slice clear once its port shows nothing of the followed block
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      logic [BOUND_W-1:0] distance;
      distance = dump_boundary[s] - limit;
      clear_now[s] = !dump_valid[s] || !distance[BOUND_W-1];
    end
  end

  assign behind   = finished_count - mark;
  assign tracking = (state != T_IDLE);

  // Follow one ended block through the slices and the queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= T_IDLE;
      pending <= '0;
      done_valid <= 1'b0;
      done_block <= '0;
    end else begin
      unique case (state)
        T_IDLE: begin
          if (take) begin
            tracked_block <= block_end ? block_q : ended_block;
            tracked_next <= block_end ? block : ended_next;
            state <= T_LIMIT;
          end
        end
        T_LIMIT: begin
          // Multiply by the 4,092-sample block with two shifts
          limit   <= BOUND_W'((tracked_next << 12) - (tracked_next << 2));
          pending <= '1;
          state   <= T_WATCH;
        end
        T_WATCH: begin
          pending <= pending & ~clear_now;
          if (pending == '0) begin
            mark  <= accepted;
            state <= T_DRAIN;
          end
        end
        T_DRAIN: begin
          if (!behind[COUNT_W-1]) begin
            done_valid <= 1'b1;
            done_block <= tracked_block;
            state <= T_IDLE;
          end
        end
        default: state <= T_IDLE;
      endcase
    end
  end

endmodule
