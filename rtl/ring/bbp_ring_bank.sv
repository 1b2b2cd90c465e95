// Sample rings and replay

module bbp_ring_bank
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_BANDS = 3
) (
    input logic              clk,
    input logic              rst_n,
          bbp_fe_if.sink     fe_in,
          bbp_replay_if.ring replay
);

  localparam int unsigned LANE_W = 3;
  localparam int unsigned RING_SLOT_W = 2;
  localparam int unsigned WORD_W = $clog2(RING_BLOCK_WORDS + 1);
  localparam int unsigned BUFFER_DEPTH = 2;
  localparam logic [BLOCK_POS_W-1:0] LAST_POS = BLOCK_POS_W'(BLOCK_SAMPLES - 1);
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(RING_SAMPLES_PER_WORD - 1);
  localparam logic [RING_ADDR_W-1:0] LAST_ADDR = RING_ADDR_W'(RING_BLOCKS * RING_BLOCK_WORDS - 1);

  typedef ring_word_t [NUM_BANDS-1:0] wide_word_t;

  function automatic logic [RING_ADDR_W-1:0] slot_base(logic [RING_SLOT_W-1:0] slot);
    return RING_ADDR_W'(slot) * RING_ADDR_W'(RING_BLOCK_WORDS);
  endfunction

  function automatic logic [RING_SLOT_W-1:0] next_slot(logic [RING_SLOT_W-1:0] slot);
    return (slot == RING_SLOT_W'(RING_BLOCKS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Step back by a distance of 0 to 3 blocks, modulo 3
  function automatic logic [RING_SLOT_W-1:0] slot_step_back(logic [RING_SLOT_W-1:0] slot,
                                                            logic [RING_SLOT_W-1:0] distance);
    logic [RING_SLOT_W-1:0] result;
    logic [RING_SLOT_W-1:0] steps;
    steps  = (distance == RING_SLOT_W'(RING_BLOCKS)) ? '0 : distance;
    result = slot;
    for (int step = 0; step < int'(RING_BLOCKS) - 1; step++) begin
      if (steps > RING_SLOT_W'(step)) begin
        result = (result == '0) ? RING_SLOT_W'(RING_BLOCKS - 1) : result - 1'b1;
      end
    end
    return result;
  endfunction

  // Writer state
  logic       [     LANE_W-1:0] write_lane;
  logic       [BLOCK_POS_W-1:0] write_pos;
  logic       [RING_ADDR_W-1:0] write_addr;
  logic                         write_pending;
  logic       [RING_ADDR_W-1:0] pending_addr;
  logic                         pending_last;
  logic                         word_done;
  logic                         ram_write;
  logic       [BLOCK_NUM_W-1:0] writer_block;
  logic       [RING_SLOT_W-1:0] writer_slot;
  logic       [RING_MARK_W-1:0] write_mark;
  logic       [RING_MARK_W-1:0] mark_so_far;
  logic       [RING_MARK_W-1:0] mark_next;

  // Reader state
  logic                         active;
  logic                         setup;
  logic       [RING_SLOT_W-1:0] read_slot;
  logic       [RING_SLOT_W-1:0] block_distance;
  logic       [RING_ADDR_W-1:0] read_addr;
  logic       [     WORD_W-1:0] words_issued;
  logic                         ram_read;
  logic                         read_returning;
  logic       [            1:0] buffer_count;
  wide_word_t                   buffer         [BUFFER_DEPTH];
  logic       [     LANE_W-1:0] out_lane;
  logic       [BLOCK_POS_W-1:0] out_pos;
  logic                         emit;
  logic                         emit_last;
  logic                         buffer_pop;
  logic       [RING_MARK_W-1:0] out_mark;

  // Every band stores the same mark, and the replay reads it from band 0 alone.
  /* verilator lint_off UNUSEDSIGNAL */
  wide_word_t                   ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // Count samples into words and blocks
  assign word_done = fe_in.valid && (write_lane == LAST_LANE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_lane <= '0;
      write_pos  <= '0;
      write_addr <= '0;
    end else if (fe_in.valid) begin
      write_lane <= word_done ? '0 : write_lane + 1'b1;
      if (write_pos == LAST_POS) begin
        write_pos <= '0;
      end else begin
        write_pos <= write_pos + 1'b1;
      end
      if (word_done) begin
        write_addr <= (write_addr == LAST_ADDR) ? '0 : write_addr + 1'b1;
      end
    end
  end

  // Mark the breaks of the word being filled
  assign mark_so_far = (write_lane == '0) ? RING_MARK_NONE : write_mark;

  always_comb begin
    mark_next = mark_so_far;
    if (fe_in.valid && fe_in.discontinuity) begin
      mark_next = (mark_so_far == RING_MARK_NONE) ? RING_MARK_W'(write_lane) + 1'b1
          : RING_MARK_MANY;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_mark <= RING_MARK_NONE;
    end else if (fe_in.valid) begin
      write_mark <= mark_next;
    end
  end

  // Queue the finished word
  // Replay reads take the port first. A word waits at most BUFFER_DEPTH cycles, far less than
  // the 48 cycles until the next one at the highest sample rate.
  assign ram_write = write_pending && !ram_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pending <= 1'b0;
      writer_block  <= '0;
      writer_slot   <= '0;
    end else begin
      if (word_done) begin
        write_pending <= 1'b1;
      end else if (ram_write) begin
        write_pending <= 1'b0;
      end
      if (ram_write && pending_last) begin
        writer_block <= writer_block + 1'b1;
        writer_slot  <= next_slot(writer_slot);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_done) begin
      pending_addr <= write_addr;
      pending_last <= write_pos == LAST_POS;
    end
  end

  // Report writer progress
  assign replay.writer_block = writer_block;
  assign replay.blocks_complete = writer_block;

  // Band rings
  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_band
    bbp_ring u_ring (
        .clk         (clk),
        .sample_valid(fe_in.valid),
        .sample      (fe_in.sample[band]),
        .word_done   (word_done),
        .word_mark   (mark_next),
        .ram_en      (ram_read || ram_write),
        .ram_we      (ram_write),
        .ram_addr    (ram_read ? read_addr : pending_addr),
        .ram_rdata   (ram_rdata[band])
    );
  end

  // Only the checker looks at the upper bits of the requested block.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_block_bits;
  assign unused_block_bits = ^replay.block[BLOCK_NUM_W-1:RING_SLOT_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // Accept a replay request
  // Take the block distance from the low bits, because a valid request is at most three blocks
  // behind the writer. Three means that the writer entered the request's slot in the last two
  // cycles and has not yet written to it, so the slot is the writer's own.
  assign block_distance = writer_block[RING_SLOT_W-1:0] - replay.block[RING_SLOT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      setup  <= 1'b0;
    end else begin
      setup <= replay.start && !replay.busy;
      if (replay.start && !replay.busy) begin
        active <= 1'b1;
      end else if (emit_last) begin
        active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (replay.start && !replay.busy) begin
      read_slot <= slot_step_back(writer_slot, block_distance);
    end
  end

  // Read ahead
  assign ram_read = active && !setup && (words_issued != WORD_W'(RING_BLOCK_WORDS))
      && ((buffer_count + 2'(read_returning)) < 2'(BUFFER_DEPTH));

  always_ff @(posedge clk) begin
    if (setup) begin
      read_addr    <= slot_base(read_slot);
      words_issued <= '0;
    end else if (ram_read) begin
      read_addr    <= read_addr + 1'b1;
      words_issued <= words_issued + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_returning <= 1'b0;
    end else begin
      read_returning <= ram_read;
    end
  end

  // Buffer returned words
  assign emit = active && !setup && (buffer_count != '0);
  assign buffer_pop = emit && (out_lane == LAST_LANE);
  assign emit_last = emit && (out_pos == LAST_POS);

  always_ff @(posedge clk) begin
    if (!rst_n || setup) begin
      buffer_count <= '0;
    end else begin
      buffer_count <= buffer_count + 2'(read_returning) - 2'(buffer_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_pop) begin
      buffer[0] <= buffer[1];
    end
    if (read_returning) begin
      if (buffer_count == 2'd0 || (buffer_count == 2'd1 && buffer_pop)) begin
        buffer[0] <= ram_rdata;
      end else begin
        buffer[1] <= ram_rdata;
      end
    end
  end

  // Stream samples
  assign out_mark = buffer[0][0].mark;

  always_ff @(posedge clk) begin
    if (!rst_n || setup) begin
      out_lane <= '0;
      out_pos  <= '0;
    end else if (emit) begin
      out_lane <= (out_lane == LAST_LANE) ? '0 : out_lane + 1'b1;
      out_pos  <= out_pos + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay.valid <= 1'b0;
      replay.last  <= 1'b0;
    end else begin
      replay.valid <= emit;
      replay.last  <= emit_last;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      replay.pos <= out_pos;
      replay.discontinuity <= (out_mark == RING_MARK_MANY)
          || (out_mark == RING_MARK_W'(out_lane) + 1'b1);
      for (int band = 0; band < NUM_BANDS; band++) begin
        replay.sample[band] <= buffer[0][band].samples[out_lane];
      end
    end
  end

  assign replay.busy = active || replay.valid;

endmodule
