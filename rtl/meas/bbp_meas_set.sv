// Measurement latch and set assembly

module bbp_meas_set
  import bbp_pkg::*;
#(
    parameter  int unsigned NUM_SLICES = 16,
    parameter  int unsigned PROD_INDEX = 1,
    parameter  int unsigned NUM_PROD   = 3,
    localparam int unsigned BLOCK_W    = TIME_W - BLOCK_POS_W
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   enable,
    input  logic [           15:0] period_ms,
    input  logic [BLOCK_POS_W-1:0] offset_sample,
    input  logic [           15:0] offset_blocks,
    input  logic [    BLOCK_W-1:0] block_now,
    input  logic [     TIME_W-1:0] time_base,
    input  logic                   sample_valid,
    input  logic                   disc_event,
    output logic                   busy,
    output logic                   armed,
    output logic                   late_event,
    output logic                   set_done,
    output logic [     TIME_W-1:0] latch_time,

    bbp_latch_if.meas      latch,
    bbp_lockq_if.meas      query,
    bbp_record_if.producer records
);

  localparam int unsigned NUM_CHANNELS = NUM_SLICES * CH_PER_SLICE;
  localparam int unsigned SLICE_PICK_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam int unsigned CHAN_INDEX_W = $clog2(NUM_CHANNELS);
  localparam int unsigned COUNT_W = CHAN_INDEX_W + 1;
  localparam int unsigned PERIOD_BLOCKS_W = 20;
  localparam int unsigned REM_W = PERIOD_BLOCKS_W + 1;
  localparam int unsigned DIV_STEPS_W = $clog2(BLOCK_W + 1);
  localparam int unsigned SNAP_W = $bits(snapshot_t);
  localparam int unsigned COPY_W = 64;
  localparam int unsigned COPIES = (SNAP_W + COPY_W - 1) / COPY_W;

  typedef enum logic [3:0] {
    M_IDLE,
    M_DIFF,
    M_CHECK,
    M_DIVIDE,
    M_ROUND,
    M_BLOCK,
    M_TIME_SHIFT,
    M_TIME_ADD,
    M_ARMED,
    M_WAIT_DONE,
    M_SCAN,
    M_LOAD,
    M_QUERY,
    M_EMIT,
    M_FINISH
  } set_state_e;

  set_state_e                                       state_q;
  logic                                             armed_q;
  logic       [PERIOD_BLOCKS_W-1:0]                 period_blocks_q;
  logic       [        BLOCK_W-1:0]                 base_q;
  logic       [          BLOCK_W:0]                 diff_q;
  logic       [        BLOCK_W-1:0]                 dividend_q;
  logic       [          REM_W-1:0]                 rem_q;
  logic       [          REM_W-1:0]                 rem_shift;
  logic       [    DIV_STEPS_W-1:0]                 steps_q;
  logic       [PERIOD_BLOCKS_W-1:0]                 adjust_q;
  logic       [        BLOCK_W-1:0]                 latch_block_q;
  logic       [        BLOCK_W-1:0]                 expected_block_q;
  logic                                             have_prev_q;
  logic       [         TIME_W-1:0]                 time_scaled_q;
  logic       [         TIME_W-1:0]                 latch_time_q;

  // Collection
  logic       [   SLICE_PICK_W-1:0]                 last_slice_q;
  logic       [     NUM_SLICES-1:0]                 candidates;
  logic                                             grant_room;
  logic                                             pick_valid;
  logic       [   SLICE_PICK_W-1:0]                 pick;
  logic       [     NUM_SLICES-1:0]                 grant_next;
  logic       [     NUM_SLICES-1:0]                 grant_q;
  logic       [         COPIES-1:0][NUM_SLICES-1:0] grant_copy_q;
  snapshot_t                                        granted_snap;
  logic                                             snap_take;
  logic                                             snap_take_q;
  snapshot_t                                        snap_in_q;
  logic       [        COUNT_W-1:0]                 taken_q;
  logic       [        COUNT_W-1:0]                 active_count_q;
  logic       [   NUM_CHANNELS-1:0]                 active_q;
  logic                                             overrun_any_q;
  logic                                             disc_accum_q;
  logic                                             set_disc_q;
  logic                                             set_late_q;
  logic       [               23:0]                 sequence_q;

  // Emission
  logic       [     CHAN_INDEX_W:0]                 index_q;
  logic                                             ram_en;
  logic                                             ram_we;
  logic       [   CHAN_INDEX_W-1:0]                 ram_addr;
  logic       [         SNAP_W-1:0]                 ram_rdata;
  snapshot_t                                        snap_q;
  logic       [                2:0][     REC_W-1:0] beats_q;
  logic       [                1:0]                 beat_q;
  logic       [                1:0]                 beat_last_q;
  logic                                             beat_take;
  logic                                             header_pending_q;
  logic       [    BLOCK_NUM_W-1:0]                 done_distance;
  logic                                             done_reached;
  logic       [          REC_W-1:0]                 header_beat;
  logic       [                2:0][     REC_W-1:0] channel_beats;

  // Check the producer index
  if (PROD_INDEX >= NUM_PROD) begin : g_bad_index
    $error("PROD_INDEX %0d is outside the %0d producers", PROD_INDEX, NUM_PROD);
  end

  // Compute period in blocks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      period_blocks_q <= PERIOD_BLOCKS_W'(10);
    end else if (period_ms == '0) begin
      period_blocks_q <= PERIOD_BLOCKS_W'(10);
    end else begin
      // Multiply by 10 blocks per millisecond with two shifts
      period_blocks_q <= (PERIOD_BLOCKS_W'(period_ms) << 3) + (PERIOD_BLOCKS_W'(period_ms) << 1);
    end
  end

  // Shift the next dividend bit into the remainder
  assign rem_shift  = {rem_q[REM_W-2:0], dividend_q[BLOCK_W-1]};

  // Pick the next slice after the last grant for the following cycle. The room check counts the
  // grant now on ready, so the set never grants more slices than it has snapshots left to take.
  assign candidates = latch.valid & ~grant_q;
  assign grant_room = (taken_q + COUNT_W'(|grant_q)) < COUNT_W'(NUM_CHANNELS);

  always_comb begin
    int unsigned candidate;
    pick_valid = 1'b0;
    pick = '0;
    for (int step = 1; step <= NUM_SLICES; step++) begin
      candidate = int'(last_slice_q) + step;
      if (candidate >= NUM_SLICES) begin
        candidate = candidate - NUM_SLICES;
      end
      if (!pick_valid && candidates[candidate]) begin
        pick_valid = 1'b1;
        pick = SLICE_PICK_W'(candidate);
      end
    end
  end

  // Grant only while armed
  always_comb begin
    grant_next = '0;
    if ((state_q == M_ARMED) && pick_valid && grant_room) begin
      grant_next[pick] = 1'b1;
    end
  end

  // Register the grant, so ready depends on no input in the same cycle, rst_n included
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q      <= '0;
      last_slice_q <= SLICE_PICK_W'(NUM_SLICES - 1);
    end else begin
      grant_q <= grant_next;
      if (|grant_next) begin
        last_slice_q <= pick;
      end
    end
  end

  // Keep one copy of the grant for every 64 snapshot bits. A single grant index register would
  // drive the whole 16-way snapshot multiplexer, more load than one cycle allows.
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_copy_q <= '0;
    end else begin
      grant_copy_q <= {COPIES{grant_next}};
    end
  end

  // Select the granted snapshot with the copy of its bit group
  always_comb begin
    logic [COPIES*COPY_W-1:0] selected;
    logic [COPIES*COPY_W-1:0] offered;
    selected = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      offered = (COPIES * COPY_W)'(latch.snap[s]);
      for (int c = 0; c < COPIES; c++) begin
        selected[c*COPY_W+:COPY_W] = selected[c*COPY_W+:COPY_W] |
            (offered[c*COPY_W+:COPY_W] & {COPY_W{grant_copy_q[c][s]}});
      end
    end
    granted_snap = snapshot_t'(selected[SNAP_W-1:0]);
  end

  assign snap_take   = (state_q == M_ARMED) && |(grant_q & latch.valid);
  assign latch.ready = grant_q;

  // Register the taken snapshot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_take_q <= 1'b0;
    end else begin
      snap_take_q <= snap_take;
    end
  end

  always_ff @(posedge clk) begin
    if (snap_take) begin
      snap_in_q <= granted_snap;
    end
  end

  // Count the taken snapshots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_count_q <= '0;
      active_q       <= '0;
      overrun_any_q  <= 1'b0;
    end else if (state_q == M_TIME_ADD) begin
      active_count_q <= '0;
      active_q       <= '0;
      overrun_any_q  <= 1'b0;
    end else if (snap_take_q) begin
      active_q[snap_in_q.channel[CHAN_INDEX_W-1:0]] <= snap_in_q.active;
      if (snap_in_q.active) begin
        active_count_q <= active_count_q + COUNT_W'(1);
        overrun_any_q  <= overrun_any_q | snap_in_q.overrun;
      end
    end
  end

  // Compare blocks modulo 2^32
  assign done_distance = query.done_block - latch_block_q[BLOCK_NUM_W-1:0];
  assign done_reached = query.done_valid && !done_distance[BLOCK_NUM_W-1];
  assign beat_take = (state_q == M_EMIT) && records.ready[PROD_INDEX];

  // Arm, collect and emit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q          <= M_IDLE;
      have_prev_q      <= 1'b0;
      latch_time_q     <= '0;
      latch_block_q    <= '0;
      expected_block_q <= '0;
      taken_q          <= '0;
      set_late_q       <= 1'b0;
      sequence_q       <= '0;
      index_q          <= '0;
      beat_q           <= '0;
      beat_last_q      <= '0;
      header_pending_q <= 1'b0;
      steps_q          <= '0;
    end else begin
      case (state_q)
        // Aim two blocks ahead so the latch sample is still to come when the arithmetic ends,
        // even if the current block closes meanwhile.
        M_IDLE: begin
          if (enable) begin
            base_q  <= block_now + BLOCK_W'(2);
            state_q <= M_DIFF;
          end else begin
            have_prev_q <= 1'b0;
          end
        end
        M_DIFF: begin
          diff_q  <= {1'b0, base_q} - (BLOCK_W + 1)'(offset_blocks);
          state_q <= M_CHECK;
        end
        M_CHECK: begin
          if (diff_q[BLOCK_W]) begin
            latch_block_q <= BLOCK_W'(offset_blocks);
            state_q       <= M_TIME_SHIFT;
          end else begin
            dividend_q <= diff_q[BLOCK_W-1:0];
            rem_q      <= '0;
            steps_q    <= DIV_STEPS_W'(BLOCK_W);
            state_q    <= M_DIVIDE;
          end
        end
        M_DIVIDE: begin
          dividend_q <= dividend_q << 1;
          rem_q <= (rem_shift >= REM_W'(period_blocks_q)) ? rem_shift - REM_W'(period_blocks_q) :
                                                            rem_shift;
          steps_q <= steps_q - DIV_STEPS_W'(1);
          if (steps_q == DIV_STEPS_W'(1)) begin
            state_q <= M_ROUND;
          end
        end
        M_ROUND: begin
          adjust_q <= (rem_q == '0) ? '0 : period_blocks_q - PERIOD_BLOCKS_W'(rem_q);
          state_q  <= M_BLOCK;
        end
        M_BLOCK: begin
          latch_block_q <= base_q + BLOCK_W'(adjust_q);
          state_q       <= M_TIME_SHIFT;
        end
        M_TIME_SHIFT: begin
          // Multiply by the 4,092-sample block with two shifts
          time_scaled_q <= (TIME_W'(latch_block_q) << 12) - (TIME_W'(latch_block_q) << 2);
          expected_block_q <= latch_block_q + BLOCK_W'(period_blocks_q);
          set_late_q <= set_late_q || (have_prev_q && (latch_block_q != expected_block_q));
          state_q <= M_TIME_ADD;
        end
        M_TIME_ADD: begin
          latch_time_q <= time_scaled_q + TIME_W'(offset_sample);
          have_prev_q  <= 1'b1;
          taken_q      <= '0;
          state_q      <= M_ARMED;
        end
        M_ARMED: begin
          if (snap_take) begin
            taken_q <= taken_q + COUNT_W'(1);
            if (taken_q == COUNT_W'(NUM_CHANNELS - 1)) begin
              state_q <= M_WAIT_DONE;
            end
          end
        end
        // Wait for the last snapshot to be counted before the header is built
        M_WAIT_DONE: begin
          if (done_reached && !snap_take_q) begin
            beats_q[0]       <= header_beat;
            beat_q           <= '0;
            beat_last_q      <= '0;
            header_pending_q <= 1'b1;
            state_q          <= M_EMIT;
          end
        end
        M_SCAN: begin
          if (index_q == (CHAN_INDEX_W + 1)'(NUM_CHANNELS)) begin
            state_q <= M_FINISH;
          end else if (active_q[index_q[CHAN_INDEX_W-1:0]]) begin
            state_q <= M_LOAD;
          end else begin
            index_q <= index_q + (CHAN_INDEX_W + 1)'(1);
          end
        end
        M_LOAD: begin
          snap_q  <= snapshot_t'(ram_rdata);
          state_q <= M_QUERY;
        end
        M_QUERY: begin
          if (query.ack) begin
            beats_q     <= channel_beats;
            beat_q      <= '0;
            beat_last_q <= 2'd2;
            state_q     <= M_EMIT;
          end
        end
        M_EMIT: begin
          if (beat_take) begin
            beat_q <= beat_q + 2'd1;
            if (beat_q == beat_last_q) begin
              if (header_pending_q) begin
                header_pending_q <= 1'b0;
                index_q          <= '0;
              end else begin
                index_q <= index_q + (CHAN_INDEX_W + 1)'(1);
              end
              state_q <= M_SCAN;
            end
          end
        end
        M_FINISH: begin
          sequence_q <= sequence_q + 24'd1;
          set_late_q <= 1'b0;
          state_q    <= M_IDLE;
        end
        default: state_q <= M_IDLE;
      endcase
    end
  end

  // Flag discontinuities up to the latch sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      disc_accum_q <= 1'b0;
      set_disc_q   <= 1'b0;
    end else if ((state_q == M_ARMED) && sample_valid && (time_base == latch_time_q)) begin
      disc_accum_q <= 1'b0;
      set_disc_q   <= disc_accum_q | disc_event;
    end else if (disc_event) begin
      disc_accum_q <= 1'b1;
    end
  end

  // Keep snapshots by channel
  assign ram_en   = snap_take_q || ((state_q == M_SCAN) && !index_q[CHAN_INDEX_W]);
  assign ram_we   = snap_take_q;
  assign ram_addr = snap_take_q ? snap_in_q.channel[CHAN_INDEX_W-1:0] : index_q[CHAN_INDEX_W-1:0];

  bbp_ram_sp #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(SNAP_W)
  ) u_snapshots (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(snap_in_q),
      .rdata(ram_rdata)
  );

  // Build the header beat
  always_comb begin
    header_beat = '0;
    header_beat[7:0] = REC_MEAS_HEADER;
    header_beat[15:8] = 8'd1;
    header_beat[24] = set_disc_q;
    header_beat[25] = set_late_q;
    header_beat[26] = overrun_any_q;
    header_beat[39:32] = 8'(active_count_q);
    header_beat[63:40] = sequence_q;
    header_beat[127:64] = latch_time_q;
  end

  // Build the channel beats
  always_comb begin
    channel_beats = '0;
    channel_beats[0][7:0] = REC_MEAS_CHANNEL;
    channel_beats[0][15:8] = 8'd3;
    channel_beats[0][23:16] = 8'(snap_q.channel);
    channel_beats[0][24] = snap_q.overrun;
    channel_beats[0][25] = snap_q.discontinuity;
    channel_beats[0][26] = query.state.phase_lock;
    channel_beats[0][27] = query.state.code_lock;
    channel_beats[0][28] = query.state.bit_sync;
    channel_beats[0][29] = query.state.slip;
    channel_beats[0][30] = query.state.sym_lock;
    channel_beats[0][47:32] = query.state.cn0;
    channel_beats[0][51:48] = snap_q.gen;
    channel_beats[0][56:52] = query.state.bit_offset;
    channel_beats[0][61:57] = query.state.sym_offset;
    channel_beats[0][127:64] = latch_time_q;
    channel_beats[1][47:0] = snap_q.carr_frac;
    channel_beats[1][79:48] = snap_q.carr_cycles;
    channel_beats[1][127:80] = snap_q.carr_fcw;
    channel_beats[2][47:0] = snap_q.code_frac;
    channel_beats[2][61:48] = snap_q.code_chip;
    channel_beats[2][74:64] = snap_q.ovl_index;
    channel_beats[2][95:80] = query.state.pli;
    channel_beats[2][127:96] = snap_q.epoch;
  end

  // Leave the boundary time of the lock result and the active bit out of the record
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{query.state.boundary_time, snap_q.active};
  /* verilator lint_on UNUSEDSIGNAL */

  // Keep the armed state in a flop of its own, because it is broadcast to every slice
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (state_q == M_TIME_ADD) begin
      armed_q <= 1'b1;
    end else if (snap_take && (taken_q == COUNT_W'(NUM_CHANNELS - 1))) begin
      armed_q <= 1'b0;
    end
  end

  // Drive the shared buses
  assign latch.armed = armed_q;
  assign latch.time_index = latch_time_q;

  assign query.req = (state_q == M_QUERY);
  assign query.channel = snap_q.channel;
  assign query.time_index = latch_time_q;

  assign records.valid[PROD_INDEX] = (state_q == M_EMIT);
  assign records.data[PROD_INDEX] = beats_q[beat_q];
  assign records.last[PROD_INDEX] = (beat_q == beat_last_q);

  assign busy = (state_q != M_IDLE);
  assign armed = (state_q == M_ARMED);
  assign late_event = (state_q == M_TIME_SHIFT) && have_prev_q &&
                      (latch_block_q != expected_block_q);
  assign set_done = (state_q == M_FINISH);
  assign latch_time = latch_time_q;

endmodule
