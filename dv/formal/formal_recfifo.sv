// Record FIFO admission proof

module formal_recfifo
  import bbp_pkg::*;
#(
    parameter int unsigned                NUM_PROD  = 3,
    parameter logic        [NUM_PROD-1:0] WAIT_PROD = 3'b100
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [NUM_PROD-1:0]       valid,
    input logic [NUM_PROD-1:0][ 7:0] type_in,
    input logic [NUM_PROD-1:0][ 4:0] length_in,
    input logic [NUM_PROD-1:0][15:0] payload_in,
    input logic                      head_pop,
    input logic                      release_valid,
    input logic [         4:0]       release_beats,
    input logic                      track_pick
);

  localparam int unsigned DEPTH = 512;
  localparam int unsigned PTR_W = 10;
  localparam int unsigned COUNT_W = 12;

  logic [NUM_PROD-1:0][REC_W-1:0] data;
  logic [NUM_PROD-1:0]            last;
  logic [NUM_PROD-1:0]            ready;
  logic                           drop_valid;
  logic [         7:0]            drop_type;
  logic                           head_valid;
  logic [   PTR_W-1:0]            level;
  logic                           started;

  // Producer state
  logic [NUM_PROD-1:0]            in_record;
  logic [NUM_PROD-1:0]            record_kept;
  logic [NUM_PROD-1:0][      4:0] beat_index;
  logic [NUM_PROD-1:0][      4:0] record_length;
  logic [NUM_PROD-1:0]            offer_held;
  logic [NUM_PROD-1:0][REC_W-1:0] data_held;
  logic [NUM_PROD-1:0]            taken;
  logic [NUM_PROD-1:0]            header_taken;
  logic [NUM_PROD-1:0]            header_fits;

  // FIFO model
  logic [ COUNT_W-1:0]            held_beats;
  logic [ COUNT_W-1:0]            stored_beats;
  logic [ COUNT_W-1:0]            popped_beats;
  logic [ COUNT_W-1:0]            free_beats;
  logic [ COUNT_W-1:0]            remaining_beats;
  logic                           stored_now;
  logic [ COUNT_W-1:0]            kept_progress;
  logic [   REC_W-1:0]            taken_data;

  // Followed beat
  // verilator lint_off UNUSEDSIGNAL
  // The head data and the followed word are read only by the ordering proof (ORDER)
  logic [   REC_W-1:0]            head_data;
  logic [   REC_W-1:0]            track_data;
  logic [   PTR_W-1:0]            track_place;
  // verilator lint_on UNUSEDSIGNAL
  logic                           track_taken;
  logic                           track_done;
  logic [ COUNT_W-1:0]            track_ahead;

  bbp_host_recfifo #(
      .NUM_PROD (NUM_PROD),
      .WAIT_PROD(WAIT_PROD)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec_valid    (valid),
      .rec_data     (data),
      .rec_last     (last),
      .rec_ready    (ready),
      .drop_valid   (drop_valid),
      .drop_type    (drop_type),
      .head_valid   (head_valid),
      .head_data    (head_data),
      .head_pop     (head_pop),
      .release_valid(release_valid),
      .release_beats(release_beats),
      .rewind       (1'b0),
      .level        (level)
  );

  // Build beats from the type, length and a payload
  always_comb begin
    for (int p = 0; p < NUM_PROD; p++) begin
      data[p] = '0;
      data[p][7:0] = type_in[p];
      data[p][15:8] = 8'(length_in[p]);
      data[p][31:16] = payload_in[p];
      last[p] = in_record[p] ? (beat_index[p] == record_length[p] - 1'b1) : (length_in[p] == 5'd1);
    end
  end

  assign taken = valid & ready;
  assign free_beats = COUNT_W'(DEPTH) - held_beats;

  // Keep the tracking share free of surface records
  function automatic logic [COUNT_W-1:0] surface_reserve(input logic [7:0] record_type);
    return (record_type == REC_ACQ_SURFACE) ? COUNT_W'(448) : '0;
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_PROD; p++) begin
      header_taken[p] = taken[p] && !in_record[p];
      header_fits[p]  = COUNT_W'(length_in[p]) + surface_reserve(type_in[p]) <= free_beats;
    end
  end

  // Start in reset
  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // Follow the record protocol and release only popped beats
  always_ff @(posedge clk) begin
    offer_held <= rst_n ? (valid & ~taken) : '0;
    data_held  <= data;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    for (int p = 0; p < NUM_PROD; p++) begin
      if (!in_record[p]) begin
        assume (length_in[p] >= 5'd1 && length_in[p] <= 5'd16);
      end
      if (started && rst_n && (offer_held[p] || in_record[p])) begin
        assume (valid[p]);
      end
      if (started && rst_n && offer_held[p]) begin
        assume (data[p] == data_held[p]);
      end
    end
    if (head_pop) begin
      assume (head_valid);
    end
    if (release_valid) begin
      assume (release_beats != '0 && release_beats <= 5'd16 &&
              COUNT_W'(release_beats) <= popped_beats);
    end
  end

  // Track records and beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_record    <= '0;
      record_kept  <= '0;
      held_beats   <= '0;
      stored_beats <= '0;
      popped_beats <= '0;
    end else begin
      for (int p = 0; p < NUM_PROD; p++) begin
        if (header_taken[p]) begin
          in_record[p]     <= !last[p];
          record_kept[p]   <= header_fits[p];
          beat_index[p]    <= 5'd1;
          record_length[p] <= length_in[p];
        end else if (taken[p]) begin
          in_record[p]  <= !last[p];
          beat_index[p] <= beat_index[p] + 1'b1;
        end
      end
      held_beats <= held_beats + ((header_taken & header_fits) != '0 ?
          COUNT_W'(length_in[onehot_index(
          header_taken
      )]) : '0) - (release_valid ? COUNT_W'(release_beats) : '0);
      stored_beats <= stored_beats + COUNT_W'(stored_now) -
          (release_valid ? COUNT_W'(release_beats) : '0);
      popped_beats <= popped_beats + COUNT_W'(head_pop) -
          (release_valid ? COUNT_W'(release_beats) : '0);
    end
  end

  assign stored_now = ((header_taken & header_fits) != '0) ||
      ((taken & in_record & record_kept) != '0);

  function automatic int unsigned onehot_index(logic [NUM_PROD-1:0] bits);
    for (int p = 0; p < NUM_PROD; p++) begin
      if (bits[p]) begin
        return p;
      end
    end
    return 0;
  endfunction

  always_comb begin
    taken_data = '0;
    for (int p = 0; p < NUM_PROD; p++) begin
      if (taken[p]) begin
        taken_data = data[p];
      end
    end
  end

  // Follow one stored beat, picked freely, to the head
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_taken <= 1'b0;
      track_done  <= 1'b0;
    end else if (stored_now && track_pick && !track_taken) begin
      track_taken <= 1'b1;
      track_data  <= taken_data;
      track_place <= dut.write_q;
      track_ahead <= stored_beats - popped_beats - COUNT_W'(head_pop);
    end else if (track_taken && !track_done && head_pop) begin
      if (track_ahead == '0) begin
        track_done <= 1'b1;
      end else begin
        track_ahead <= track_ahead - 1'b1;
      end
    end
  end

`ifdef ORDER
  logic [PTR_W-1:0] head_place;
  logic [      3:0] buffered;
  logic [REC_W-1:0] stored_word;

  // Find the followed beat in the RAM, the read stage or the prefetch buffer
  assign head_place = PTR_W'(dut.release_q + PTR_W'(popped_beats));
  assign buffered = 4'(dut.pf_count_q);
  assign stored_word = track_place[0] ? dut.g_bank[1].u_ram.mem[track_place[8:1]] :
      dut.g_bank[0].u_ram.mem[track_place[8:1]];

  always_ff @(posedge clk) begin
    if (started && rst_n && track_taken && !track_done) begin
      a_place :
      assert (PTR_W'(track_place - head_place) == PTR_W'(track_ahead) &&
                       track_ahead < stored_beats - popped_beats);
      if (track_ahead >= COUNT_W'(buffered) + COUNT_W'(dut.read_pending_q)) begin
        a_in_ram : assert (stored_word == track_data);
      end else if (track_ahead < COUNT_W'(buffered)) begin
        a_in_buffer : assert (dut.pf_data_q[2'(dut.pf_rd_q+2'(track_ahead))] == track_data);
      end else begin
        a_in_read : assert (dut.bank_rdata[dut.read_bank_q] == track_data);
      end
      if (head_pop && track_ahead == '0) begin
        a_order : assert (head_data == track_data);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      c_order : cover (track_taken && !track_done && head_pop && track_ahead == COUNT_W'(2));
    end
  end
`endif

  // Remaining beats of the record in progress
  always_comb begin
    remaining_beats = '0;
    kept_progress   = '0;
    for (int p = 0; p < NUM_PROD; p++) begin
      if (in_record[p] && record_kept[p]) begin
        remaining_beats = COUNT_W'(record_length[p] - beat_index[p]);
        kept_progress   = COUNT_W'(beat_index[p]);
      end
    end
  end

  // Tie the model to the pointers, so that induction closes
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_busy : assert (dut.busy_q == (in_record != '0));
      a_grant_range : assert (dut.last_grant_q < 2'(NUM_PROD) && dut.grant_q < 2'(NUM_PROD));
      a_popped : assert (popped_beats <= stored_beats && held_beats <= COUNT_W'(DEPTH));
      a_commit : assert (COUNT_W'(PTR_W'(dut.write_q - dut.commit_q)) == kept_progress);
      a_record_end :
      assert (!dut.busy_q || !dut.keep_q ||
                            COUNT_W'(PTR_W'(dut.record_end_q - dut.write_q)) == remaining_beats);
      a_read_side :
      assert (COUNT_W'(PTR_W'(dut.read_q - dut.release_q)) ==
                           popped_beats + COUNT_W'(dut.pf_count_q) + COUNT_W'(dut.read_pending_q));
      a_prefetch :
      assert (4'(dut.pf_count_q) + 4'(dut.read_pending_q) <= 4'd4 &&
                          2'(dut.pf_wr_q - dut.pf_rd_q) == 2'(dut.pf_count_q));
      a_commit_range : assert (PTR_W'(dut.commit_q - dut.release_q) <= level);
      a_read_behind :
      assert (PTR_W'(dut.read_q - dut.release_q) <= PTR_W'(dut.commit_q - dut.release_q));
    end
  end

  for (genvar p = 0; p < NUM_PROD; p++) begin : g_producer
    always_ff @(posedge clk) begin
      if (started && rst_n && in_record[p]) begin
        a_grant :
        assert (dut.grant_q == 2'(p) && dut.keep_q == record_kept[p] &&
                         beat_index[p] < record_length[p]);
      end
    end
  end

  // Check admission, drops and the level
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_one_record : assert ((in_record & (in_record - 1'b1)) == '0);
      a_one_ready : assert ((ready & (ready - 1'b1)) == '0);
      a_ready_in_record : assert ((in_record & ~ready) == '0);
      a_drop_exact : assert (drop_valid == ((header_taken & ~header_fits) != '0));
      a_wait_fits : assert ((header_taken & WAIT_PROD & ~header_fits) == '0);
      a_level : assert (COUNT_W'(level) == stored_beats);
      a_held : assert (held_beats == stored_beats + remaining_beats);
      a_free : assert (COUNT_W'(dut.free_q) == free_beats);
      a_take_offer : assert (in_record != '0 || (valid & ~WAIT_PROD) == '0 || taken != '0);
      if (drop_valid) begin
        a_drop_type : assert (drop_type == type_in[onehot_index(header_taken)]);
      end
    end
  end

  // Cover a waiting acquisition record and a long admitted record
  // A drop needs 512 beats in the FIFO, far beyond the cover depth, so c_drop is built only on
  // request (DROP_COVER).
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
`ifdef DROP_COVER
      c_drop : cover (drop_valid);
`endif
      c_wait : cover (valid[2] && !ready[2] && !in_record[2] && in_record == '0);
      c_admit_long : cover ((header_taken & header_fits) != '0 && length_in[0] == 5'd16);
    end
  end

endmodule
