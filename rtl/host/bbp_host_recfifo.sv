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

  // Pointers
  logic [   PTR_W-1:0]                  write_q;
  logic [   PTR_W-1:0]                  commit_q;
  logic [   PTR_W-1:0]                  read_q;
  logic [   PTR_W-1:0]                  release_q;

  // Arbitration
  logic [NUM_PROD-1:0][    BEATS_W-1:0] length;
  logic [NUM_PROD-1:0][      PTR_W-1:0] reserve;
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

  // Clamp lengths to 1..16 beats
  always_comb begin
    for (int p = 0; p < NUM_PROD; p++) begin
      if (rec_data[p][15:8] == 8'd0) begin
        length[p] = BEATS_W'(1);
      end else if (rec_data[p][15:8] > 8'd16) begin
        length[p] = BEATS_W'(16);
      end else begin
        length[p] = rec_data[p][BEATS_W-1+8:8];
      end
      // Surface records leave a fixed share free for tracking
      reserve[p] = (rec_data[p][7:0] == REC_ACQ_SURFACE) ? PTR_W'(SURFACE_RESERVE) : '0;
      fits[p] = (PTR_W + 1)'(length[p]) + (PTR_W + 1)'(reserve[p]) <= (PTR_W + 1)'(free_q);
      eligible[p] = rec_valid[p] && (!WAIT_PROD[p] || fits[p]);
    end
  end

  // Pick round robin after the last grant
  always_comb begin
    int unsigned candidate;
    pick_valid = 1'b0;
    pick = '0;
    for (int step = 1; step <= NUM_PROD; step++) begin
      candidate = int'(last_grant_q) + step;
      if (candidate >= NUM_PROD) begin
        candidate = candidate - NUM_PROD;
      end
      if (!pick_valid && eligible[candidate]) begin
        pick_valid = 1'b1;
        pick = PROD_W'(candidate);
      end
    end
  end

  // Grant the picked producer
  always_comb begin
    rec_ready = '0;
    if (rst_n) begin
      if (!busy_q) begin
        rec_ready[pick] = pick_valid;
      end else begin
        rec_ready[grant_q] = 1'b1;
      end
    end
  end

  // Decode the beat taken
  assign header_take = rst_n && !busy_q && pick_valid;
  assign beat_take = rst_n && busy_q && rec_valid[grant_q];
  assign beat_data = header_take ? rec_data[pick] : rec_data[grant_q];
  assign beat_write = (header_take && fits[pick]) ||
                      (beat_take && keep_q && (write_q != record_end_q));
  assign record_done = (header_take && rec_last[pick]) || (beat_take && rec_last[grant_q]);
  assign admit_beats = (header_take && fits[pick]) ? length[pick] : '0;

  // Take records
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      grant_q      <= '0;
      last_grant_q <= PROD_W'(NUM_PROD - 1);
      keep_q       <= 1'b0;
      record_end_q <= '0;
    end else begin
      if (header_take) begin
        grant_q      <= pick;
        last_grant_q <= pick;
        keep_q       <= fits[pick];
        record_end_q <= write_q + PTR_W'(length[pick]);
        busy_q       <= !rec_last[pick];
      end else if (beat_take && rec_last[grant_q]) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Drop a record that does not fit
  assign drop_valid = header_take && !fits[pick];
  assign drop_type  = rec_data[pick][7:0];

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
      free_q <= free_q - PTR_W'(admit_beats) + (release_valid ? PTR_W'(release_beats) : '0);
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
