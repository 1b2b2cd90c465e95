// Loop dump queue proof

module formal_loop_queue
  import bbp_pkg::*;
#(
    parameter int unsigned INDEX_W    = 5,
    parameter int unsigned NUM_SLICES = 3,
    parameter int unsigned DEPTH      = 4,
    parameter int unsigned TAG_W      = 2
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [NUM_SLICES-1:0]             valid,
    input logic [NUM_SLICES-1:0][CHAN_W-1:0] channel_in,
    input logic [NUM_SLICES-1:0][ SEQ_W-1:0] seq_in,
    input logic                              track_pick,
    input logic [    ROUNDS-1:0][ TAG_W-1:0] restore_count,
    input logic                              pop
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = $clog2(DEPTH);

  bbp_dump_if #(.NUM_SLICES(NUM_SLICES)) dump ();

  dump_t [NUM_SLICES-1:0]      dump_in;
  dump_t                       head_dump;
  logic  [     TAG_W-1:0]      head_tag;
  logic                        not_empty;
  logic                        inflight;
  logic  [   COUNT_W-1:0]      count;
  // verilator lint_off UNUSEDSIGNAL
  logic  [   COUNT_W-1:0]      peak;
  // verilator lint_on UNUSEDSIGNAL
  logic                        started;
  logic  [NUM_SLICES-1:0]      offer_held;
  dump_t [NUM_SLICES-1:0]      dump_held;
  logic  [NUM_SLICES-1:0]      taken;
  logic  [   INDEX_W-1:0]      accept_count;
  logic  [   INDEX_W-1:0]      pop_count;
  logic  [   COUNT_W-1:0]      track_ahead;
  dump_t                       track_dump;
  logic  [     TAG_W-1:0]      track_tag;
  logic                        track_accepted;
  logic                        track_popped;
  logic                        track_done;
  logic  [   COUNT_W-1:0]      track_ram;
  logic                        track_head;
  logic  [NUM_SLICES-1:0][3:0] waited;
  logic  [NUM_SLICES-1:0]      offer_past;
  logic  [NUM_SLICES-1:0]      grant_past;
  logic                        room_past;
  logic                        reset_past;

  // Fill only the channel and sequence fields, because the queue copies the rest untouched
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      dump_in[s]         = '0;
      dump_in[s].channel = channel_in[s];
      dump_in[s].seq     = seq_in[s];
    end
  end

  assign dump.valid = valid;
  assign dump.dump  = dump_in;
  assign taken      = dump.valid & dump.ready;

  bbp_loop_queue #(
      .NUM_SLICES(NUM_SLICES),
      .DEPTH     (DEPTH),
      .TAG_W     (TAG_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dump         (dump),
      .restore_count(restore_count),
      .pop          (pop),
      .head_dump    (head_dump),
      .head_tag     (head_tag),
      .not_empty    (not_empty),
      .inflight     (inflight),
      .count        (count),
      .peak         (peak)
  );

  // Start in reset
  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Keep each offer until it is taken, and pop only what is stored
  always_ff @(posedge clk) begin
    offer_held <= rst_n ? (valid & ~taken) : '0;
    dump_held  <= dump_in;
  end

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (started && rst_n && offer_held[s]) begin
        assume (valid[s] && dump_in[s] == dump_held[s]);
      end
    end
    if (pop) begin
      assume (rst_n && not_empty);
    end
  end

  // Count dumps in and out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_count <= '0;
      pop_count    <= '0;
    end else begin
      if (taken != '0) begin
        accept_count <= accept_count + 1'b1;
      end
      if (pop) begin
        pop_count <= pop_count + 1'b1;
      end
    end
  end

  // Follow one dump, picked freely, through the queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_accepted <= 1'b0;
      track_done     <= 1'b0;
      track_popped   <= 1'b0;
    end else begin
      track_popped <= 1'b0;
      if (taken != '0 && track_pick && !track_accepted) begin
        track_accepted <= 1'b1;
        track_ahead    <= count - COUNT_W'(pop);
        for (int s = 0; s < NUM_SLICES; s++) begin
          if (taken[s]) begin
            track_dump <= dump_in[s];
            track_tag  <= restore_count[dump_in[s].channel[ROUND_W-1:0]];
          end
        end
      end else if (track_accepted && !track_done && pop) begin
        if (track_ahead == '0) begin
          track_done   <= 1'b1;
          track_popped <= 1'b1;
        end else begin
          track_ahead <= track_ahead - 1'b1;
        end
      end
    end
  end

  // Find the stage that holds the followed dump
  assign track_head = track_ahead < COUNT_W'(dut.head_valid);
  assign track_ram  = track_ahead - COUNT_W'(dut.head_valid) - COUNT_W'(dut.fetch_valid);

  // Remember the offers, grants and room of the previous cycle
  always_ff @(posedge clk) begin
    offer_past <= rst_n ? valid : '0;
    grant_past <= rst_n ? dump.ready : '0;
    room_past  <= rst_n && dut.room;
    reset_past <= !rst_n;
  end

  // Count cycles an offer waits while the queue has room
  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (!rst_n || !valid[s] || taken[s]) begin
        waited[s] <= '0;
      end else if (dut.room && !(&waited[s])) begin
        waited[s] <= waited[s] + 1'b1;
      end
    end
  end

  // Check grants, room, order and tags
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_one_grant : assert ((taken & (taken - 1'b1)) == '0);
      a_grant_offered : assert ((dump.ready & ~dump.valid) == '0);
      a_grant_registered : assert ((dump.ready & ~offer_past) == '0);
      a_grant_single : assert ((dump.ready & grant_past) == '0);
      a_grant_cleared : assert (!reset_past || dump.ready == '0);
      a_room : assert (count <= COUNT_W'(DEPTH));
      a_grant_room : assert (dump.ready == '0 || count < COUNT_W'(DEPTH));
      a_last_grant : assert (dut.last_grant < 2'(NUM_SLICES));
      a_count : assert (count == COUNT_W'(accept_count - pop_count));
      a_grant_with_room : assert ((offer_past & ~grant_past) == '0 || !room_past || taken != '0);
      a_pop_accepted : assert (!pop || INDEX_W'(accept_count - pop_count) > INDEX_W'(inflight));
      a_occupancy :
      assert (count == COUNT_W'(dut.write_valid) + dut.stored + COUNT_W'(dut.fetch_valid) +
                       COUNT_W'(dut.head_valid));
      a_stored_bound : assert (dut.stored <= count);
      a_pointers : assert (PTR_W'(dut.write_ptr - dut.read_ptr) == PTR_W'(dut.stored));
      a_not_empty : assert (not_empty == dut.head_valid);
      if (track_accepted && !track_done) begin
        a_ahead : assert (track_ahead < count);
        if (track_head) begin
          a_in_head : assert (dut.head_entry == {track_tag, track_dump});
        end else if (track_ahead < COUNT_W'(dut.head_valid) + COUNT_W'(dut.fetch_valid)) begin
          a_in_fetch : assert (dut.read_entry == {track_tag, track_dump});
        end else if (track_ram < dut.stored) begin
          a_stored :
          assert (dut.u_entries.mem[PTR_W'(dut.read_ptr + PTR_W'(track_ram))] ==
                            {track_tag, track_dump});
        end else begin
          a_in_write :
          assert (inflight && dut.write_dump == track_dump && dut.write_tag == track_tag);
        end
        if (pop && track_ahead == '0) begin
          a_order : assert (head_dump == track_dump && head_tag == track_tag);
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    logic [3:0] turn_raw;
    logic [3:0] turn;

    // Measure how far the slice is from its turn
    assign turn_raw = 4'(s + NUM_SLICES) - 4'(dut.last_grant);
    assign turn = (turn_raw > 4'(NUM_SLICES)) ? turn_raw - 4'(NUM_SLICES) : turn_raw;

    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        a_wait_bound : assert (waited[s] <= 4'(NUM_SLICES));
        a_wait_turn : assert (!valid[s] || dump.ready[s] || waited[s] + turn <= 4'(NUM_SLICES));
      end
    end
  end

  // Cover a full queue and a late followed dump
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      c_full_offered : cover (count == COUNT_W'(DEPTH) && valid == '1);
      c_order : cover (track_popped && accept_count > INDEX_W'(DEPTH + 1));
      c_pop_inflight : cover (pop && inflight);
    end
  end

endmodule
