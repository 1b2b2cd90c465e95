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
  logic                           settled;

  // Producer state
  logic [NUM_PROD-1:0]            in_record;
  logic [NUM_PROD-1:0][      4:0] beat_index;
  logic [NUM_PROD-1:0][      4:0] record_length;
  logic [NUM_PROD-1:0]            offer_held;
  logic [NUM_PROD-1:0][REC_W-1:0] data_held;
  logic [NUM_PROD-1:0]            taken;
  logic [NUM_PROD-1:0]            header_taken;

  // Reference admission
  // It sees every header on the wire in the cycle it is offered, as a FIFO whose ready follows
  // valid in the same cycle would.
  logic [NUM_PROD-1:0]            held;
  logic [NUM_PROD-1:0][REC_W-1:0] held_data;
  logic                           busy;
  logic [         1:0]            grant;
  logic [         1:0]            last_grant;
  logic                           kept;
  logic [NUM_PROD-1:0]            offered;
  logic [NUM_PROD-1:0][REC_W-1:0] offered_data;
  logic [NUM_PROD-1:0]            offered_fits;
  logic [NUM_PROD-1:0]            eligible;
  logic                           admit;
  logic [         1:0]            pick;
  logic                           admit_fits;
  logic [COUNT_W-1:0]             admit_length;
  logic [NUM_PROD-1:0]            admitted;

  // Headers known a cycle ahead
  logic [NUM_PROD-1:0]            known;
  logic [NUM_PROD-1:0]            known_eligible;
  logic                           known_valid;
  logic [         1:0]            known_pick;
  logic [NUM_PROD-1:0]            outranked;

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

  function automatic logic fits_free(input logic [REC_W-1:0] header);
    return COUNT_W'(header[12:8]) + surface_reserve(header[7:0]) <= free_beats;
  endfunction

  // Pick round robin after a grant
  function automatic logic [2:0] round_robin(input logic [NUM_PROD-1:0] request,
                                             input logic [1:0] after);
    for (int step = 1; step <= NUM_PROD; step++) begin
      if (request[(int'(after) + step) % NUM_PROD]) begin
        return {1'b1, 2'((int'(after) + step) % NUM_PROD)};
      end
    end
    return '0;
  endfunction

  // Arbitrate over every offered header
  always_comb begin
    for (int p = 0; p < NUM_PROD; p++) begin
      header_taken[p] = taken[p] && !in_record[p] && !held[p];
      offered[p]      = held[p] || (valid[p] && !in_record[p]);
      offered_data[p] = held[p] ? held_data[p] : data[p];
      offered_fits[p] = fits_free(offered_data[p]);
      eligible[p]     = offered[p] && (!WAIT_PROD[p] || offered_fits[p]);
      admitted[p]     = busy && (grant == 2'(p));
    end
    {admit, pick} = busy ? 3'b000 : round_robin(eligible, last_grant);
    admit_fits   = offered_fits[pick];
    admit_length = COUNT_W'(offered_data[pick][12:8]);
  end

  // Restate the ready rule from the headers offered in the cycle before
  always_comb begin
    logic passed;
    for (int p = 0; p < NUM_PROD; p++) begin
      known[p] = held[p] || (offer_held[p] && !in_record[p]);
      known_eligible[p] = known[p] && (!WAIT_PROD[p] || fits_free(offered_data[p]));
    end
    {known_valid, known_pick} = round_robin(known_eligible, last_grant);
    passed = 1'b0;
    outranked = '0;
    for (int step = 1; step <= NUM_PROD; step++) begin
      if (known_valid && known_pick == 2'((int'(last_grant) + step) % NUM_PROD)) begin
        passed = 1'b1;
      end else begin
        outranked[(int'(last_grant) + step) % NUM_PROD] = passed;
      end
    end
  end

  // Start in reset
  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // Follow the record protocol and release only popped beats
  always_ff @(posedge clk) begin
    settled    <= rst_n;
    offer_held <= rst_n ? (valid & ~taken) : '0;
    data_held  <= data;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end

    // Every producer leaves reset with the host
    if (!settled) begin
      assume (valid == '0);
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
      held         <= '0;
      busy         <= 1'b0;
      grant        <= '0;
      last_grant   <= 2'(NUM_PROD - 1);
      kept         <= 1'b0;
      held_beats   <= '0;
      stored_beats <= '0;
      popped_beats <= '0;
    end else begin
      for (int p = 0; p < NUM_PROD; p++) begin
        if (header_taken[p]) begin
          in_record[p]     <= !last[p];
          beat_index[p]    <= 5'd1;
          record_length[p] <= length_in[p];
        end else if (taken[p]) begin
          in_record[p]  <= !last[p];
          beat_index[p] <= beat_index[p] + 1'b1;
        end
        if (admit && pick == 2'(p)) begin
          held[p] <= 1'b0;
        end else if (header_taken[p]) begin
          held[p]      <= 1'b1;
          held_data[p] <= data[p];
        end
      end
      if (admit) begin
        busy       <= offered_data[pick][12:8] != 5'd1;
        grant      <= pick;
        last_grant <= pick;
        kept       <= admit_fits;
      end else if (busy && taken[grant] && last[grant]) begin
        busy <= 1'b0;
      end
      held_beats <= held_beats + ((admit && admit_fits) ? admit_length : '0) -
          (release_valid ? COUNT_W'(release_beats) : '0);
      stored_beats <= stored_beats + COUNT_W'(stored_now) -
          (release_valid ? COUNT_W'(release_beats) : '0);
      popped_beats <= popped_beats + COUNT_W'(head_pop) -
          (release_valid ? COUNT_W'(release_beats) : '0);
    end
  end

  assign stored_now = (admit && admit_fits) || (busy && taken[grant] && kept);


  assign taken_data = admit ? offered_data[pick] : data[grant];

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
  assign remaining_beats = (busy && kept) ? COUNT_W'(record_length[grant] - beat_index[grant]) : '0;
  assign kept_progress   = (busy && kept) ? COUNT_W'(beat_index[grant]) : '0;

  // Tie the model to the pointers, so that induction closes
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_busy : assert (dut.busy_q == busy && (!busy || dut.grant_q == grant));
      a_last_grant : assert (dut.last_grant_q == last_grant && last_grant < 2'(NUM_PROD));
      a_grant_range : assert (grant < 2'(NUM_PROD) && (!busy || in_record[grant]));
      a_keep : assert (!busy || dut.keep_q == kept);
      a_hold : assert (dut.hold_q == held);
      a_popped : assert (popped_beats <= stored_beats && held_beats <= COUNT_W'(DEPTH));
      a_commit : assert (COUNT_W'(PTR_W'(dut.write_q - dut.commit_q)) == kept_progress);
      a_record_end :
      assert (!busy || !kept ||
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
      if (started && rst_n) begin
        if (in_record[p]) begin
          a_past_header :
          assert ((held[p] || (busy && grant == 2'(p))) && beat_index[p] >= 5'd1 &&
                                 beat_index[p] < record_length[p]);
        end
        if (busy && grant == 2'(p)) begin
          a_grant : assert (in_record[p] && beat_index[p] < record_length[p] && !held[p]);
        end
        if (held[p]) begin
          a_held_header :
          assert (held_data[p] == dut.hold_data_q[p] && held_data[p][15:8] >= 8'd1 &&
                                 held_data[p][15:8] <= 8'd16 &&
                                 dut.hold_last_q[p] == (held_data[p][12:8] == 5'd1) &&
                                 (in_record[p] ? beat_index[p] == 5'd1 &&
                                  record_length[p] == held_data[p][12:8] :
                                  held_data[p][12:8] == 5'd1));
        end
      end
    end
  end

  // Check admission, drops and the ready rule
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_admit : assert (dut.header_take == admit && (!admit || dut.pick == pick));
      a_take_pick : assert (!admit || held[pick] || taken[pick]);
      a_hold_waits : assert ((held & ready) == '0);
      a_body_ready : assert (!busy || ready == NUM_PROD'(1 << grant));
      a_reset_ready : assert (settled || ready == '0);
      a_idle_ready :
      assert (busy || !settled ||
              ready == (~held & ((known & (known_valid ? NUM_PROD'(1 << known_pick) : '0)) |
                                 (~known & ~outranked))));
      a_drop_exact : assert (drop_valid == (admit && !admit_fits));
      a_wait_fits : assert (!admit || !WAIT_PROD[pick] || admit_fits);
      a_level : assert (COUNT_W'(level) == stored_beats);
      a_held : assert (held_beats == stored_beats + remaining_beats);
      a_free : assert (COUNT_W'(dut.free_q) == free_beats);
      if (drop_valid) begin
        a_drop_type : assert (drop_type == offered_data[pick][7:0]);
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
      c_admit_long : cover (admit && admit_fits && offered_data[pick][12:8] == 5'd16);
      c_admit_held : cover (admit && held[pick] && in_record[pick]);
      c_two_held : cover (held[0] && held[1]);
    end
  end

endmodule
