// Scheduler unit testbench

// Waive lint for the models
// They keep state in blocking assignments inside clocked processes and start from declared initial
// values.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module tb_sched;
  import bbp_pkg::*;

  localparam int unsigned NUM_BANDS = 2;
  localparam int unsigned NUM_SLICES = 4;
  localparam int unsigned NUM_CHANNELS = NUM_SLICES * CH_PER_SLICE;
  localparam int unsigned SNAP_CYCLES = NUM_SLICES + 2;
  localparam int unsigned SEED = 32'h5C4E_D001;
  localparam int unsigned OVERHEAD_CAP = 506;
  localparam longint HISTORY_LENGTH = longint'(SNAP_CYCLES) + 1;

  localparam logic [19:0] CTRL = REG_SCHED_BASE + 20'h000;
  localparam logic [19:0] STATUS = REG_SCHED_BASE + 20'h004;
  localparam logic [19:0] BLOCK_REG = REG_SCHED_BASE + 20'h008;
  localparam logic [19:0] BUILD = REG_SCHED_BASE + 20'h00C;
  localparam logic [19:0] OVERHEAD_LO = REG_SCHED_BASE + 20'h010;
  localparam logic [19:0] OVERHEAD_HI = REG_SCHED_BASE + 20'h014;
  localparam logic [19:0] IDLE_LO = REG_SCHED_BASE + 20'h018;
  localparam logic [19:0] IDLE_HI = REG_SCHED_BASE + 20'h01C;
  localparam logic [19:0] ROUNDS_REG = REG_SCHED_BASE + 20'h020;
  localparam logic [19:0] OVERRUN_ROUNDS = REG_SCHED_BASE + 20'h024;
  localparam logic [19:0] COASTED_BLOCKS = REG_SCHED_BASE + 20'h028;
  localparam logic [19:0] MAX_OVERHEAD = REG_SCHED_BASE + 20'h02C;
  localparam logic [19:0] PROFILE_BASE = REG_SCHED_BASE + 20'h100;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  bbp_regbus_if regs ();
  bbp_replay_if #(.NUM_BANDS(NUM_BANDS)) replay ();
  bbp_round_if #(.NUM_SLICES(NUM_SLICES)) round ();
  bbp_shadow_if shadow ();
  bbp_latch_if #(.NUM_SLICES(NUM_SLICES)) latch ();
  logic irq_overrun;
  logic irq_start_late;

  bbp_sched #(
      .NUM_BANDS (NUM_BANDS),
      .NUM_SLICES(NUM_SLICES)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs          (regs),
      .replay        (replay),
      .round         (round),
      .shadow        (shadow),
      .latch         (latch),
      .irq_overrun   (irq_overrun),
      .irq_start_late(irq_start_late)
  );

  // Results
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("[%0d] FAIL %s", cycle, what);
    end
  endfunction

  // Channel configuration words
  function automatic chan_cfg_t cfg_pack(input logic [3:0][31:0] words);
    chan_cfg_t value;
    value.band = words[0][1:0];
    value.slot = words[0][13:8];
    value.rep_profile = words[0][18:16];
    value.data_en = words[0][24];
    value.code_len = words[1][13:0];
    value.code_div = words[1][27:16];
    value.ovl_pilot_len = words[2][11:0];
    value.ovl_data_len = words[2][27:16];
    value.ovl_data_base = words[3][10:0];
    value.int_periods = words[3][23:16];
    return value;
  endfunction

  function automatic logic [31:0] cfg_mask(input int word);
    case (word)
      0: return 32'h0107_3F03;
      1: return 32'h0FFF_3FFF;
      2: return 32'h0FFF_0FFF;
      default: return 32'h00FF_07FF;
    endcase
  endfunction

  function automatic rep_profile_t profile_pack(input logic [3:0][31:0] words);
    rep_profile_t value;
    value.early_late.mode = subcarrier_e'(words[0][2:0]);
    value.early_late.boc61_neg = words[0][3];
    value.prompt.mode = subcarrier_e'(words[0][10:8]);
    value.prompt.boc61_neg = words[0][11];
    value.data.mode = subcarrier_e'(words[0][18:16]);
    value.data.boc61_neg = words[0][19];
    value.tm_mask = {words[2][0], words[1]};
    value.tm_period = words[2][13:8];
    value.cboc_v = words[2][19:16];
    value.cboc_w = words[2][23:20];
    value.tap_early = words[3][6:0];
    value.tap_prompt = words[3][14:8];
    value.tap_late = words[3][22:16];
    value.tap_very_late = words[3][30:24];
    return value;
  endfunction

  function automatic logic [19:0] chan_addr(input int channel, input int offset);
    return REG_CHAN_BASE + 20'(channel * REG_CHAN_PAGE_BYTES + offset);
  endfunction

  // Register bus driver
  task automatic reg_access(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strobe, output logic [31:0] rdata, output bit err);
    int waited;
    @(negedge clk);
    regs.req = 1'b1;
    regs.we = write;
    regs.addr = addr;
    regs.wdata = wdata;
    regs.wstrb = strobe;
    @(negedge clk);
    regs.req = 1'b0;
    waited   = 1;
    while (!regs.ack && waited < REGBUS_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(regs.ack, $sformatf("register access 0x%05h answered", addr));
    rdata = regs.rdata;
    err   = regs.err;
  endtask

  task automatic reg_write(input logic [19:0] addr, input logic [31:0] wdata);
    logic [31:0] unused;
    bit err;
    reg_access(1'b1, addr, wdata, 4'hF, unused, err);
    check(!err, $sformatf("write 0x%05h accepted", addr));
  endtask

  task automatic reg_read(input logic [19:0] addr, output logic [31:0] rdata);
    bit err;
    reg_access(1'b0, addr, '0, 4'hF, rdata, err);
    check(!err, $sformatf("read 0x%05h accepted", addr));
  endtask

  // Ring writer and replay
  int block_period = 0;
  int block_timer = 0;
  int jump_request = 0;
  int replay_samples = 64;
  int ring_latency = 2;
  logic [31:0] writer_block;
  logic [31:0] writer_history[2];
  int replay_count;
  int replay_wait;
  bit replay_pending;

  assign replay.writer_block = writer_block;
  assign replay.blocks_complete = writer_block;
  assign replay.busy = replay_pending;
  assign replay.sample = '0;
  assign replay.discontinuity = 1'b0;

  always @(posedge clk) begin
    int advance;
    if (!rst_n) begin
      block_timer <= 0;
    end else begin
      advance = 0;
      if (block_period != 0) begin
        if (block_timer + 1 >= block_period) begin
          block_timer <= 0;
          advance = 1;
        end else begin
          block_timer <= block_timer + 1;
        end
      end
      advance += jump_request;
      jump_request = 0;
      writer_block <= writer_block + 32'(advance);
    end
  end

  always @(posedge clk) begin
    replay.valid <= 1'b0;
    replay.last  <= 1'b0;
    if (!rst_n) begin
      replay_pending = 1'b0;
    end else if (replay.start) begin
      replay_pending = 1'b1;
      replay_wait = ring_latency;
      replay_count = 0;
    end else if (replay_pending) begin
      if (replay_wait > 0) begin
        replay_wait--;
      end else begin
        replay.valid <= 1'b1;
        replay.pos   <= BLOCK_POS_W'(replay_count);
        replay.last  <= (replay_count == replay_samples - 1);
        replay_count++;
        if (replay_count == replay_samples) replay_pending = 1'b0;
      end
    end
  end

  // Measurement latch
  bit latch_armed = 1'b0;

  assign latch.armed = latch_armed;
  assign latch.time_index = '0;

  // Behavioural slices
  int ready_max = 12;
  int saved_max = 6;
  int ready_timer[NUM_SLICES];
  bit ready_armed[NUM_SLICES];
  bit ready_level[NUM_SLICES];
  bit ready_raised[NUM_SLICES];
  int saved_timer[NUM_SLICES];
  bit saved_armed[NUM_SLICES];
  bit wait_last[NUM_SLICES];
  bit slice_restore_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      round.ready <= '0;
      round.saved <= '0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        ready_armed[s] = 1'b0;
        saved_armed[s] = 1'b0;
        wait_last[s] = 1'b0;
        ready_raised[s] = 1'b0;
      end
      slice_restore_prev = 1'b0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        round.saved[s] <= 1'b0;
        if (round.restore && !slice_restore_prev) begin
          ready_armed[s]  = 1'b1;
          ready_timer[s]  = $urandom_range(ready_max, 0);
          ready_level[s]  = $urandom_range(1, 0) == 1;
          ready_raised[s] = 1'b0;
        end
        if (round.run) begin
          round.ready[s] <= 1'b0;
          check(ready_raised[s], $sformatf("run after slice %0d ready", s));
          // Decide from this slice's coast bit
          if (!round.coast[s]) begin
            wait_last[s] = 1'b1;
          end else begin
            saved_armed[s] = 1'b1;
            saved_timer[s] = $urandom_range(saved_max, 0);
          end
        end else if (ready_armed[s]) begin
          if (ready_timer[s] == 0) begin
            round.ready[s] <= 1'b1;
            ready_armed[s]  = 1'b0;
            ready_raised[s] = 1'b1;
          end else begin
            ready_timer[s]--;
          end
        end else if (!ready_level[s]) begin
          round.ready[s] <= 1'b0;
        end
        if (wait_last[s] && replay.valid && replay.last) begin
          wait_last[s]   = 1'b0;
          saved_armed[s] = 1'b1;
          saved_timer[s] = $urandom_range(saved_max, 0);
        end else if (saved_armed[s]) begin
          if (saved_timer[s] == 0) begin
            round.saved[s] <= 1'b1;
            saved_armed[s] = 1'b0;
          end else begin
            saved_timer[s]--;
          end
        end
      end
      slice_restore_prev = round.restore;
    end
  end

  // Loop engine writing shadow entries
  typedef struct {
    int      channel;
    shadow_t entry;
  } shadow_write_t;

  shadow_write_t shadow_queue[$];
  int shadow_gap = 0;

  always @(posedge clk) begin
    shadow_write_t next;
    if (!rst_n) begin
      shadow.valid <= 1'b0;
    end else if (!shadow.valid || shadow.ready) begin
      if (shadow_queue.size() > 0 && $urandom_range(shadow_gap, 0) == 0) begin
        next = shadow_queue.pop_front();
        shadow.valid   <= 1'b1;
        shadow.channel <= CHAN_W'(next.channel);
        shadow.entry   <= next.entry;
      end else begin
        shadow.valid <= 1'b0;
      end
    end
  end

  function automatic shadow_t random_entry(input shadow_kind_e kind,
                                           input logic [31:0] start_block);
    shadow_t entry;
    entry.kind = kind;
    entry.seq = SEQ_W'($urandom);
    entry.gen = GEN_W'($urandom);
    entry.start_block = start_block;
    entry.code_chip = CHIP_W'($urandom);
    entry.code_frac = CODE_FRAC_W'({$urandom, $urandom});
    entry.ovl_index = OVL_W'($urandom);
    entry.carr_fcw = FCW_W'({$urandom, $urandom});
    entry.code_rate_int = CODE_FRAC_W'({$urandom, $urandom});
    entry.code_rate_rem = CODE_DIV_W'($urandom);
    entry.code_block_int = CODE_BLOCK_W'({$urandom, $urandom});
    entry.code_block_rem = CODE_DIV_W'($urandom);
    return entry;
  endfunction

  task automatic send_shadow(input int channel, input shadow_kind_e kind,
                             input logic [31:0] start_block);
    shadow_write_t item;
    item.channel = channel;
    item.entry   = random_entry(kind, start_block);
    shadow_queue.push_back(item);
  endtask

  // Scheduling rules model
  bit running_m[NUM_CHANNELS];
  bit start_wait_m[NUM_CHANNELS];
  bit stop_wait_m[NUM_CHANNELS];
  bit start_late_m[NUM_CHANNELS];
  bit cancelled_m[NUM_CHANNELS];
  logic [31:0] cancelled_block[NUM_CHANNELS];
  shadow_t table_m[NUM_CHANNELS];
  bit table_known[NUM_CHANNELS];
  logic [3:0][31:0] cfg_m[NUM_CHANNELS];
  logic [REP_PROFILES-1:0][3:0][31:0] profile_m;
  bit enable_m = 1'b0;
  bit idle_state_m = 1'b1;
  bit latch_armed_m = 1'b0;
  int exp_round;
  logic [31:0] exp_block;

  // Model bookkeeping per round
  bit mon_restore_prev = 1'b0;
  bit mon_busy = 1'b0;
  bit mon_wait = 1'b0;
  bit mon_coast;
  bit mon_block_coasted = 1'b0;
  logic [NUM_SLICES-1:0] mon_saved_seen;
  bit mon_last_seen;
  logic [NUM_SLICES-1:0] mon_restore_coast;
  logic [2:0] mon_round;
  logic [31:0] mon_block;
  longint mon_span_start;
  longint mon_round_end = -100;
  int mon_valid_in_span;
  bit idle_history[SNAP_CYCLES+1];
  bit mon_held[NUM_CHANNELS];
  bit mon_cfg_pending = 1'b0;
  bit mon_profile_pending = 1'b0;
  int mon_profile_index;
  int mon_profile_word;
  logic [31:0] mon_profile_value;
  int config_writes = 0;
  int mon_cfg_channel;
  int mon_cfg_word;
  logic [31:0] mon_cfg_value;

  // Expected counters and event tallies
  longint overhead_m = 0;
  longint idle_m = 0;
  int rounds_m = 0;
  int overrun_m = 0;
  int coasted_blocks_m = 0;
  int max_overhead_m = 0;
  int late_rounds_m = 0;
  int irq_overrun_count = 0;
  int irq_start_late_count = 0;
  int starts_seen = 0;
  int late_refusals = 0;
  int stops_seen = 0;
  int cancel_checked = 0;
  int collisions = 0;
  int coast_rounds = 0;
  int late_coasts = 0;
  int entered_replays = 0;
  int replays_seen = 0;

  // Rounds logged across a pause
  bit pause_quiet = 1'b0;
  int pause_restores = 0;
  bit pause_log = 1'b0;
  logic [31:0] pause_blocks[$];
  int pause_rounds[$];
  bit pause_coasts[$];

  task automatic model_reset();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      running_m[c] = 1'b0;
      start_wait_m[c] = 1'b0;
      stop_wait_m[c] = 1'b0;
      start_late_m[c] = 1'b0;
      cancelled_m[c] = 1'b0;
      mon_held[c] = 1'b0;
    end
    profile_m = '0;
    enable_m = 1'b0;
    idle_state_m = 1'b1;
    latch_armed_m = 1'b0;
    exp_round = 0;
    mon_restore_prev = 1'b0;
    mon_busy = 1'b0;
    mon_wait = 1'b0;
    mon_cfg_pending = 1'b0;
    mon_profile_pending = 1'b0;
    for (int i = 0; i <= SNAP_CYCLES; i++) idle_history[i] = 1'b0;
  endtask

  task automatic counters_reset();
    overhead_m = 0;
    idle_m = 0;
    rounds_m = 0;
    overrun_m = 0;
    coasted_blocks_m = 0;
    max_overhead_m = 0;
  endtask

  // Channels and latches that need every block
  function automatic bit blocks_needed_m();
    bit needed;
    needed = latch_armed_m;
    for (int c = 0; c < NUM_CHANNELS; c++) needed |= running_m[c] || start_wait_m[c];
    return needed;
  endfunction

  // Check against the model
  always @(posedge clk) begin
    bit any_late;
    cycle <= cycle + 1;
    if (rst_n) begin

      // Follow the ring while disabled, idle and not needed
      // The scheduler takes the block of this edge from the values before it, so this runs ahead
      // of the updates below.
      if (idle_state_m) begin
        if (!enable_m) begin
          if (!blocks_needed_m()) exp_block = writer_block;
        end else if (writer_block != exp_block) begin
          idle_state_m = 1'b0;
        end
      end

      // Account the cycle that ends now
      if (mon_busy) begin
        idle_history[int'(cycle%HISTORY_LENGTH)] = 1'b0;
      end else begin
        idle_history[int'(cycle%HISTORY_LENGTH)] = enable_m;
        if (enable_m) idle_m++;
      end

      // Restore: order, decisions and contents
      if (round.restore && !mon_restore_prev) begin
        if (!mon_busy) begin
          for (int i = 0; i <= SNAP_CYCLES; i++) begin
            if (idle_history[i]) idle_m--;
          end
          mon_span_start = cycle - longint'(SNAP_CYCLES);
        end else begin
          check(cycle == mon_round_end + longint'(SNAP_CYCLES) + 1,
                "next round restores 7 cycles after the last");
          mon_span_start = mon_round_end + 1;
        end
        mon_busy = 1'b1;
        mon_valid_in_span = 0;

        check(round.round == 3'(exp_round) && round.block == exp_block, $sformatf(
              "round order: expected block %0d round %0d, got block %0d round %0d",
              exp_block,
              exp_round,
              round.block,
              round.round
              ));
        if (pause_quiet) pause_restores++;
        if (pause_log) begin
          pause_blocks.push_back(round.block);
          pause_rounds.push_back(int'(round.round));
        end
        mon_round = round.round;
        mon_block = round.block;
        if (round.round == 3'd0) mon_block_coasted = 1'b0;
        mon_restore_coast = round.coast;
        check(round.coast == '0 || (&round.coast), "coast covers every slice");
        if (round.coast != '0) begin
          check((writer_block - round.block) >= 3, "coast at restore only on an entered slot");
        end

        any_late = 1'b0;
        for (int s = 0; s < NUM_SLICES; s++) begin
          int c;
          logic [31:0] diff;
          bit due, ahead, late, start_e, stop_e, active_e;
          c = s * CH_PER_SLICE + int'(round.round);
          diff = round.block - table_m[c].start_block;
          due = start_wait_m[c] && diff == 0;
          ahead = start_wait_m[c] && diff[31];
          late = start_wait_m[c] && !due && !ahead;
          start_e = due;
          stop_e = !start_e && stop_wait_m[c] && running_m[c];
          active_e = start_e || (running_m[c] && !stop_wait_m[c]);
          check(round.start[s] == start_e, $sformatf(
                "start of channel %0d in block %0d", c, round.block));
          check(round.stop[s] == stop_e, $sformatf("stop of channel %0d", c));
          check(round.active[s] == active_e, $sformatf("activity of channel %0d", c));
          if (table_known[c]) begin
            check(round.shadow[s] == table_m[c], $sformatf("shadow entry of channel %0d", c));
          end
          check(round.cfg[s] == cfg_pack(cfg_m[c]), $sformatf("configuration of channel %0d", c));
          check(round.profile[s] == profile_pack(profile_m[cfg_m[c][0][18:16]]), $sformatf(
                "replica profile of channel %0d", c));
          if (start_e) starts_seen++;
          if (late) begin
            late_refusals++;
            any_late = 1'b1;
          end
          if (stop_e) stops_seen++;
          if (cancelled_m[c] && round.block == cancelled_block[c]) begin
            cancel_checked++;
            cancelled_m[c] = 1'b0;
          end
          if (mon_held[c]) collisions++;
          mon_held[c] = 1'b0;
          running_m[c] = active_e;
          start_wait_m[c] = ahead;
          stop_wait_m[c] = 1'b0;
          if (late) start_late_m[c] = 1'b1;
        end
        if (any_late) late_rounds_m++;
        exp_round = (int'(round.round) + 1) % ROUNDS;
        exp_block = (round.round == 3'd7) ? round.block + 1 : round.block;
      end

      // Run cycle
      // The scheduler sees the writer's block as it was two cycles before the run cycle.
      if (round.run) begin
        mon_coast = (writer_history[1] - mon_block) >= 3;
        if (pause_log) pause_coasts.push_back(mon_coast);
        check(replay.start == !mon_coast, $sformatf(
              "replay of block %0d started iff its slot is intact", mon_block));
        check(round.coast == (mon_coast ? '1 : '0), "coast bits at run");
        check(replay.block == mon_block, "replay block");
        if (mon_coast) begin
          overrun_m++;
          coast_rounds++;
          mon_block_coasted = 1'b1;
          if (mon_restore_coast == '0) late_coasts++;
        end else begin
          replays_seen++;
          check((writer_block - mon_block) != 0, "replayed block is complete");
          if ((writer_block - mon_block) >= 3) entered_replays++;
        end
        mon_wait = 1'b1;
        mon_saved_seen = '0;
        mon_last_seen = 1'b0;
      end else if (mon_wait) begin
        if (replay.valid) mon_valid_in_span++;
        mon_saved_seen = mon_saved_seen | round.saved;
        if (replay.valid && replay.last) mon_last_seen = 1'b1;
        if ((&mon_saved_seen) && (mon_coast || mon_last_seen)) begin
          int span;
          int overhead;
          mon_wait = 1'b0;
          mon_round_end = cycle;
          span = int'(cycle - mon_span_start + 1);
          overhead = span - mon_valid_in_span;
          overhead_m += longint'(overhead);
          if (overhead > max_overhead_m) max_overhead_m = overhead;
          rounds_m++;
          if (mon_round == 3'd7) begin
            mon_busy = 1'b0;
            idle_state_m = 1'b1;
            if (mon_block_coasted) coasted_blocks_m++;
          end
        end
      end

      // Shadow writes, held or accepted
      if (shadow.valid && !shadow.ready) begin
        if (int'(shadow.channel) < NUM_CHANNELS) mon_held[int'(shadow.channel)] = 1'b1;
      end
      if (shadow.valid && shadow.ready) begin
        int c;
        c = int'(shadow.channel);
        if (c < NUM_CHANNELS) begin
          if (shadow.entry.kind == SH_START) begin
            start_wait_m[c] = 1'b1;
            cancelled_m[c]  = 1'b0;
          end else begin
            if (start_wait_m[c] && shadow.entry.kind == SH_STOP) begin
              cancelled_m[c] = 1'b1;
              cancelled_block[c] = table_m[c].start_block;
            end
            start_wait_m[c] = 1'b0;
          end
          if (shadow.entry.kind == SH_STOP) stop_wait_m[c] = 1'b1;
          table_m[c] = shadow.entry;
          table_known[c] = 1'b1;
        end
      end

      // Model register writes
      if (regs.req && regs.we && regs.wstrb == 4'hF) begin
        if (regs.addr == CTRL) begin
          enable_m = regs.wdata[0];
          if (regs.wdata[1]) counters_reset();
        end
        if (regs.addr == MAX_OVERHEAD) max_overhead_m = 0;
        if (regs.addr >= PROFILE_BASE && regs.addr < PROFILE_BASE + 20'h80) begin
          mon_profile_pending = 1'b1;
          mon_profile_index = int'(regs.addr[6:4]);
          mon_profile_word = int'(regs.addr[3:2]);
          mon_profile_value = regs.wdata;
        end
        if (regs.addr >= REG_CHAN_BASE && regs.addr[8:0] < 9'h010 &&
            int'(regs.addr[15:9]) < NUM_CHANNELS) begin
          mon_cfg_pending = 1'b1;
          mon_cfg_channel = int'(regs.addr[15:9]);
          mon_cfg_word = int'(regs.addr[3:2]);
          mon_cfg_value = regs.wdata & cfg_mask(int'(regs.addr[3:2]));
        end
        if (regs.addr >= REG_CHAN_BASE && regs.addr[8:0] == 9'h010 && regs.wdata[3]) begin
          start_late_m[int'(regs.addr[15:9])] = 1'b0;
        end
      end
      if (regs.ack && mon_cfg_pending) begin
        mon_cfg_pending = 1'b0;
        if (!regs.err) cfg_m[mon_cfg_channel%NUM_CHANNELS][mon_cfg_word] = mon_cfg_value;
      end
      if (regs.ack && mon_profile_pending) begin
        mon_profile_pending = 1'b0;
        if (!regs.err) profile_m[mon_profile_index][mon_profile_word] = mon_profile_value;
      end

      // Interrupt pulses
      if (irq_overrun) irq_overrun_count++;
      if (irq_start_late) irq_start_late_count++;

      mon_restore_prev = round.restore;
      latch_armed_m = latch_armed;
    end
    writer_history[1] = writer_history[0];
    writer_history[0] = writer_block;
  end

  // Wait helpers
  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_rounds(input int count);
    for (int i = 0; i < count; i++) begin
      @(posedge round.restore);
    end
    @(negedge clk);
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while ((mon_busy || round.restore) && guard < 400000) begin
      @(negedge clk);
      guard++;
    end
    wait_cycles(SNAP_CYCLES + 4);
    check(!mon_busy, "scheduler reached idle");
  endtask

  task automatic drain_shadow();
    while (shadow_queue.size() > 0 || shadow.valid) @(negedge clk);
  endtask

  // Compare the counters with the model
  task automatic check_counters(input string phase);
    logic [31:0] low, high, value;
    longint overhead_read, idle_read;
    reg_read(OVERHEAD_LO, low);
    reg_read(OVERHEAD_HI, high);
    overhead_read = {high, low};
    reg_read(IDLE_LO, low);
    reg_read(IDLE_HI, high);
    idle_read = {high, low};
    check(overhead_read == overhead_m, $sformatf(
          "%s: overhead cycles %0d, model %0d", phase, overhead_read, overhead_m));
    check(idle_read == idle_m, $sformatf("%s: idle cycles %0d, model %0d", phase, idle_read, idle_m
          ));
    reg_read(ROUNDS_REG, value);
    check(value == 32'(rounds_m), $sformatf("%s: rounds %0d, model %0d", phase, value, rounds_m));
    reg_read(OVERRUN_ROUNDS, value);
    check(value == 32'(overrun_m), $sformatf(
          "%s: overrun rounds %0d, model %0d", phase, value, overrun_m));
    reg_read(COASTED_BLOCKS, value);
    check(value == 32'(coasted_blocks_m), $sformatf(
          "%s: coasted blocks %0d, model %0d", phase, value, coasted_blocks_m));
    reg_read(MAX_OVERHEAD, value);
    check(value == 32'(max_overhead_m), $sformatf(
          "%s: max round overhead %0d, model %0d", phase, value, max_overhead_m));
    $display("[%0d] %s: %0d rounds, overhead %0d, idle %0d, max per round %0d, overruns %0d",
             cycle, phase, rounds_m, overhead_m, idle_m, max_overhead_m, overrun_m);
  endtask

  task automatic check_channel_state(input string phase);
    logic [31:0] value;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      reg_read(chan_addr(c, 'h10), value);
      check(value == {28'd0, start_late_m[c], stop_wait_m[c], start_wait_m[c], running_m[c]},
            $sformatf(
            "%s: channel %0d state 0x%0h, model %0b%0b%0b%0b",
            phase,
            c,
            value,
            start_late_m[c],
            stop_wait_m[c],
            start_wait_m[c],
            running_m[c]
            ));
    end
  endtask

  // Pause for some blocks, enable again and check the rounds that follow
  // A held pause must go on from the block after the last one run, and a pause that follows the
  // ring from the block being written when enable is set.
  task automatic pause_case(input string name, input int blocks, input bit held);
    logic [31:0] value;
    logic [31:0] kept;
    logic [31:0] writer_at_enable;
    int replays_before;
    int coasted_blocks;
    int coasted_rounds;
    int first_replay;
    bit in_order;

    reg_write(CTRL, 32'h0);
    wait_idle();
    kept = mon_block + 32'd1;
    pause_restores = 0;
    pause_quiet = 1'b1;
    wait_cycles(block_period * blocks);
    reg_read(BLOCK_REG, value);
    if (held) begin
      check(value == kept, $sformatf(
            "%s: BLOCK holds %0d while paused (reads %0d, ring at %0d)",
            name,
            kept,
            value,
            writer_block
            ));
    end else begin
      check((writer_block - value) <= 32'd1, $sformatf(
            "%s: BLOCK follows the ring while paused (reads %0d, ring at %0d)",
            name,
            value,
            writer_block
            ));
    end
    reg_read(STATUS, value);
    check(!value[2], $sformatf("%s: no round in progress while paused", name));
    pause_quiet = 1'b0;
    check(pause_restores == 0, $sformatf(
          "%s: no round while paused (%0d seen)", name, pause_restores));

    // Log every round from the enable on
    pause_blocks.delete();
    pause_rounds.delete();
    pause_coasts.delete();
    pause_log = 1'b1;
    replays_before = replays_seen;
    writer_at_enable = writer_block;
    $display("[%0d] %s: enable with the ring at block %0d, %0d blocks after the last round", cycle,
             name, writer_at_enable, writer_at_enable - kept);
    reg_write(CTRL, 32'h1);
    wait_rounds(8 * (blocks + 4));
    pause_log = 1'b0;
    check(replays_seen > replays_before, $sformatf("%s: replays resumed", name));

    // Compare the logged rounds
    if (held) begin
      check(pause_blocks.size() > 0 && pause_blocks[0] == kept && pause_rounds[0] == 0, $sformatf(
            "%s: first round after enable is round 0 of block %0d (got block %0d round %0d)",
            name,
            kept,
            pause_blocks[0],
            pause_rounds[0]
            ));
    end else begin
      check(
          pause_blocks.size() > 0 && (writer_at_enable - pause_blocks[0]) <= 32'd1 &&
              pause_rounds[0] == 0,
          $sformatf(
          "%s: first round after enable is round 0 of the block being written (got block %0d)",
          name,
          pause_blocks[0]
          ));
    end
    in_order = 1'b1;
    for (int i = 0; i < pause_blocks.size(); i++) begin
      if (pause_blocks[i] != pause_blocks[0] + 32'(i / ROUNDS) || pause_rounds[i] != i % ROUNDS) begin
        in_order = 1'b0;
      end
    end
    check(in_order, $sformatf(
          "%s: %0d rounds from block %0d ran rounds 0 to 7 of each block once, with no gap",
          name,
          pause_blocks.size(),
          pause_blocks[0]
          ));

    // Count the coasted rounds before the first replay
    first_replay   = -1;
    coasted_rounds = 0;
    for (int i = 0; i < pause_coasts.size(); i++) begin
      if (pause_coasts[i]) coasted_rounds++;
      if (!pause_coasts[i] && first_replay < 0) first_replay = i;
    end
    coasted_blocks = (first_replay < 0) ? 0 : first_replay / ROUNDS;
    check(first_replay >= 0 && first_replay % ROUNDS == 0, $sformatf(
          "%s: the first replay after the pause is a round 0 (round %0d of the log)",
          name,
          first_replay
          ));
    if (held) begin
      check(coasted_blocks > 0 && coasted_blocks >= int'(writer_at_enable - kept) - 2, $sformatf(
            "%s: %0d blocks coasted with the ring %0d blocks ahead",
            name,
            coasted_blocks,
            writer_at_enable - kept
            ));
    end else begin
      check(coasted_rounds == 0, $sformatf(
            "%s: no round coasted (%0d coasted)", name, coasted_rounds));
    end
    $display("[%0d] %s: %0d rounds logged, %0d blocks coasted, first replay at block %0d", cycle,
             name, pause_blocks.size(), coasted_blocks,
             (first_replay < 0) ? 32'd0 : pause_blocks[first_replay]);
  endtask

  // Random configuration and profiles
  task automatic load_tables();
    logic [31:0] value;
    bit err;
    for (int p = 0; p < REP_PROFILES; p++) begin
      for (int w = 0; w < 4; w++) begin
        reg_write(PROFILE_BASE + 20'(p * 16 + w * 4), $urandom);
      end
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int w = 0; w < 4; w++) begin
        value = $urandom;
        if (w == 0) value[1:0] = 2'($urandom_range(NUM_BANDS - 1, 0));
        reg_write(chan_addr(c, w * 4), value);
      end
    end

    // Read back what was written
    for (int p = 0; p < REP_PROFILES; p++) begin
      logic [3:0][31:0] words;
      for (int w = 0; w < 4; w++) reg_read(PROFILE_BASE + 20'(p * 16 + w * 4), words[w]);
      check(profile_pack(words) == profile_pack(profile_m[p]), $sformatf("profile %0d read back", p
            ));
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int w = 0; w < 4; w++) begin
        reg_read(chan_addr(c, w * 4), value);
        check(value == cfg_m[c][w], $sformatf("channel %0d word %0d read back", c, w));
      end
    end

    // Refuse bad requests
    reg_access(1'b1, chan_addr(3, 0), 32'h0000_0003, 4'hF, value, err);
    check(err, "band beyond the build answers SLVERR");
    reg_access(1'b1, chan_addr(3, 4), 32'h0000_0001, 4'h3, value, err);
    check(err, "partial write answers SLVERR");
    reg_access(1'b0, chan_addr(NUM_CHANNELS, 0), '0, 4'hF, value, err);
    check(err, "channel beyond the build answers SLVERR");
    reg_access(1'b0, REG_SCHED_BASE + 20'h0F0, '0, 4'hF, value, err);
    check(err, "unmapped register answers SLVERR");
    reg_read(BUILD, value);
    check(value == {16'd0, 8'(NUM_BANDS), 8'(NUM_SLICES)}, "build register");
  endtask

  // Start channels at chosen blocks
  task automatic start_channels(input int first, input int count, input int lead);
    for (int c = first; c < first + count; c++) begin
      send_shadow(c, SH_START, writer_block + 32'(lead) + 32'($urandom_range(2, 0)));
    end
  endtask

  // Background shadow updates
  bit update_traffic = 1'b0;
  bit config_traffic = 1'b0;
  initial begin
    forever begin
      @(negedge clk);
      if (update_traffic && shadow_queue.size() < 4) begin
        int c;
        c = $urandom_range(NUM_CHANNELS - 1, 0);
        if (running_m[c] && !start_wait_m[c] && !stop_wait_m[c]) send_shadow(c, SH_UPDATE, '0);
      end
    end
  end

  // Watchdog
  initial begin
    #4_000_000;
    $display("[%0d] FAIL watchdog expired", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  // Test sequence
  initial begin
    logic [31:0] value;
    void'($urandom(SEED));
    regs.req = 1'b0;
    regs.we = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    regs.wstrb = '0;
    writer_block = 32'd1000;
    for (int c = 0; c < NUM_CHANNELS; c++) table_known[c] = 1'b0;
    model_reset();
    counters_reset();
    repeat (8) @(negedge clk);
    rst_n = 1'b1;

    $display("[%0d] tables: profiles and channel configuration", cycle);
    load_tables();

    $display("[%0d] rounds: order with fast blocks and no channels", cycle);
    block_period   = 1400;
    replay_samples = 64;
    reg_write(CTRL, 32'h3);
    wait_rounds(20);

    $display("[%0d] start: channels at future blocks, one late, one cancelled", cycle);
    start_channels(0, 12, 2);
    send_shadow(12, SH_START, writer_block - 32'd2);
    send_shadow(13, SH_START, writer_block + 32'd6);
    send_shadow(13, SH_STOP, '0);
    send_shadow(14, SH_START, writer_block + 32'd3);
    wait_rounds(8 * 8);
    check(late_refusals >= 1, "a late start was refused");
    check(cancel_checked >= 1, "a stopped start did not start at its block");
    check(starts_seen >= 12, $sformatf("channels started at their blocks (%0d)", starts_seen));

    $display("[%0d] collisions: shadow updates and configuration writes across restores", cycle);
    shadow_gap = 0;
    update_traffic = 1'b1;
    config_traffic = 1'b1;
    fork
      begin
        wait_rounds(8 * 12);
        config_traffic = 1'b0;
      end
      begin
        while (config_traffic) begin
          int channel;
          int word;
          logic [31:0] word_value;
          channel = $urandom_range(NUM_CHANNELS - 1, 0);
          word = $urandom_range(3, 0);
          word_value = $urandom;
          if (word == 0) word_value[1:0] = 2'($urandom_range(NUM_BANDS - 1, 0));
          if ($urandom_range(3, 0) == 0) begin
            reg_write(PROFILE_BASE + 20'($urandom_range(REP_PROFILES - 1, 0) * 16 + word * 4),
                      word_value);
          end else begin
            reg_write(chan_addr(channel, word * 4), word_value);
          end
          config_writes++;
          repeat ($urandom_range(6, 0)) @(negedge clk);
        end
      end
    join
    update_traffic = 1'b0;
    check(config_writes > 100, $sformatf("configuration writes during rounds (%0d)", config_writes
          ));
    drain_shadow();
    check(collisions >= 4, $sformatf(
          "writes held across a restore of their channel (%0d)", collisions));

    $display("[%0d] stop: running channels stop at their next round", cycle);
    for (int c = 0; c < 6; c++) send_shadow(c, SH_STOP, '0);
    send_shadow(20, SH_START, writer_block + 32'd2);
    wait_rounds(8 * 3);
    check(stops_seen >= 6, $sformatf("stops applied (%0d)", stops_seen));

    $display("[%0d] overrun: writer jumps ahead during a replay", cycle);
    update_traffic = 1'b1;
    @(posedge replay.valid);
    repeat (10) @(negedge clk);
    jump_request = 3;
    wait_rounds(8 * 4);
    check(coast_rounds >= 4, $sformatf(
          "rounds coasted after the writer entered the slot (%0d)", coast_rounds));

    $display("[%0d] overrun: writer enters the slot during a restore", cycle);
    ready_max = 60;
    begin
      int tries;
      tries = 0;
      while (late_coasts == 0 && tries < 16) begin
        @(posedge round.restore);
        @(negedge clk);
        if (round.coast == '0 && round.restore) jump_request = 3 - int'(writer_block - round.block);
        tries++;
        wait_rounds(1);
      end
    end
    check(late_coasts >= 1, "coast raised at run when the slot is entered during the restore");

    $display("[%0d] overrun: writer enters the slot after the last slot check", cycle);
    ready_max = 0;
    begin
      int tries;
      tries = 0;
      while (entered_replays == 0 && tries < 16) begin
        @(posedge round.restore);
        repeat (1 + tries % 2) @(negedge clk);
        if (round.coast == '0 && round.restore) jump_request = 3 - int'(writer_block - round.block);
        tries++;
        wait_rounds(1);
      end
    end
    check(entered_replays >= 1, "replay started when the writer enters the slot after the check");
    ready_max = 12;
    update_traffic = 1'b0;
    drain_shadow();
    wait_rounds(8 * 3);

    $display("[%0d] pause: channels running, a start and a stop written while paused", cycle);
    fork
      pause_case("pause with channels running", 6, 1'b1);
      begin
        wait (pause_quiet);
        wait_cycles(block_period);
        send_shadow(0, SH_START, writer_block - 32'd1);
        send_shadow(6, SH_STOP, '0);
      end
    join
    check(running_m[0] && !running_m[6], "start and stop written while paused were applied");
    check_channel_state("pause with channels running");

    $display("[%0d] pause: a latch armed and no channel", cycle);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (running_m[c] || start_wait_m[c]) send_shadow(c, SH_STOP, '0);
    end
    drain_shadow();
    wait_rounds(8 * 2);
    check(!blocks_needed_m(), "every channel stopped");
    latch_armed = 1'b1;
    pause_case("pause with a latch armed", 5, 1'b1);
    latch_armed = 1'b0;

    $display("[%0d] pause: nothing needs the blocks", cycle);
    pause_case("pause with nothing needed", 5, 1'b0);

    $display("[%0d] counters: disable, let the block finish, compare", cycle);
    reg_write(CTRL, 32'h0);
    wait_idle();
    check_counters("fast blocks");
    check(irq_overrun_count == overrun_m, $sformatf(
          "overrun interrupts %0d, model %0d", irq_overrun_count, overrun_m));
    check(irq_start_late_count == late_rounds_m, $sformatf(
          "start-late interrupts %0d, model %0d", irq_start_late_count, late_rounds_m));
    reg_read(STATUS, value);
    check(value[1:0] == 2'b11, "overrun and start-late status set");
    reg_write(STATUS, 32'h3);
    reg_read(STATUS, value);
    check(value[1:0] == 2'b00, "status cleared by writing ones");
    check_channel_state("fast blocks");
    reg_write(chan_addr(12, 'h10), 32'h8);
    reg_read(chan_addr(12, 'h10), value);
    check(value[3] == 1'b0, "start-late status of a channel cleared by writing one");

    $display("[%0d] capacity: real block length with behavioural slices", cycle);
    block_period = 36828;
    replay_samples = BLOCK_SAMPLES;
    ring_latency = 3;
    ready_max = 120;
    saved_max = 30;
    start_channels(21, 8, 1);
    reg_write(CTRL, 32'h3);
    wait_rounds(8 * 4);
    reg_write(CTRL, 32'h0);
    wait_idle();
    check_counters("real blocks");
    check(max_overhead_m <= OVERHEAD_CAP, $sformatf(
          "round overhead %0d within %0d cycles", max_overhead_m, OVERHEAD_CAP));
    $display("[%0d] capacity: overhead is %0.2f%% of slice cycles in rounds", cycle,
             100.0 * real'(overhead_m) / real'(overhead_m + longint'(rounds_m) * BLOCK_SAMPLES));

    $display("[%0d] reset: in the middle of a round, then an access in the first cycle", cycle);
    block_period   = 1400;
    replay_samples = 64;
    ring_latency   = 2;
    reg_write(CTRL, 32'h1);
    @(posedge replay.valid);
    @(negedge clk);
    rst_n = 1'b0;
    shadow_queue.delete();
    repeat (3) begin
      @(negedge clk);
      check(!regs.ack && !shadow.ready, "no ack and no shadow ready in reset");
    end
    model_reset();
    counters_reset();
    rst_n = 1'b1;
    reg_read(CTRL, value);
    check(value == 32'h0, "control reads zero in the first cycle after reset");
    check_channel_state("after reset");
    reg_write(chan_addr(2, 0), 32'h0000_0001);
    reg_read(chan_addr(2, 0), value);
    check(value == 32'h0000_0001, "configuration written after reset");
    reg_write(CTRL, 32'h1);
    start_channels(2, 1, 2);
    wait_rounds(8 * 7);
    check(running_m[2], "channel runs again after reset");
    reg_write(CTRL, 32'h0);
    wait_idle();
    check_counters("after reset");

    $display(
        "[%0d] summary: %0d starts, %0d refused, %0d stops, %0d held, %0d coasted (%0d at run)",
        cycle, starts_seen, late_refusals, stops_seen, collisions, coast_rounds, late_coasts);
    $display("[%0d] summary: %0d replays, %0d with the writer already in the slot", cycle,
             replays_seen, entered_replays);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_sched failed");
    $finish;
  end

endmodule
