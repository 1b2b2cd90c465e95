// Lock engine drained block hand-over proof

module formal_lock_done
  import bbp_pkg::*;
(
    input logic                   clk,
    input logic                   update_valid,
    input logic                   update_clear,
    input logic                   done_valid,
    input logic [BLOCK_NUM_W-1:0] done_block
);

  localparam int unsigned UPDATE_CYCLES = 24;

  bbp_regbus_if regs ();
  bbp_lock_if lock ();
  bbp_lockq_if query ();

  logic                   rst_n;
  logic                   started;
  logic                   valid_held;
  logic [            7:0] held_cycles;
  logic                   arrive_idle_q;
  logic [BLOCK_NUM_W-1:0] arrive_block_q;

  // Leave reset after the first cycle
  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Drive updates with the handshake rule and keep every other input quiet
  always_ff @(posedge clk) begin
    valid_held <= rst_n && lock.valid && !lock.ready;
  end

  always_comb begin
    if (valid_held) begin
      assume (update_valid);
    end
  end

  assign lock.valid = update_valid;
  assign lock.clear = update_clear;
  assign lock.channel = '0;
  assign lock.boundary_time = '0;
  assign lock.phase = '0;
  assign lock.dphase = '0;
  assign lock.dphase_valid = 1'b0;
  assign lock.mag_prompt = '0;
  assign lock.mag_noise = '0;
  assign lock.late = 1'b0;
  assign lock.epoch = '0;
  assign lock.ovl_index = '0;
  assign lock.sign_p = 1'b0;
  assign lock.sign_dp = 1'b0;
  assign lock.avg_shift = '0;
  assign lock.cn0_offset = '0;
  assign lock.cn0_threshold = '0;
  assign lock.pli_threshold = '0;
  assign lock.slip_threshold = '0;
  assign lock.done_valid = done_valid;
  assign lock.done_block = done_block;
  assign regs.req = 1'b0;
  assign regs.we = 1'b0;
  assign regs.addr = '0;
  assign regs.wdata = '0;
  assign regs.wstrb = '0;
  assign query.req = 1'b0;
  assign query.channel = '0;
  assign query.time_index = '0;

  bbp_lock #(
      .NUM_SLICES(1)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .regs (regs),
      .lock (lock),
      .query(query)
  );

  // Count the cycles a drained block waits
  always_ff @(posedge clk) begin
    if (!rst_n || !dut.u_done.held) begin
      held_cycles <= '0;
    end else if (held_cycles != '1) begin
      held_cycles <= held_cycles + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    arrive_idle_q  <= rst_n && dut.u_done.arrive && !dut.u_done.busy;
    arrive_block_q <= done_block;
  end

  // Check the delay and that a block is passed on as it came
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_done_bound : assert (held_cycles < 8'(UPDATE_CYCLES));
      if (arrive_idle_q) begin
        a_done_at_once : assert (query.done_valid && (query.done_block == arrive_block_q));
      end
      if (dut.u_done.held) begin
        a_held_busy : assert (!lock.ready);
      end
    end
  end

  // Reach a block that waits for an update in progress
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      c_held : cover (dut.u_done.held && held_cycles == 8'd20);
    end
  end

endmodule
