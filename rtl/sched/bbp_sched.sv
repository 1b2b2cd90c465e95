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
    output logic               irq_overrun,
    output logic               irq_start_late
);

  localparam int unsigned NUM_CHANNELS = NUM_SLICES * CH_PER_SLICE;
  localparam int unsigned CHAN_ADDR_W = $clog2(NUM_CHANNELS);
  localparam int unsigned SHADOW_W = $bits(shadow_t);
  localparam int unsigned CFG_W = $bits(chan_cfg_t);

  // The snapshot reads one slice per cycle and decides in its last cycle
  localparam int unsigned SNAP_CYCLES = NUM_SLICES + 2;
  localparam int unsigned SNAP_STEP_W = $clog2(SNAP_CYCLES);
  localparam logic [SNAP_STEP_W-1:0] SNAP_LAST = SNAP_STEP_W'(SNAP_CYCLES - 1);
  localparam int unsigned OVERHEAD_W = 16;
  localparam int unsigned COUNT_W = 64;

  // Region registers
  localparam logic [11:0] OFS_CTRL = 12'h000;
  localparam logic [11:0] OFS_STATUS = 12'h004;
  localparam logic [11:0] OFS_BLOCK = 12'h008;
  localparam logic [11:0] OFS_BUILD = 12'h00C;
  localparam logic [11:0] OFS_OVERHEAD_LO = 12'h010;
  localparam logic [11:0] OFS_OVERHEAD_HI = 12'h014;
  localparam logic [11:0] OFS_IDLE_LO = 12'h018;
  localparam logic [11:0] OFS_IDLE_HI = 12'h01C;
  localparam logic [11:0] OFS_ROUNDS = 12'h020;
  localparam logic [11:0] OFS_OVERRUN_ROUNDS = 12'h024;
  localparam logic [11:0] OFS_COASTED_BLOCKS = 12'h028;
  localparam logic [11:0] OFS_MAX_OVERHEAD = 12'h02C;
  localparam logic [4:0] OFS_PROFILE_PAGE = 5'b00010;

  // Channel page registers
  localparam logic [7:0] OFS_CHAN_STATE = 8'h10;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SNAP,
    ST_RESTORE,
    ST_RUN,
    ST_WAIT
  } state_e;

  state_e                           state;
  logic         [  SNAP_STEP_W-1:0] snap_step;
  logic         [      ROUND_W-1:0] round_index;
  logic         [  BLOCK_NUM_W-1:0] block;
  logic                             coast_round;
  logic                             block_coasted;
  logic         [   NUM_SLICES-1:0] ready_seen;
  logic         [   NUM_SLICES-1:0] saved_seen;
  logic                             last_seen;
  logic                             round_done;
  logic                             round_done_q;
  logic                             alive;

  logic                             enable;
  logic                             clear_counters;
  logic                             overrun_sticky;
  logic                             start_late_sticky;

  logic         [  BLOCK_NUM_W-1:0] complete_diff;
  logic         [  BLOCK_NUM_W-1:0] writer_diff;
  logic                             block_ready;
  logic                             slot_overwritten;
  logic                             restore_done;
  logic                             late_coast;
  logic                             decide;
  logic                             overrun_event;

  // Per-channel state
  logic         [ NUM_CHANNELS-1:0] running;
  logic         [ NUM_CHANNELS-1:0] start_wait;
  logic         [ NUM_CHANNELS-1:0] stop_wait;
  logic         [ NUM_CHANNELS-1:0] start_late;
  logic         [ MAX_CHANNELS-1:0] running_all;
  logic         [ MAX_CHANNELS-1:0] start_wait_all;
  logic         [ MAX_CHANNELS-1:0] stop_wait_all;
  logic         [ MAX_CHANNELS-1:0] start_late_all;

  // Per-slice round state
  logic         [   NUM_SLICES-1:0] active_hold;
  logic         [   NUM_SLICES-1:0] start_hold;
  logic         [   NUM_SLICES-1:0] stop_hold;
  logic         [   NUM_SLICES-1:0] coast_hold;
  logic         [   NUM_SLICES-1:0] start_due;
  logic         [   NUM_SLICES-1:0] start_ahead;
  logic         [   NUM_SLICES-1:0] decide_start;
  logic         [   NUM_SLICES-1:0] decide_late;
  logic         [   NUM_SLICES-1:0] decide_wait;
  logic         [   NUM_SLICES-1:0] decide_stop;
  logic         [   NUM_SLICES-1:0] decide_active;
  chan_cfg_t    [   NUM_SLICES-1:0] cfg_hold;
  rep_profile_t [   NUM_SLICES-1:0] profile_hold;
  shadow_t      [   NUM_SLICES-1:0] shadow_hold;

  rep_profile_t [ REP_PROFILES-1:0] profile_table;

  // Shadow and configuration RAM ports
  logic                             shadow_accept;
  logic                             shadow_write;
  logic                             snap_read;
  logic         [  CHAN_ADDR_W-1:0] snap_addr;
  shadow_t                          shadow_rdata;
  logic         [  BLOCK_NUM_W-1:0] start_diff;
  chan_cfg_t                        cfg_rdata;
  chan_cfg_t                        host_cfg_fields;
  chan_cfg_t                        host_cfg_mask;

  // Register bus
  logic                             sched_hit;
  logic                             page_hit;
  logic         [       CHAN_W-1:0] page_channel;
  logic         [              7:0] page_offset;
  logic         [             11:0] region_offset;
  logic                             full_strobe;
  logic                             cfg_hit;
  logic                             state_hit;
  logic                             profile_hit;
  logic         [REP_PROFILE_W-1:0] profile_index;
  logic                             host_cfg_pending;
  logic                             host_cfg_we;
  logic         [  CHAN_ADDR_W-1:0] host_cfg_channel;
  logic         [              1:0] host_cfg_word;
  logic         [             31:0] host_cfg_wdata;
  logic                             host_cfg_issue;
  logic                             host_cfg_read_q;
  logic         [              1:0] host_cfg_read_word;
  logic                             ack_q;
  logic                             err_q;
  logic         [   REG_DATA_W-1:0] rdata_q;
  logic         [             31:0] count_high_snapshot;

  // Counters
  logic         [      COUNT_W-1:0] overhead_count;
  logic         [      COUNT_W-1:0] idle_count;
  logic         [             31:0] round_count;
  logic         [             31:0] overrun_count;
  logic         [             31:0] coasted_count;
  logic         [   OVERHEAD_W-1:0] round_overhead;
  logic         [   OVERHEAD_W-1:0] max_overhead;

  // Compare blocks with serial arithmetic
  assign complete_diff = replay.blocks_complete - block;
  assign writer_diff   = replay.writer_block - block;
  assign block_ready   = (complete_diff != '0) && !complete_diff[BLOCK_NUM_W-1];

  // Register the slot check
  // The coast decision uses writer_block as it was up to two cycles before the replay starts, so
  // that no path runs from the ring through the comparison to the slices. A writer that entered
  // the slot in those cycles needs six more samples before it writes the slot's first word, long
  // after the replay has read it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_overwritten <= 1'b0;
    end else begin
      slot_overwritten <= !writer_diff[BLOCK_NUM_W-1] && (writer_diff >= BLOCK_NUM_W'(RING_BLOCKS));
    end
  end

  // Check the slot again as the restore ends. A restore can last long enough for the writer to
  // enter the slot and overwrite its first words before the replay reads them.
  assign decide = (state == ST_SNAP) && (snap_step == SNAP_LAST);
  assign restore_done = (state == ST_RESTORE) && (&(ready_seen | round.ready));
  assign late_coast = restore_done && !coast_round && slot_overwritten;
  assign overrun_event = (decide && slot_overwritten) || late_coast;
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
      round_done_q <= 1'b0;
    end else begin
      round_done_q <= round_done;
      unique case (state)
        ST_IDLE: begin
          if (!enable) begin
            block <= replay.blocks_complete;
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
            if (round_index == ROUND_W'(ROUNDS - 1)) begin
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

  // Shadow RAM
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

  bbp_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(SHADOW_W)
  ) u_shadow_ram (
      .clk  (clk),
      .we   (shadow_write),
      .waddr(shadow.channel[CHAN_ADDR_W-1:0]),
      .wdata(shadow.entry),
      .wmask('1),
      .re   (snap_read),
      .raddr(snap_addr),
      .rdata(shadow_rdata)
  );

  // Place a register word in its configuration fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic chan_cfg_t cfg_fields(input logic [31:0] value);
    chan_cfg_t fields;
    fields.band = value[1:0];
    fields.slot = value[13:8];
    fields.rep_profile = value[18:16];
    fields.data_en = value[24];
    fields.code_len = value[13:0];
    fields.code_div = value[27:16];
    fields.ovl_pilot_len = value[11:0];
    fields.ovl_data_len = value[27:16];
    fields.ovl_data_base = value[10:0];
    fields.int_periods = value[23:16];
    return fields;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Mark the fields of one register word
  function automatic chan_cfg_t cfg_word_mask(input logic [1:0] word);
    chan_cfg_t mask;
    mask = '0;
    unique case (word)
      2'd0: begin
        mask.band = '1;
        mask.slot = '1;
        mask.rep_profile = '1;
        mask.data_en = 1'b1;
      end
      2'd1: begin
        mask.code_len = '1;
        mask.code_div = '1;
      end
      2'd2: begin
        mask.ovl_pilot_len = '1;
        mask.ovl_data_len  = '1;
      end
      default: begin
        mask.ovl_data_base = '1;
        mask.int_periods   = '1;
      end
    endcase
    return mask;
  endfunction

  // Gather one register word from the configuration fields
  function automatic logic [31:0] cfg_word(input chan_cfg_t fields, input logic [1:0] word);
    logic [31:0] value;
    value = '0;
    unique case (word)
      2'd0: begin
        value[1:0] = fields.band;
        value[13:8] = fields.slot;
        value[18:16] = fields.rep_profile;
        value[24] = fields.data_en;
      end
      2'd1: begin
        value[13:0]  = fields.code_len;
        value[27:16] = fields.code_div;
      end
      2'd2: begin
        value[11:0]  = fields.ovl_pilot_len;
        value[27:16] = fields.ovl_data_len;
      end
      default: begin
        value[10:0]  = fields.ovl_data_base;
        value[23:16] = fields.int_periods;
      end
    endcase
    return value;
  endfunction

  // Configuration RAM
  // Every channel keeps its decoded fields in one entry, and a host write changes only the fields
  // of its word through the bit mask.
  assign host_cfg_issue  = host_cfg_pending && (state != ST_SNAP);
  assign host_cfg_fields = cfg_fields(host_cfg_wdata);
  assign host_cfg_mask   = cfg_word_mask(host_cfg_word);

  bbp_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(CFG_W)
  ) u_cfg_ram (
      .clk  (clk),
      .we   (host_cfg_issue && host_cfg_we),
      .waddr(host_cfg_channel),
      .wdata(host_cfg_fields),
      .wmask(host_cfg_mask),
      .re   (snap_read || (host_cfg_issue && !host_cfg_we)),
      .raddr(snap_read ? snap_addr : host_cfg_channel),
      .rdata(cfg_rdata)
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
        end else if (regs.req && regs.we && state_hit && (page_channel == CHAN_W'(c)) &&
                     full_strobe && regs.wdata[3]) begin
          start_late[c] <= 1'b0;
        end
      end
    end
  end

  // Widen channel state for register reads
  assign running_all = MAX_CHANNELS'(running);
  assign start_wait_all = MAX_CHANNELS'(start_wait);
  assign stop_wait_all = MAX_CHANNELS'(stop_wait);
  assign start_late_all = MAX_CHANNELS'(start_late);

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
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_overrun <= 1'b0;
      irq_start_late <= 1'b0;
    end else begin
      irq_overrun <= overrun_event;
      irq_start_late <= decide && (|decide_late);
    end
  end

  // Count overhead, idle time and events
  always_ff @(posedge clk) begin
    if (!rst_n || clear_counters) begin
      overhead_count <= '0;
      idle_count <= '0;
      round_count <= '0;
      overrun_count <= '0;
      coasted_count <= '0;
    end else begin
      if ((state != ST_IDLE) && !replay.valid) begin
        overhead_count <= overhead_count + 1'b1;
      end
      if ((state == ST_IDLE) && enable) begin
        idle_count <= idle_count + 1'b1;
      end
      if (round_done) begin
        round_count <= round_count + 1'b1;
      end
      if (overrun_event) begin
        overrun_count <= overrun_count + 1'b1;
      end
      if (round_done && (round_index == ROUND_W'(ROUNDS - 1)) &&
          (block_coasted || coast_round)) begin
        coasted_count <= coasted_count + 1'b1;
      end
    end
  end

  // Track the overhead of each round
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_overhead <= '0;
      max_overhead   <= '0;
    end else begin
      if ((state == ST_SNAP) && (snap_step == '0)) begin
        round_overhead <= OVERHEAD_W'(1);
      end else if ((state != ST_IDLE) && !replay.valid && !(&round_overhead)) begin
        round_overhead <= round_overhead + 1'b1;
      end

      if (clear_counters || (regs.req && regs.we && full_strobe && sched_hit &&
                             (region_offset == OFS_MAX_OVERHEAD))) begin
        max_overhead <= '0;
      end else if (round_done_q && (round_overhead > max_overhead)) begin
        max_overhead <= round_overhead;
      end
    end
  end

  // Decode register requests
  assign region_offset = regs.addr[11:0];
  assign page_channel = regs.addr[CHAN_W+8:9];
  assign page_offset = regs.addr[7:0];
  assign full_strobe = (regs.wstrb == 4'hF);
  assign sched_hit = (regs.addr[REG_ADDR_W-1:12] == REG_SCHED_BASE[REG_ADDR_W-1:12]);
  assign page_hit = (regs.addr[REG_ADDR_W-1:16] == REG_CHAN_BASE[REG_ADDR_W-1:16]) &&
      !regs.addr[8] && ({1'b0, page_channel} < (CHAN_W + 1)'(NUM_CHANNELS));
  assign cfg_hit = page_hit && (page_offset[7:4] == 4'h0);
  assign state_hit = page_hit && (page_offset == OFS_CHAN_STATE);
  assign profile_hit = sched_hit && (region_offset[11:7] == OFS_PROFILE_PAGE);
  assign profile_index = region_offset[6:4];

  assign clear_counters = regs.req && regs.we && full_strobe && sched_hit &&
      (region_offset == OFS_CTRL) && regs.wdata[1];

  // Apply control and profile writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b0;
      overrun_sticky <= 1'b0;
      start_late_sticky <= 1'b0;
      profile_table <= '0;
    end else begin
      if (regs.req && regs.we && full_strobe && sched_hit) begin
        if (region_offset == OFS_CTRL) begin
          enable <= regs.wdata[0];
        end
        if (profile_hit) begin
          unique case (region_offset[3:2])
            2'd0: begin
              profile_table[profile_index].early_late.mode <= subcarrier_e'(regs.wdata[2:0]);
              profile_table[profile_index].early_late.boc61_neg <= regs.wdata[3];
              profile_table[profile_index].prompt.mode <= subcarrier_e'(regs.wdata[10:8]);
              profile_table[profile_index].prompt.boc61_neg <= regs.wdata[11];
              profile_table[profile_index].data.mode <= subcarrier_e'(regs.wdata[18:16]);
              profile_table[profile_index].data.boc61_neg <= regs.wdata[19];
            end
            2'd1: profile_table[profile_index].tm_mask[31:0] <= regs.wdata;
            2'd2: begin
              profile_table[profile_index].tm_mask[TM_SLOTS-1] <= regs.wdata[0];
              profile_table[profile_index].tm_period <= regs.wdata[13:8];
              profile_table[profile_index].cboc_v <= regs.wdata[19:16];
              profile_table[profile_index].cboc_w <= regs.wdata[23:20];
            end
            default: begin
              profile_table[profile_index].tap_early <= regs.wdata[6:0];
              profile_table[profile_index].tap_prompt <= regs.wdata[14:8];
              profile_table[profile_index].tap_late <= regs.wdata[22:16];
              profile_table[profile_index].tap_very_late <= regs.wdata[30:24];
            end
          endcase
        end
      end

      if (overrun_event) begin
        overrun_sticky <= 1'b1;
      end else if (regs.req && regs.we && full_strobe && sched_hit &&
                   (region_offset == OFS_STATUS) && regs.wdata[0]) begin
        overrun_sticky <= 1'b0;
      end

      if (decide && (|decide_late)) begin
        start_late_sticky <= 1'b1;
      end else if (regs.req && regs.we && full_strobe && sched_hit &&
                   (region_offset == OFS_STATUS) && regs.wdata[1]) begin
        start_late_sticky <= 1'b0;
      end
    end
  end

  // Read a region or channel page register
  function automatic logic [REG_DATA_W-1:0] read_profile(input rep_profile_t profile,
                                                         input logic [1:0] word);
    logic [REG_DATA_W-1:0] value;
    value = '0;
    unique case (word)
      2'd0: begin
        value[2:0] = profile.early_late.mode;
        value[3] = profile.early_late.boc61_neg;
        value[10:8] = profile.prompt.mode;
        value[11] = profile.prompt.boc61_neg;
        value[18:16] = profile.data.mode;
        value[19] = profile.data.boc61_neg;
      end
      2'd1: value = profile.tm_mask[31:0];
      2'd2: begin
        value[0] = profile.tm_mask[TM_SLOTS-1];
        value[13:8] = profile.tm_period;
        value[19:16] = profile.cboc_v;
        value[23:20] = profile.cboc_w;
      end
      default: begin
        value[6:0]   = profile.tap_early;
        value[14:8]  = profile.tap_prompt;
        value[22:16] = profile.tap_late;
        value[30:24] = profile.tap_very_late;
      end
    endcase
    return value;
  endfunction

  // Answer the register bus
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q <= 1'b0;
      err_q <= 1'b0;
      rdata_q <= '0;
      count_high_snapshot <= '0;
      host_cfg_pending <= 1'b0;
      host_cfg_we <= 1'b0;
      host_cfg_channel <= '0;
      host_cfg_word <= '0;
      host_cfg_wdata <= '0;
      host_cfg_read_q <= 1'b0;
      host_cfg_read_word <= '0;
    end else begin
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;

      if (regs.req) begin
        if (regs.we && !full_strobe) begin
          ack_q <= 1'b1;
          err_q <= 1'b1;
        end else if (cfg_hit) begin
          if (regs.we && (page_offset[3:2] == 2'd0) &&
              ({1'b0, regs.wdata[1:0]} >= 3'(NUM_BANDS))) begin
            ack_q <= 1'b1;
            err_q <= 1'b1;
          end else begin
            host_cfg_pending <= 1'b1;
            host_cfg_we <= regs.we;
            host_cfg_channel <= CHAN_ADDR_W'(page_channel);
            host_cfg_word <= page_offset[3:2];
            host_cfg_wdata <= regs.wdata;
          end
        end else if (state_hit) begin
          ack_q <= 1'b1;
          rdata_q <= {
            28'd0,
            start_late_all[page_channel],
            stop_wait_all[page_channel],
            start_wait_all[page_channel],
            running_all[page_channel]
          };
        end else if (profile_hit) begin
          ack_q   <= 1'b1;
          rdata_q <= read_profile(profile_table[profile_index], region_offset[3:2]);
        end else if (sched_hit) begin
          ack_q <= 1'b1;
          unique case (region_offset)
            OFS_CTRL: rdata_q <= {31'd0, enable};
            OFS_STATUS: begin
              rdata_q[0] <= overrun_sticky;
              rdata_q[1] <= start_late_sticky;
              rdata_q[2] <= (state != ST_IDLE);
              rdata_q[10:8] <= round_index;
            end
            OFS_BLOCK: rdata_q <= block;
            OFS_BUILD: rdata_q <= {16'd0, 8'(NUM_BANDS), 8'(NUM_SLICES)};
            OFS_OVERHEAD_LO: begin
              rdata_q <= overhead_count[31:0];
              count_high_snapshot <= overhead_count[63:32];
            end
            OFS_IDLE_LO: begin
              rdata_q <= idle_count[31:0];
              count_high_snapshot <= idle_count[63:32];
            end
            OFS_OVERHEAD_HI, OFS_IDLE_HI: rdata_q <= count_high_snapshot;
            OFS_ROUNDS: rdata_q <= round_count;
            OFS_OVERRUN_ROUNDS: rdata_q <= overrun_count;
            OFS_COASTED_BLOCKS: rdata_q <= coasted_count;
            OFS_MAX_OVERHEAD: rdata_q <= 32'(max_overhead);
            default: err_q <= 1'b1;
          endcase
        end else begin
          ack_q <= 1'b1;
          err_q <= 1'b1;
        end
      end

      // Serve configuration RAM accesses outside the snapshot
      if (host_cfg_issue) begin
        host_cfg_pending <= 1'b0;
        if (host_cfg_we) begin
          ack_q <= 1'b1;
        end else begin
          host_cfg_read_q <= 1'b1;
          host_cfg_read_word <= host_cfg_word;
        end
      end
      if (host_cfg_read_q) begin
        host_cfg_read_q <= 1'b0;
        ack_q <= 1'b1;
        rdata_q <= cfg_word(cfg_rdata, host_cfg_read_word);
      end
    end
  end

  assign regs.ack   = ack_q;
  assign regs.err   = err_q;
  assign regs.rdata = rdata_q;

endmodule
