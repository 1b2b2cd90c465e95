// Drained block tracker proof

module formal_loop_done
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 2,
    parameter int unsigned DEPTH      = 2,
    parameter int unsigned BUSY_MAX   = 1,
    parameter int unsigned BOUND_W    = 20
) (
    input logic                  clk,
    input logic [NUM_SLICES-1:0] push,
    input logic [NUM_SLICES-1:0] late_in_block,
    input logic                  block_step,
    input logic                  pick,
    input logic                  finish_early
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned ENTRY_BOUND = DEPTH + 2 + 2 * NUM_SLICES;
  localparam int unsigned CYCLE_BOUND = ENTRY_BOUND * (BUSY_MAX + 1) + 8;

  bbp_dump_if #(.NUM_SLICES(NUM_SLICES)) dump ();

  logic                                          rst_n;
  logic                                          started;
  logic  [    BLOCK_NUM_W-1:0]                   block;
  logic  [        BOUND_W-1:0]                   block_start;
  logic  [     NUM_SLICES-1:0][1:0]              fill;
  logic  [     NUM_SLICES-1:0][1:0][BOUND_W-1:0] entry;
  logic  [     NUM_SLICES-1:0][1:0]              marked;
  dump_t [     NUM_SLICES-1:0]                   dump_in;
  logic  [     NUM_SLICES-1:0]                   taken;
  logic                                          pop;
  logic                                          busy;
  logic  [                3:0]                   busy_cycles;
  logic                                          finished;
  logic  [        COUNT_W-1:0]                   accept_count;
  logic  [        COUNT_W-1:0]                   finish_count;
  logic                                          done_valid;
  logic  [    BLOCK_NUM_W-1:0]                   done_block;

  // Followed dump
  logic                                          token_taken;
  logic  [    BLOCK_NUM_W-1:0]                   token_block;
  logic                                          token_granted;
  logic  [        COUNT_W-1:0]                   token_index;
  logic                                          token_finished;

  // Followed block
  logic  [                7:0]                   track_cycles;
  logic  [                7:0]                   waited;
  logic  [    BLOCK_NUM_W-1:0]                   token_ahead;

  // Unused queue outputs
  // verilator lint_off UNUSEDSIGNAL
  dump_t                                         head_dump;
  logic  [                1:0]                   head_tag;
  logic  [$clog2(DEPTH+1)-1:0]                   count;
  logic  [$clog2(DEPTH+1)-1:0]                   peak;
  logic                                          inflight;
  // verilator lint_on UNUSEDSIGNAL
  logic                                          not_empty;

  // Leave reset after the first cycle
  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Offer the head of every slice buffer
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      dump_in[s] = '0;
      dump_in[s].boundary_time[BOUND_W-1:0] = entry[s][0];
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      dump.valid[s] = rst_n && (fill[s] != 2'd0);
    end
  end

  assign dump.dump = dump_in;
  assign taken     = dump.valid & dump.ready;

  // Fill the slice buffers with dumps of the current block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block <= '0;
      block_start <= '0;
      fill <= '0;
      marked <= '0;
      token_taken <= 1'b0;
      token_granted <= 1'b0;
    end else begin
      if (block_step) begin
        block <= block + 1'b1;
        block_start <= block_start + BOUND_W'(4092);
      end
      for (int s = 0; s < NUM_SLICES; s++) begin
        logic [1:0] level;
        logic       mark_new;
        level = fill[s];
        if (taken[s]) begin
          entry[s][0]  <= entry[s][1];
          marked[s][0] <= marked[s][1];
          if (marked[s][0]) begin
            token_granted <= 1'b1;
            token_index   <= accept_count;
          end
          level = level - 1'b1;
        end
        mark_new = pick && !token_taken && (s == 0);
        if (push[s] && (level != 2'd2)) begin
          entry[s][level[0]]  <= block_start + (late_in_block[s] ? BOUND_W'(4091) : '0);
          marked[s][level[0]] <= mark_new;
          if (mark_new) begin
            token_taken <= 1'b1;
            token_block <= block;
          end
          level = level + 1'b1;
        end
        fill[s] <= level;
      end
    end
  end

  // Serve one entry at a time for at most BUSY_MAX cycles
  assign pop = rst_n && !busy && not_empty;
  assign finished = busy && (finish_early || (busy_cycles == 4'(BUSY_MAX - 1)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      busy_cycles <= '0;
      accept_count <= '0;
      finish_count <= '0;
      token_finished <= 1'b0;
    end else begin
      if (pop) begin
        busy <= 1'b1;
        busy_cycles <= '0;
      end else if (finished) begin
        busy <= 1'b0;
      end else if (busy) begin
        busy_cycles <= busy_cycles + 1'b1;
      end
      if (taken != '0) begin
        accept_count <= accept_count + 1'b1;
      end
      if (finished) begin
        finish_count <= finish_count + 1'b1;
        if (token_granted && (finish_count == token_index)) begin
          token_finished <= 1'b1;
        end
      end
    end
  end

  bbp_loop_queue #(
      .NUM_SLICES(NUM_SLICES),
      .DEPTH     (DEPTH),
      .TAG_W     (2)
  ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .dump         (dump),
      .restore_count('0),
      .pop          (pop),
      .head_dump    (head_dump),
      .head_tag     (head_tag),
      .not_empty    (not_empty),
      .inflight     (inflight),
      .count        (count),
      .peak         (peak)
  );

  logic [NUM_SLICES-1:0][BOUND_W-1:0] boundary;

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      boundary[s] = dump_in[s].boundary_time[BOUND_W-1:0];
    end
  end

  bbp_loop_done #(
      .NUM_SLICES(NUM_SLICES),
      .BOUND_W   (BOUND_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dump_valid   (dump.valid),
      .dump_ready   (dump.ready),
      .dump_boundary(boundary),
      .block        (block),
      .finished     (finished),
      .done_valid   (done_valid),
      .done_block   (done_block)
  );

  assign token_ahead = done_block - token_block;

  // Count the cycles one block is followed
  always_ff @(posedge clk) begin
    if (!rst_n || !dut.tracking) begin
      track_cycles <= '0;
    end else if (track_cycles != '1) begin
      track_cycles <= track_cycles + 1'b1;
    end
  end

  // Count entries finished while one block is followed
  always_ff @(posedge clk) begin
    if (!rst_n || !dut.tracking) begin
      waited <= '0;
    end else if (finished && (waited != '1)) begin
      waited <= waited + 1'b1;
    end
  end

  // Check order, counts and both bounds
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_counts : assert (COUNT_W'(accept_count - finish_count) == COUNT_W'(count) + COUNT_W'(busy));
      a_tracker_counts :
      assert (dut.accepted == accept_count && dut.finished_count == finish_count);
      if (token_taken && done_valid && !token_ahead[BLOCK_NUM_W-1]) begin
        a_published_after_dump : assert (token_finished);
      end
      a_entry_bound : assert (waited <= 8'(ENTRY_BOUND));
      a_cycle_bound : assert (track_cycles <= 8'(CYCLE_BOUND));
    end
  end

  // Reach a publication while the slices keep dumping
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      c_published : cover (done_valid && done_block == 32'd2 && (fill[0] != 2'd0));
    end
  end

endmodule
