// Record FIFO with whole-record admission

module bbp_host_recfifo
  import bbp_pkg::*;
#(
    parameter  int unsigned                NUM_PROD  = 3,
    parameter  logic        [NUM_PROD-1:0] WAIT_PROD = '0,
    localparam int unsigned                DEPTH     = 512,
    localparam int unsigned                PTR_W     = 10,
    localparam int unsigned                BEATS_W   = 5,
    localparam int unsigned                PROD_W    = (NUM_PROD > 1) ? $clog2(NUM_PROD) : 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic [NUM_PROD-1:0]            rec_valid,
    input  logic [NUM_PROD-1:0][REC_W-1:0] rec_data,
    input  logic [NUM_PROD-1:0]            rec_last,
    output logic [NUM_PROD-1:0]            rec_ready,
    output logic                           drop_valid,
    output logic [         7:0]            drop_type,
    output logic                           head_valid,
    output logic [   REC_W-1:0]            head_data,
    input  logic                           head_pop,
    input  logic                           release_valid,
    input  logic [ BEATS_W-1:0]            release_beats,
    input  logic                           rewind,
    output logic [   PTR_W-1:0]            level
);

  localparam int unsigned BANK_DEPTH = DEPTH / 2;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned PF_DEPTH = 4;
  localparam int unsigned PF_PTR_W = 2;
  localparam int unsigned SURFACE_RESERVE = 448;

  // Admission state
  logic                                 busy_q;
  logic [  PROD_W-1:0]                  grant_q;
  logic [  PROD_W-1:0]                  last_grant_q;
  logic                                 keep_q;
  logic [   PTR_W-1:0]                  record_end_q;
  logic [   PTR_W-1:0]                  free_q;
  logic [NUM_PROD-1:0]                  ready_q;
  logic [NUM_PROD-1:0]                  hold_q;
  logic [NUM_PROD-1:0][      REC_W-1:0] hold_data_q;
  logic [NUM_PROD-1:0]                  hold_last_q;

  // Next admission state
  logic                                 busy_d;
  logic [  PROD_W-1:0]                  grant_d;
  logic [  PROD_W-1:0]                  last_grant_d;
  logic                                 keep_d;
  logic [   PTR_W-1:0]                  record_end_d;
  logic [   PTR_W-1:0]                  free_d;
  logic [NUM_PROD-1:0]                  ready_d;
  logic [NUM_PROD-1:0]                  hold_d;

  // Pointers
  logic [   PTR_W-1:0]                  write_q;
  logic [   PTR_W-1:0]                  commit_q;
  logic [   PTR_W-1:0]                  read_q;
  logic [   PTR_W-1:0]                  release_q;

  // Offered headers
  logic [NUM_PROD-1:0]                  in_body;
  logic [NUM_PROD-1:0]                  direct;
  logic [NUM_PROD-1:0]                  offer;
  logic [NUM_PROD-1:0][      REC_W-1:0] offer_data;
  logic [NUM_PROD-1:0]                  offer_last;

  // Arbitration
  logic [NUM_PROD-1:0][    BEATS_W-1:0] length;
  logic [NUM_PROD-1:0]                  fits;
  logic [NUM_PROD-1:0]                  eligible;
  logic                                 pick_valid;
  logic [  PROD_W-1:0]                  pick;
  logic                                 header_take;
  logic                                 beat_take;
  logic                                 beat_write;
  logic                                 record_done;
  logic [   REC_W-1:0]                  beat_data;
  logic [ BEATS_W-1:0]                  admit_beats;

  // Next cycle's arbitration
  logic [NUM_PROD-1:0]                  known;
  logic [NUM_PROD-1:0][           15:0] next_header;
  logic [NUM_PROD-1:0]                  next_eligible;
  logic                                 next_pick_valid;
  logic [  PROD_W-1:0]                  next_pick;
  logic [NUM_PROD-1:0]                  beaten;

  // RAM and prefetch
  logic [         1:0]                  bank_en;
  logic [         1:0]                  bank_we;
  logic [         1:0][BANK_ADDR_W-1:0] bank_addr;
  logic [         1:0][      REC_W-1:0] bank_rdata;
  logic                                 read_issue;
  logic                                 read_pending_q;
  logic                                 read_bank_q;
  logic [PF_DEPTH-1:0][      REC_W-1:0] pf_data_q;
  logic [PF_PTR_W-1:0]                  pf_wr_q;
  logic [PF_PTR_W-1:0]                  pf_rd_q;
  logic [  PF_PTR_W:0]                  pf_count_q;
  logic                                 pf_push;
  logic                                 pf_pop;

  // Clamp a header's length to 1..16 beats
  function automatic logic [BEATS_W-1:0] header_length(input logic [7:0] length_field);
    if (length_field == 8'd0) begin
      return BEATS_W'(1);
    end else if (length_field > 8'd16) begin
      return BEATS_W'(16);
    end
    return length_field[BEATS_W-1:0];
  endfunction

  // Surface records leave a fixed share free for tracking
  function automatic logic header_fits(input logic [15:0] type_length,
                                       input logic [PTR_W-1:0] free);
    logic [PTR_W-1:0] reserve;
    reserve = (type_length[7:0] == REC_ACQ_SURFACE) ? PTR_W'(SURFACE_RESERVE) : '0;
    return (PTR_W + 1)'(header_length(type_length[15:8])) + (PTR_W + 1)'(reserve) <=
           (PTR_W + 1)'(free);
  endfunction

  // Pick round robin after a grant
  function automatic logic [PROD_W:0] round_robin(input logic [NUM_PROD-1:0] request,
                                                  input logic [PROD_W-1:0] after);
    int unsigned candidate;
    for (int step = 1; step <= NUM_PROD; step++) begin
      candidate = int'(after) + step;
      if (candidate >= NUM_PROD) begin
        candidate = candidate - NUM_PROD;
      end
      if (request[candidate]) begin
        return {1'b1, PROD_W'(candidate)};
      end
    end
    return '0;
  endfunction

  // Take headers offered directly or held
  // A header taken while its producer is not picked is held, and the producer's next beat waits
  // until the held header is admitted. Admission therefore sees the same offers as a FIFO whose
  // ready followed valid in the same cycle.
  always_comb begin
    for (int p = 0; p < NUM_PROD; p++) begin
      in_body[p]    = busy_q && (grant_q == PROD_W'(p));
      direct[p]     = rec_valid[p] && ready_q[p] && !in_body[p] && !hold_q[p];
      offer[p]      = hold_q[p] || direct[p];
      offer_data[p] = hold_q[p] ? hold_data_q[p] : rec_data[p];
      offer_last[p] = hold_q[p] ? hold_last_q[p] : rec_last[p];
      length[p]     = header_length(offer_data[p][15:8]);
      fits[p]       = header_fits(offer_data[p][15:0], free_q);
      eligible[p]   = offer[p] && (!WAIT_PROD[p] || fits[p]);
    end
    {pick_valid, pick} = round_robin(eligible, last_grant_q);
  end

  // Decode the beat taken
  assign header_take = rst_n && !busy_q && pick_valid;
  assign beat_take = rst_n && busy_q && rec_valid[grant_q] && ready_q[grant_q];
  assign beat_data = header_take ? offer_data[pick] : rec_data[grant_q];
  assign beat_write = (header_take && fits[pick]) ||
                      (beat_take && keep_q && (write_q != record_end_q));
  assign record_done = (header_take && offer_last[pick]) || (beat_take && rec_last[grant_q]);
  assign admit_beats = (header_take && fits[pick]) ? length[pick] : '0;

  // Follow records and free beats
  always_comb begin
    busy_d       = busy_q;
    grant_d      = grant_q;
    last_grant_d = last_grant_q;
    keep_d       = keep_q;
    record_end_d = record_end_q;
    if (header_take) begin
      grant_d      = pick;
      last_grant_d = pick;
      keep_d       = fits[pick];
      record_end_d = write_q + PTR_W'(length[pick]);
      busy_d       = !offer_last[pick];
    end else if (beat_take && rec_last[grant_q]) begin
      busy_d = 1'b0;
    end
    free_d = free_q - PTR_W'(admit_beats) + (release_valid ? PTR_W'(release_beats) : '0);
    for (int p = 0; p < NUM_PROD; p++) begin
      hold_d[p] = (hold_q[p] || direct[p]) && !(header_take && (pick == PROD_W'(p)));
    end
  end

  // Predict the next cycle's pick
  // A header that stays on the wire or in its hold register is known one cycle ahead. Only the
  // pick among known headers is given ready, so a producer that is bound to lose waits on the
  // wire as before. A producer with no header yet gets ready unless a known header will win,
  // because a header raised in the next cycle may still be picked.
  always_comb begin
    for (int p = 0; p < NUM_PROD; p++) begin
      known[p] = hold_d[p] ||
                 (rec_valid[p] && !ready_q[p] && !in_body[p] && !(hold_q[p] && !hold_last_q[p]));
      next_header[p] = (hold_q[p] && hold_d[p]) ? hold_data_q[p][15:0] : rec_data[p][15:0];
      next_eligible[p] = known[p] && (!WAIT_PROD[p] || header_fits(next_header[p], free_d));
    end
    {next_pick_valid, next_pick} = round_robin(next_eligible, last_grant_d);
  end

  always_comb begin
    int unsigned candidate;
    logic        passed;
    passed = 1'b0;
    beaten = '0;
    for (int step = 1; step <= NUM_PROD; step++) begin
      candidate = int'(last_grant_d) + step;
      if (candidate >= NUM_PROD) begin
        candidate = candidate - NUM_PROD;
      end
      if (next_pick_valid && (PROD_W'(candidate) == next_pick)) begin
        passed = 1'b1;
      end else begin
        beaten[candidate] = passed;
      end
    end
  end

  // Grant the body of the admitted record, else the headers that can be picked
  always_comb begin
    for (int p = 0; p < NUM_PROD; p++) begin
      if (busy_d) begin
        ready_d[p] = (grant_d == PROD_W'(p));
      end else if (hold_d[p]) begin
        ready_d[p] = 1'b0;
      end else if (known[p]) begin
        ready_d[p] = next_pick_valid && (next_pick == PROD_W'(p));
      end else begin
        ready_d[p] = !beaten[p];
      end
    end
  end

  assign rec_ready = ready_q;

  // Take records
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      grant_q      <= '0;
      last_grant_q <= PROD_W'(NUM_PROD - 1);
      keep_q       <= 1'b0;
      record_end_q <= '0;
      ready_q      <= '0;
      hold_q       <= '0;
    end else begin
      busy_q       <= busy_d;
      grant_q      <= grant_d;
      last_grant_q <= last_grant_d;
      keep_q       <= keep_d;
      record_end_q <= record_end_d;
      ready_q      <= ready_d;
      hold_q       <= hold_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PROD; p++) begin
      if (direct[p] && hold_d[p]) begin
        hold_data_q[p] <= rec_data[p];
        hold_last_q[p] <= rec_last[p];
      end
    end
  end

  // Drop a record that does not fit
  assign drop_valid = header_take && !fits[pick];
  assign drop_type  = offer_data[pick][7:0];

  // Move pointers and free count
  // Beats are freed only when the DMA releases a record after its responses, so a failed record
  // can be written again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q   <= '0;
      commit_q  <= '0;
      release_q <= '0;
      free_q    <= PTR_W'(DEPTH);
    end else begin
      free_q <= free_d;
      if (release_valid) begin
        release_q <= release_q + PTR_W'(release_beats);
      end

      // A short record is padded and a long one cut, so the stream stays aligned to headers.
      if (record_done && (header_take ? fits[pick] : keep_q)) begin
        write_q  <= header_take ? write_q + PTR_W'(length[pick]) : record_end_q;
        commit_q <= header_take ? write_q + PTR_W'(length[pick]) : record_end_q;
      end else if (beat_write) begin
        write_q <= write_q + PTR_W'(1);
      end
    end
  end

  // Issue reads on the bank not being written
  assign read_issue = (read_q != commit_q) &&
                      ((PF_PTR_W + 1)'(pf_count_q) + (PF_PTR_W + 1)'(read_pending_q) <
                       (PF_PTR_W + 1)'(PF_DEPTH)) &&
                      !(beat_write && (write_q[0] == read_q[0])) && !rewind;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_en[b]   = 1'b0;
      bank_we[b]   = 1'b0;
      bank_addr[b] = read_q[BANK_ADDR_W:1];
      if (beat_write && (write_q[0] == 1'(b))) begin
        bank_en[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = write_q[BANK_ADDR_W:1];
      end else if (read_issue && (read_q[0] == 1'(b))) begin
        bank_en[b] = 1'b1;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    bbp_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(REC_W)
    ) u_ram (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(beat_data),
        .rdata(bank_rdata[b])
    );
  end

  // Advance the read pointer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q         <= '0;
      read_pending_q <= 1'b0;
      read_bank_q    <= 1'b0;
    end else if (rewind) begin
      read_q         <= release_q;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= read_issue;
      read_bank_q    <= read_q[0];
      if (read_issue) begin
        read_q <= read_q + PTR_W'(1);
      end
    end
  end

  // Hold prefetched beats
  assign pf_push = read_pending_q && !rewind;
  assign pf_pop  = head_pop && (pf_count_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pf_wr_q    <= '0;
      pf_rd_q    <= '0;
      pf_count_q <= '0;
    end else if (rewind) begin
      pf_wr_q    <= '0;
      pf_rd_q    <= '0;
      pf_count_q <= '0;
    end else begin
      if (pf_push) begin
        pf_wr_q <= pf_wr_q + PF_PTR_W'(1);
      end
      if (pf_pop) begin
        pf_rd_q <= pf_rd_q + PF_PTR_W'(1);
      end
      pf_count_q <= pf_count_q + (PF_PTR_W + 1)'(pf_push) - (PF_PTR_W + 1)'(pf_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pf_push) begin
      pf_data_q[pf_wr_q] <= bank_rdata[read_bank_q];
    end
  end

  // Present the head and level
  assign head_valid = (pf_count_q != '0);
  assign head_data  = pf_data_q[pf_rd_q];
  assign level      = write_q - release_q;

endmodule
