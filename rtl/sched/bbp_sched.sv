// Round scheduler

module bbp_sched
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_BANDS  = 3,
    parameter int unsigned NUM_SLICES = 16
) (
    input  logic               clk,
    input  logic               rst_n,
           bbp_regbus_if.unit  regs,
           bbp_replay_if.sched replay,
           bbp_round_if.sched  round,
           bbp_shadow_if.sched shadow,
           bbp_latch_if.sched  latch,
    output logic               irq_overrun,
    output logic               irq_start_late
);

  localparam int unsigned NUM_CHANNELS = NUM_SLICES * CH_PER_SLICE;
  localparam int unsigned CHAN_ADDR_W = $clog2(NUM_CHANNELS);

  // The snapshot reads one slice per cycle and decides in its last cycle.
  localparam int unsigned SNAP_CYCLES = NUM_SLICES + 2;
  localparam int unsigned SNAP_STEP_W = $clog2(SNAP_CYCLES);
  localparam logic [SNAP_STEP_W-1:0] SNAP_LAST = SNAP_STEP_W'(SNAP_CYCLES - 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SNAP,
    ST_RESTORE,
    ST_RUN,
    ST_WAIT
  } state_e;

  state_e                          state;
  logic         [ SNAP_STEP_W-1:0] snap_step;
  logic         [     ROUND_W-1:0] round_index;
  logic         [ BLOCK_NUM_W-1:0] block;
  logic                            last_round;
  logic                            coast_round;
  logic                            block_coasted;
  logic         [  NUM_SLICES-1:0] ready_seen;
  logic         [  NUM_SLICES-1:0] saved_seen;
  logic                            last_seen;
  logic                            round_done;
  logic                            alive;
  logic                            enable;
  logic                            latch_armed;
  logic                            blocks_needed;

  logic         [ BLOCK_NUM_W-1:0] complete_diff;
  logic         [ BLOCK_NUM_W-1:0] writer_diff;
  logic                            block_ready;
  logic                            slot_overwritten;
  logic                            restore_done;
  logic                            late_coast;
  logic                            decide;
  logic                            overrun_event;
  logic                            start_late_event;

  // Per-channel state
  logic         [NUM_CHANNELS-1:0] running;
  logic         [NUM_CHANNELS-1:0] start_wait;
  logic         [NUM_CHANNELS-1:0] stop_wait;
  logic         [NUM_CHANNELS-1:0] start_late;
  logic                            start_late_clear;
  logic         [      CHAN_W-1:0] start_late_channel;

  // Per-slice round state
  logic         [  NUM_SLICES-1:0] active_hold;
  logic         [  NUM_SLICES-1:0] start_hold;
  logic         [  NUM_SLICES-1:0] stop_hold;
  logic         [  NUM_SLICES-1:0] coast_hold;
  logic         [  NUM_SLICES-1:0] start_due;
  logic         [  NUM_SLICES-1:0] start_ahead;
  logic         [  NUM_SLICES-1:0] decide_start;
  logic         [  NUM_SLICES-1:0] decide_late;
  logic         [  NUM_SLICES-1:0] decide_wait;
  logic         [  NUM_SLICES-1:0] decide_stop;
  logic         [  NUM_SLICES-1:0] decide_active;
  chan_cfg_t    [  NUM_SLICES-1:0] cfg_hold;
  rep_profile_t [  NUM_SLICES-1:0] profile_hold;
  shadow_t      [  NUM_SLICES-1:0] shadow_hold;

  rep_profile_t [REP_PROFILES-1:0] profile_table;

  // Shadow and configuration RAM ports
  logic                            shadow_accept;
  logic                            shadow_write;
  logic                            snap_read;
  logic         [ CHAN_ADDR_W-1:0] snap_addr;
  shadow_t                         shadow_rdata;
  logic         [ BLOCK_NUM_W-1:0] start_diff;
  chan_cfg_t                       cfg_rdata;

  // Measure block distances
  // The round's block never runs ahead of the ring, so both distances are unsigned. A long pause
  // can leave the block more than 2^31 blocks behind, where a signed test would stall the rounds.
  assign complete_diff = replay.blocks_complete - block;
  assign writer_diff   = replay.writer_block - block;
  assign block_ready   = (complete_diff != '0);

  // Register the slot check
  // The coast decision uses writer_block as it was up to two cycles before the replay starts, so
  // that no path runs from the ring through the comparison to the slices. A writer that entered
  // the slot in those cycles needs six more samples before it writes the slot's first word, long
  // after the replay has read it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_overwritten <= 1'b0;
    end else begin
      slot_overwritten <= (writer_diff >= BLOCK_NUM_W'(RING_BLOCKS));
    end
  end

  // Register the latch state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latch_armed <= 1'b0;
    end else begin
      latch_armed <= latch.armed;
    end
  end

  // Hold the block while a channel or a latch needs it
  // A latch is armed at least two blocks ahead of the ring, so the register delay passes none of
  // its blocks.
  assign blocks_needed = (|running) || (|start_wait) || latch_armed;

  // Decide in the last snapshot cycle
  assign decide = (state == ST_SNAP) && (snap_step == SNAP_LAST);

  // Check the slot again as the restore ends
  // A restore can last long enough for the writer to enter the slot and overwrite its first
  // words before the replay reads them.
  assign restore_done = (state == ST_RESTORE) && (&(ready_seen | round.ready));
  assign late_coast = restore_done && !coast_round && slot_overwritten;
  assign overrun_event = (decide && slot_overwritten) || late_coast;

  // Detect the end of a round
  assign last_round = (round_index == ROUND_W'(ROUNDS - 1));
  assign round_done = (state == ST_WAIT) && (&(saved_seen | round.saved)) &&
      (coast_round || last_seen || (replay.valid && replay.last));

  // Sequence rounds and blocks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      snap_step <= '0;
      round_index <= '0;
      block <= '0;
      coast_round <= 1'b0;
      block_coasted <= 1'b0;
      ready_seen <= '0;
      saved_seen <= '0;
      last_seen <= 1'b0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (!enable) begin
            if (!blocks_needed) begin
              block <= replay.blocks_complete;
            end
          end else if (block_ready) begin
            state <= ST_SNAP;
            snap_step <= '0;
            block_coasted <= 1'b0;
          end
        end

        ST_SNAP: begin
          snap_step <= snap_step + 1'b1;
          if (snap_step == SNAP_LAST) begin
            state <= ST_RESTORE;
            coast_round <= slot_overwritten;
            ready_seen <= '0;
          end
        end

        ST_RESTORE: begin
          ready_seen <= ready_seen | round.ready;
          if (restore_done) begin
            coast_round <= coast_round | slot_overwritten;
            state <= ST_RUN;
          end
        end

        ST_RUN: begin
          saved_seen <= '0;
          last_seen <= 1'b0;
          state <= ST_WAIT;
        end

        ST_WAIT: begin
          saved_seen <= saved_seen | round.saved;
          if (replay.valid && replay.last) begin
            last_seen <= 1'b1;
          end
          if (round_done) begin
            block_coasted <= block_coasted | coast_round;
            if (last_round) begin
              round_index <= '0;
              block <= block + 1'b1;
              state <= ST_IDLE;
            end else begin
              round_index <= round_index + 1'b1;
              snap_step <= '0;
              state <= ST_SNAP;
            end
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // Accept shadow entries
  assign shadow_accept = shadow.valid && shadow.ready;
  assign shadow.ready  = alive && (state != ST_SNAP);
  assign shadow_write  = shadow_accept && ({1'b0, shadow.channel} < (CHAN_W + 1)'(NUM_CHANNELS));

  // Hold off shadow writes until the first cycle after reset
  always_ff @(posedge clk) begin
    alive <= rst_n;
  end

  // Read channel {slice, round} of one slice per snapshot cycle
  assign snap_read = (state == ST_SNAP) && ({1'b0, snap_step} < (SNAP_STEP_W + 1)'(NUM_SLICES));
  assign snap_addr = CHAN_ADDR_W'({SLICE_W'(snap_step), round_index});

  // Shadow and configuration RAMs
  bbp_sched_cfg_if #(.NUM_SLICES(NUM_SLICES)) cfg ();

  bbp_sched_store #(
      .NUM_SLICES(NUM_SLICES)
  ) u_store (
      .clk           (clk),
      .shadow_write  (shadow_write),
      .shadow_channel(shadow.channel[CHAN_ADDR_W-1:0]),
      .shadow_entry  (shadow.entry),
      .snap_read     (snap_read),
      .snap_addr     (snap_addr),
      .shadow_rdata  (shadow_rdata),
      .cfg_rdata     (cfg_rdata),
      .cfg           (cfg)
  );

  // Compare the start block as it is read
  assign start_diff = block - shadow_rdata.start_block;

  // Capture each slice's entries
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_capture
    always_ff @(posedge clk) begin
      if ((state == ST_SNAP) && (snap_step == SNAP_STEP_W'(s + 1))) begin
        shadow_hold[s] <= shadow_rdata;
        cfg_hold[s] <= cfg_rdata;
        start_due[s] <= (start_diff == '0);
        start_ahead[s] <= start_diff[BLOCK_NUM_W-1];
      end
      if (decide) begin
        profile_hold[s] <= profile_table[cfg_hold[s].rep_profile];
      end
    end
  end

  // Decide start, stop and activity per slice
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_decide
    logic [CH_PER_SLICE-1:0] slice_running;
    logic [CH_PER_SLICE-1:0] slice_start_wait;
    logic [CH_PER_SLICE-1:0] slice_stop_wait;
    logic                    channel_running;
    logic                    channel_start_wait;
    logic                    channel_stop_wait;

    assign slice_running = running[s*CH_PER_SLICE+:CH_PER_SLICE];
    assign slice_start_wait = start_wait[s*CH_PER_SLICE+:CH_PER_SLICE];
    assign slice_stop_wait = stop_wait[s*CH_PER_SLICE+:CH_PER_SLICE];
    assign channel_running = slice_running[round_index];
    assign channel_start_wait = slice_start_wait[round_index];
    assign channel_stop_wait = slice_stop_wait[round_index];

    assign decide_start[s] = channel_start_wait && start_due[s];
    assign decide_wait[s] = channel_start_wait && start_ahead[s];
    assign decide_late[s] = channel_start_wait && !start_due[s] && !start_ahead[s];
    assign decide_stop[s] = !decide_start[s] && channel_stop_wait && channel_running;
    assign decide_active[s] = decide_start[s] || (channel_running && !channel_stop_wait);
  end

  // Hold the round's slice controls
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_hold <= '0;
      start_hold  <= '0;
      stop_hold   <= '0;
      coast_hold  <= '0;
    end else if (decide) begin
      active_hold <= decide_active;
      start_hold  <= decide_start;
      stop_hold   <= decide_stop;
      coast_hold  <= slot_overwritten ? '1 : '0;
    end else if (late_coast) begin
      coast_hold <= '1;
    end
  end

  // Update channel state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= '0;
      start_wait <= '0;
      stop_wait <= '0;
      start_late <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (decide && (ROUND_W'(c % CH_PER_SLICE) == round_index)) begin
          running[c] <= decide_active[c/CH_PER_SLICE];
          start_wait[c] <= decide_wait[c/CH_PER_SLICE];
          stop_wait[c] <= 1'b0;
        end else if (shadow_accept && (shadow.channel == CHAN_W'(c))) begin
          if (shadow.entry.kind == SH_START) begin
            start_wait[c] <= 1'b1;
          end else begin
            start_wait[c] <= 1'b0;
          end
          if (shadow.entry.kind == SH_STOP) begin
            stop_wait[c] <= 1'b1;
          end
        end

        if (decide && (ROUND_W'(c % CH_PER_SLICE) == round_index) &&
            decide_late[c/CH_PER_SLICE]) begin
          start_late[c] <= 1'b1;
        end else if (start_late_clear && (start_late_channel == CHAN_W'(c))) begin
          start_late[c] <= 1'b0;
        end
      end
    end
  end

  // Drive the round and replay interfaces
  assign round.restore = (state == ST_RESTORE);
  assign round.round = round_index;
  assign round.block = block;
  assign round.active = active_hold;
  assign round.start = start_hold;
  assign round.stop = stop_hold;
  assign round.coast = coast_hold;
  assign round.cfg = cfg_hold;
  assign round.profile = profile_hold;
  assign round.shadow = shadow_hold;
  assign round.run = (state == ST_RUN);

  assign replay.start = (state == ST_RUN) && !coast_round;
  assign replay.block = block;

  // Raise interrupts
  assign start_late_event = decide && (|decide_late);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_overrun <= 1'b0;
      irq_start_late <= 1'b0;
    end else begin
      irq_overrun <= overrun_event;
      irq_start_late <= start_late_event;
    end
  end

  // Registers and counters
  bbp_sched_regs #(
      .NUM_BANDS (NUM_BANDS),
      .NUM_SLICES(NUM_SLICES)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs              (regs),
      .busy              (state != ST_IDLE),
      .snapshot          (state == ST_SNAP),
      .round_begin       ((state == ST_SNAP) && (snap_step == '0)),
      .round_done        (round_done),
      .coasted_block_done(round_done && last_round && (block_coasted || coast_round)),
      .overrun_event     (overrun_event),
      .start_late_event  (start_late_event),
      .round_index       (round_index),
      .block             (block),
      .replay_valid      (replay.valid),
      .running           (running),
      .start_wait        (start_wait),
      .stop_wait         (stop_wait),
      .start_late        (start_late),
      .enable            (enable),
      .profile_table     (profile_table),
      .start_late_clear  (start_late_clear),
      .start_late_channel(start_late_channel),
      .cfg               (cfg)
  );

endmodule
