// Tracking slice unit testbench

// Waive width and unused lint
// The reference widens int arithmetic to longint and passes whole ints to helpers that use a few
// bits.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
// Reference model class
/* verilator lint_off DECLFILENAME */

module tb_slice;
  import bbp_pkg::*;

  localparam int unsigned NUM_BANDS = 2;
  localparam int unsigned NUM_SLICES = 1;
  localparam int unsigned NUM_REQ = 2;
  localparam int NUM_CHANNELS = 8;
  localparam int NUM_BLOCKS = 26;
  localparam int unsigned STIMULUS_SEED = 32'h51CE_0001;
  localparam int unsigned CODE_SEED = 32'hC0DE_5EED;
  localparam int unsigned HANDSHAKE_SEED = 32'h0BAD_CAFE;
  localparam int unsigned PLAN_SEED = 32'h7A2D_0F11;
  localparam int unsigned INDEX_SEED = 32'h0517_5E7D;
  localparam int RANDOM_FIRST = 40;
  localparam int RANDOM_BLOCKS = 30;
  localparam int SET_FIRST = 80;
  localparam int SET_BLOCKS = 14;
  localparam int DISC_SAMPLE = 4 * 4092 + 777;
  localparam int TRIPLE_BLOCK = 14;
  localparam int TRIPLE_POS[3] = '{500, 1800, 3000};
  localparam int TRIPLE_LATCH_POS = 2200;
  localparam int WATCHDOG_CYCLES = 8_000_000;

  typedef struct {
    bit valid;
    bit pilot;
    bit data;
    bit b11;
    bit b61;
    bit tm;
    bit boundary;
    bit apply;
    bit signed [47:0] fcw;
    bit [7:0] seq;
    bit [31:0] epoch;
    bit [10:0] ovl;
    bit [10:0] data_ovl;
    bit [13:0] chip;
    bit [47:0] frac;
  } step_rec_t;

  typedef struct {
    int present_from;
    shadow_t entry;
  } posted_t;

  // Channel plan
  typedef struct {
    bit used;
    int start_block;
    int stop_block;
    int coast_first;
    int coast_last;
    longint fcw_step;
    int extra_block;
    int set_entry;
    bit [10:0] set_ovl;
    int set_every;
    chan_cfg_t cfg;
    rep_profile_t profile;
    shadow_t start_entry;
  } plan_t;

  plan_t plan[NUM_CHANNELS];
  longint latch_times[$];
  bit break_at[longint];

  // Shared stimulus functions
  function automatic bit [31:0] mix32(input bit [31:0] x);
    bit [31:0] h;
    h = x;
    h = h ^ (h >> 16);
    h = h * 32'h7FEB_352D;
    h = h ^ (h >> 15);
    h = h * 32'h846C_A68B;
    h = h ^ (h >> 16);
    return h;
  endfunction

  function automatic sample_t sample_at(input longint n, input int band);
    bit      [31:0] h;
    int             i_value;
    int             q_value;
    sample_t        s;
    h = mix32(32'(n) ^ (32'(band) << 28) ^ STIMULUS_SEED);
    i_value = int'(h[7:0] % 7) - 3;
    q_value = int'(h[15:8] % 7) - 3;
    if (h[23:20] == 4'd0) begin
      i_value = 0;
      q_value = 0;
    end
    s.i = 3'(i_value);
    s.q = 3'(q_value);
    return s;
  endfunction

  function automatic bit [31:0] code_word(input bit [CODE_ADDR_W-1:0] address);
    return mix32(32'(address) * 32'h9E37_79B9 ^ CODE_SEED);
  endfunction

  function automatic shadow_t entry_for(input int channel, input int index,
                                        input shadow_t previous);
    shadow_t e;
    longint  q;
    longint  r;
    longint  d;
    if (index % 3 == 0) begin
      return previous;
    end
    e = plan[channel].start_entry;
    e.kind = SH_UPDATE;
    e.seq = plan[channel].start_entry.seq + 8'(index);
    e.carr_fcw = plan[channel].start_entry.carr_fcw + 48'(longint'(index) * plan[channel].fcw_step);
    q = longint'(plan[channel].start_entry.code_rate_int) + longint'(index) * 12_345_678;
    d = longint'(plan[channel].cfg.code_div);
    r = (longint'(index) * 37 + 11) % d;
    e.code_rate_int = 48'(q);
    e.code_rate_rem = 12'(r);
    e.code_block_int = 60'(4092 * q + (4092 * r) / d);
    e.code_block_rem = 12'((4092 * r) % d);

    // Mark overlay index entries
    e.ovl_set = 1'b0;
    e.ovl_index = '0;
    if (index == plan[channel].set_entry) begin
      e.ovl_set   = 1'b1;
      e.ovl_index = plan[channel].set_ovl;
    end else if (plan[channel].set_every > 0 && plan[channel].cfg.ovl_pilot_len != 0 &&
                 index % plan[channel].set_every == 1 % plan[channel].set_every) begin
      e.ovl_set = 1'b1;
      e.ovl_index = 11'(mix32(INDEX_SEED ^ (32'(channel) << 16) ^ 32'(index)) %
                        32'(plan[channel].cfg.ovl_pilot_len));
    end
    return e;
  endfunction

  // Continuous reference model
  class channel_model;
    int channel;
    plan_t p;
    posted_t posted[$];
    int dumps_made;
    int sets_applied;
    dump_t dumps[$];
    bit [10:0] dump_data_ovl[$];
    snapshot_t snaps[$];
    step_rec_t hist[longint];
    longint m;
    longint first_step;
    bit [13:0] chip;
    bit [47:0] frac;
    bit [11:0] rem;
    bit [47:0] q;
    bit [11:0] r;
    bit [59:0] block_int;
    bit [11:0] block_rem;
    bit [7:0] seq;
    bit [3:0] gen;
    bit [31:0] epoch;
    bit [10:0] ovl;
    bit [10:0] data_ovl;
    bit [7:0] periods;
    bit [79:0] phase;
    bit signed [47:0] fcw;
    bit signed [31:0] sums_i[8];
    bit signed [31:0] sums_q[8];
    dump_flags_t flags;
    bit [31:0] lfsr;
    bit running;

    function new(int channel_index, plan_t channel_plan);
      channel = channel_index;
      p = channel_plan;
      running = 0;
      dumps_made = 0;
      sets_applied = 0;
    endfunction

    function shadow_t presented(longint step);
      shadow_t e;
      e = posted[0].entry;
      foreach (posted[i]) begin
        if (longint'(posted[i].present_from) <= (step - 1) / 4092) e = posted[i].entry;
      end
      return e;
    endfunction

    function bit code_bit(bit data_code, bit [13:0] chip_index);
      bit [CODE_ADDR_W-1:0] address;
      bit [31:0] word;
      address = CODE_ADDR_W'(p.cfg.slot) * 1024 + (data_code ? 320 : 0) + chip_index / 32;
      word = code_word(address);
      return word[chip_index%32];
    endfunction

    function bit overlay_bit(bit [10:0] index);
      bit [CODE_ADDR_W-1:0] address;
      bit [31:0] word;
      address = CODE_ADDR_W'(p.cfg.slot) * 1024 + 640 + index / 32;
      word = code_word(address);
      return word[index%32];
    endfunction

    function step_rec_t make_record(bit boundary, bit apply, bit signed [47:0] apply_fcw);
      step_rec_t rec;
      int period;
      bit [19:0] twelve;
      period = (p.profile.tm_period == 0) ? 1 : int'(p.profile.tm_period);
      rec.valid = 1;
      rec.pilot = code_bit(0, chip) ^ ((p.cfg.ovl_pilot_len != 0) ? overlay_bit(ovl) : 1'b0);
      rec.data = code_bit(1, chip) ^
          ((p.cfg.ovl_data_len != 0) ? overlay_bit(11'(data_ovl + p.cfg.ovl_data_base)) : 1'b0);
      rec.b11 = frac[47];
      twelve = 20'(12 * int'(frac[47:32]));
      rec.b61 = twelve[16];
      rec.tm = p.profile.tm_mask[int'(chip)%period];
      rec.boundary = boundary;
      rec.apply = apply;
      rec.fcw = apply_fcw;
      rec.seq = seq;
      rec.epoch = epoch;
      rec.ovl = ovl;
      rec.data_ovl = data_ovl;
      rec.chip = chip;
      rec.frac = frac;
      return rec;
    endfunction

    // Data index from a pilot index
    function bit [10:0] data_index_of(bit [10:0] index);
      return (p.cfg.ovl_data_len == 0) ? 11'd0 : 11'(32'(index) % 32'(p.cfg.ovl_data_len));
    endfunction

    function bit count_epoch();
      int limit;
      epoch = epoch + 1;
      if (p.cfg.ovl_pilot_len == 0) ovl = 0;
      else ovl = (32'(ovl) + 1 == 32'(p.cfg.ovl_pilot_len)) ? 0 : ovl + 1;
      if (p.cfg.ovl_data_len == 0) data_ovl = 0;
      else data_ovl = (32'(data_ovl) + 1 == 32'(p.cfg.ovl_data_len)) ? 0 : data_ovl + 1;
      limit   = (p.cfg.int_periods == 0) ? 1 : int'(p.cfg.int_periods);
      periods = periods + 1;
      if (int'(periods) >= limit) begin
        periods = 0;
        return 1;
      end
      return 0;
    endfunction

    function void step_nco();
      bit [12:0] t;
      bit carry;
      bit [48:0] u;
      bit boundary;
      bit apply;
      bit signed [47:0] apply_fcw;
      t = 13'(rem) + 13'(r);
      carry = t >= 13'(p.cfg.code_div);
      rem = carry ? 12'(t - 13'(p.cfg.code_div)) : 12'(t);
      u = 49'(frac) + 49'(q) + 49'(carry);
      frac = u[47:0];
      boundary = 0;
      apply = 0;
      apply_fcw = 0;
      if (u[48]) begin
        if (chip == p.cfg.code_len - 1) begin
          chip = 0;
          boundary = count_epoch();
        end else begin
          chip = chip + 1;
        end
      end
      m = m + 1;
      if (boundary) begin
        shadow_t e;
        e = presented(m);
        if (e.seq != seq && e.gen == gen) begin
          apply = 1;
          apply_fcw = e.carr_fcw;
          seq = e.seq;
          q = e.code_rate_int;
          r = e.code_rate_rem;
          block_int = e.code_block_int;
          block_rem = e.code_block_rem;
          if (e.kind == SH_UPDATE && e.ovl_set) begin
            ovl = e.ovl_index;
            data_ovl = data_index_of(ovl);
            sets_applied++;
          end
        end
      end
      hist[m] = make_record(boundary, apply, apply_fcw);
    endfunction

    function void post_entry(int dump_block);
      shadow_t previous;
      previous = posted[$].entry;
      posted.push_back('{present_from: dump_block + 1,
                       entry: entry_for(channel, dumps_made + 1, previous)});
    endfunction

    function void start(longint s);
      shadow_t e;
      e = p.start_entry;
      posted.delete();
      posted.push_back('{present_from: int'(s / 4092), entry: e});
      posted.push_back('{present_from: int'(s / 4092) + 1, entry: entry_for(channel, 1, e)});
      if (p.extra_block >= 0) begin
        posted.push_back('{present_from: p.extra_block, entry: entry_for(channel, 50, e)});
      end
      dumps_made = 0;
      chip = e.code_chip;
      frac = e.code_frac;
      rem = 0;
      q = e.code_rate_int;
      r = e.code_rate_rem;
      block_int = e.code_block_int;
      block_rem = e.code_block_rem;
      seq = e.seq;
      gen = e.gen;
      epoch = 0;
      ovl = e.ovl_index;
      data_ovl = data_index_of(ovl);
      periods = 0;
      m = s - longint'(p.profile.tap_prompt);
      first_step = m;
      hist[m] = make_record(0, 0, 0);
      phase = 0;
      fcw = e.carr_fcw;
      for (int k = 0; k < 8; k++) begin
        sums_i[k] = 0;
        sums_q[k] = 0;
      end
      flags = '0;
      flags.start = 1;
      lfsr = 32'h5EED_0000 + 32'(channel);
      running = 1;
    endfunction

    function int trig(int index, bit sine);
      real angle;
      real value;
      angle = 2.0 * 3.14159265358979323846 * (real'(index) + 0.5) / 64.0;
      value = 31.0 * (sine ? $sin(angle) : $cos(angle));
      return (value >= 0.0) ? $rtoi(value + 0.5) : -$rtoi(-value + 0.5);
    endfunction

    function int group_value(group_mode_t g, step_rec_t rec);
      int s11;
      int s61;
      s11 = rec.b11 ? -1 : 1;
      s61 = (rec.b61 ? -1 : 1) * (g.boc61_neg ? -1 : 1);
      case (g.mode)
        SC_NONE: return 1;
        SC_BOC11: return s11;
        SC_BOC61: return s61;
        SC_TMUX: return rec.tm ? s61 : s11;
        SC_CBOC: return int'(p.profile.cboc_v) * s11 + int'(p.profile.cboc_w) * s61;
        SC_HALF_GATE: return rec.b11 ? 0 : 1;
        default: return 0;
      endcase
    endfunction

    function step_rec_t tap(longint n, int delay);
      step_rec_t rec;
      rec.valid = 0;
      if (n - delay >= first_step && hist.exists(n - delay)) rec = hist[n-delay];
      return rec;
    endfunction

    function snapshot_t inactive_snapshot();
      snapshot_t s;
      s = '0;
      s.channel = 7'(channel);
      return s;
    endfunction

    function void emit_dump(longint boundary_time, step_rec_t at, bit zero_sums);
      dump_t d;
      d = '0;
      d.channel = 7'(channel);
      d.gen = gen;
      d.seq = at.seq;
      d.boundary_time = 64'(boundary_time);
      d.epoch = at.epoch;
      d.ovl_index = at.ovl;
      d.flags = flags;
      for (int k = 0; k < 8; k++) begin
        d.sums[k].i = zero_sums ? 0 : sums_i[k];
        d.sums[k].q = zero_sums ? 0 : sums_q[k];
      end
      dumps.push_back(d);
      dump_data_ovl.push_back(at.data_ovl);
      dumps_made++;
      post_entry(int'(boundary_time / 4092));
    endfunction

    function void process_sample(longint n, sample_t x, bit disc, bit latch);
      step_rec_t taps[5];
      step_rec_t prompt;
      int replica[8];
      int c;
      int s;
      int wi;
      int wq;
      bit signed [47:0] fcw_now;
      while (m < n) step_nco();
      taps[0] = tap(n, 0);
      taps[1] = tap(n, int'(p.profile.tap_early));
      taps[2] = tap(n, int'(p.profile.tap_prompt));
      taps[3] = tap(n, int'(p.profile.tap_late));
      taps[4] = tap(n, int'(p.profile.tap_very_late));
      prompt  = taps[2];
      for (int k = 0; k < 5; k++) begin
        replica[k] = taps[k].valid ? (taps[k].pilot ? -1 : 1) *
            group_value(k == 2 ? p.profile.prompt : p.profile.early_late, taps[k]) : 0;
      end
      replica[CORR_DP] = (prompt.valid && p.cfg.data_en) ?
          (prompt.data ? -1 : 1) * group_value(p.profile.data, prompt) : 0;
      replica[CORR_B61] = prompt.valid ? (prompt.pilot ? -1 : 1) * (prompt.b61 ? -1 : 1) : 0;
      replica[CORR_N] = lfsr[0] ? -1 : 1;
      lfsr = (lfsr >> 1) ^ (lfsr[0] ? 32'h8020_0003 : 32'h0);

      c = trig(int'(phase[47:42]), 0);
      s = trig(int'(phase[47:42]), 1);
      wi = int'(x.i) * c + int'(x.q) * s;
      wq = int'(x.q) * c - int'(x.i) * s;

      if (prompt.valid && prompt.boundary) begin
        emit_dump(n, prompt, 0);
        for (int k = 0; k < 8; k++) begin
          sums_i[k] = 0;
          sums_q[k] = 0;
        end
        flags = '0;
      end
      for (int k = 0; k < 8; k++) begin
        sums_i[k] += 32'(wi * replica[k]);
        sums_q[k] += 32'(wq * replica[k]);
      end
      flags.discontinuity |= disc;

      fcw_now = taps[0].apply ? taps[0].fcw : fcw;
      if (latch) begin
        snapshot_t snap;
        snap = '0;
        snap.channel = 7'(channel);
        snap.gen = gen;
        snap.active = 1;
        if (n - longint'(p.profile.tap_prompt) >= first_step) begin
          step_rec_t at;
          at = hist[n-longint'(p.profile.tap_prompt)];
          snap.discontinuity = flags.discontinuity;
          snap.carr_cycles = phase[79:48];
          snap.carr_frac = phase[47:0];
          snap.carr_fcw = fcw_now;
          snap.code_chip = at.chip;
          snap.code_frac = at.frac;
          snap.ovl_index = at.ovl;
          snap.epoch = at.epoch;
        end else begin
          snap.overrun = 1;
        end
        snaps.push_back(snap);
      end
      phase = phase + {{32{fcw_now[47]}}, fcw_now};
      fcw   = fcw_now;
    endfunction

    function void coast_block(longint s0, bit latch);
      bit coasted_boundary;
      bit [12:0] t;
      bit carry;
      bit [48:0] u;
      bit [14:0] chip_sum;
      bit signed [47:0] fcw_now;
      step_rec_t at_s0;
      while (m < s0) step_nco();
      coasted_boundary = 0;
      for (longint j = s0 - longint'(p.profile.tap_prompt); j <= s0; j++) begin
        if (j >= first_step && hist.exists(j) && hist[j].boundary) coasted_boundary = 1;
      end
      at_s0 = hist[s0];

      // Jump the code NCO
      t = 13'(rem) + 13'(block_rem);
      carry = t >= 13'(p.cfg.code_div);
      rem = carry ? 12'(t - 13'(p.cfg.code_div)) : 12'(t);
      u = 49'(frac) + 49'(block_int[47:0]) + 49'(carry);
      frac = u[47:0];
      chip_sum = 15'(chip) + 15'(block_int[59:48]) + 15'(u[48]);
      if (chip_sum >= 15'(p.cfg.code_len)) begin
        chip = 14'(chip_sum - 15'(p.cfg.code_len));
        if (count_epoch()) coasted_boundary = 1;
      end else begin
        chip = chip_sum[13:0];
      end
      m = s0 + 4092;
      first_step = m;
      hist[m] = make_record(0, 0, 0);

      // Jump the carrier
      fcw_now = at_s0.apply ? at_s0.fcw : fcw;
      phase = phase + 80'(longint'(fcw_now) * 4092);
      fcw = fcw_now;

      if (coasted_boundary) begin
        step_rec_t now;
        now = hist[m];
        flags.overrun = 1;
        emit_dump(s0, now, 1);
        for (int k = 0; k < 8; k++) begin
          sums_i[k] = 0;
          sums_q[k] = 0;
        end
        flags = '0;
      end
      flags.overrun = 1;
      if (latch) begin
        snapshot_t snap;
        snap = '0;
        snap.channel = 7'(channel);
        snap.gen = gen;
        snap.active = 1;
        snap.overrun = 1;
        snaps.push_back(snap);
      end
    endfunction

    function void run_plan(int first_block, int end_block);
      for (int k = first_block; k < end_block; k++) begin
        longint s0;
        longint latch_at;
        bit has_latch;
        s0 = longint'(k) * 4092;
        has_latch = 0;
        latch_at = -1;
        foreach (latch_times[i]) begin
          if (latch_times[i] >= s0 && latch_times[i] < s0 + 4092) begin
            has_latch = 1;
            latch_at  = latch_times[i];
          end
        end
        if (p.used && k == p.start_block) start(s0);
        if (p.used && k == p.stop_block) running = 0;
        if (!running) begin
          if (has_latch) snaps.push_back(inactive_snapshot());
        end else if (k >= p.coast_first && k <= p.coast_last) begin
          coast_block(s0, has_latch);
        end else begin
          for (int pos = 0; pos < 4092; pos++) begin
            process_sample(s0 + pos, sample_at(s0 + pos, int'(p.cfg.band)), break_at.exists(s0 + pos
                           ), has_latch && (s0 + pos) == latch_at);
          end
        end
      end
    endfunction
  endclass

  // Clock, reset and interfaces
  logic clk;
  logic rst_n;
  int   cycle;

  bbp_round_if #(.NUM_SLICES(NUM_SLICES)) round_bus ();
  bbp_replay_if #(.NUM_BANDS(NUM_BANDS)) replay_bus ();
  bbp_code_if #(.NUM_REQ(NUM_REQ)) code_bus ();
  bbp_dump_if #(.NUM_SLICES(NUM_SLICES)) dump_bus ();
  bbp_latch_if #(.NUM_SLICES(NUM_SLICES)) latch_bus ();

  bbp_slice #(
      .SLICE_INDEX(0),
      .NUM_BANDS  (NUM_BANDS),
      .NUM_SLICES (NUM_SLICES),
      .NUM_REQ    (NUM_REQ)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .round (round_bus),
      .replay(replay_bus),
      .code  (code_bus),
      .dump  (dump_bus),
      .latch (latch_bus)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("tb_slice: watchdog fired at cycle %0d", cycle);
      $fatal(1, "0 passed, 1 failed");
    end
  end

  // Behavioural code store
  // The store picks a request after a random wait, shows the grant a cycle later and the data
  // CODE_RD_LAT cycles after the grant.
  int unsigned                   handshake_state = HANDSHAKE_SEED;
  int                            grant_wait;
  logic                          picked;
  int                            rdata_delay;
  logic        [CODE_ADDR_W-1:0] granted_addr;

  function automatic int next_random();
    handshake_state = mix32(handshake_state + 32'h6D2B_79F5);
    return int'(handshake_state & 32'h7FFF_FFFF);
  endfunction

  assign code_bus.req[1]  = 1'b0;
  assign code_bus.addr[1] = '0;

  always @(negedge clk) begin
    code_bus.gnt <= '0;
    code_bus.gnt[0] <= picked;
    picked <= 1'b0;
    code_bus.rvalid <= '0;
    if (rdata_delay > 0) begin
      rdata_delay <= rdata_delay - 1;
      if (rdata_delay == 1) begin
        code_bus.rvalid[0] <= 1'b1;
        code_bus.rdata <= code_word(granted_addr);
      end
    end
    if (code_bus.req[0] && rdata_delay == 0 && !picked && !code_bus.gnt[0]) begin
      if (grant_wait == 0) begin
        picked <= 1'b1;
        granted_addr <= code_bus.addr[0];
        rdata_delay <= CODE_RD_LAT + 1;
        grant_wait <= next_random() % 7;
      end else begin
        grant_wait <= grant_wait - 1;
      end
    end
  end

  // Loop stand-in
  dump_t     got_dumps[NUM_CHANNELS][$];
  snapshot_t got_snaps[NUM_CHANNELS][$];
  posted_t   posted   [NUM_CHANNELS][$];

  always @(negedge clk) begin
    dump_bus.ready[0]  <= (next_random() % 4) != 0;
    latch_bus.ready[0] <= (next_random() % 3) != 0;
  end

  always @(posedge clk) begin
    if (rst_n && dump_bus.valid[0] && dump_bus.ready[0]) begin
      dump_t d;
      int    ch;
      shadow_t previous;
      d  = dump_bus.dump[0];
      ch = int'(d.channel);
      got_dumps[ch].push_back(d);
      previous = posted[ch][$].entry;
      posted[ch].push_back('{present_from: int'(d.boundary_time / 4092) + 1,
                           entry: entry_for(ch, got_dumps[ch].size() + 1, previous)});
      $display("tb_slice: dump channel %0d at %0d, seq %0d, flags %b, epoch %0d, P %0d/%0d, VE %0d",
               ch, d.boundary_time, d.seq, d.flags, d.epoch, d.sums[CORR_P].i, d.sums[CORR_P].q,
               d.sums[CORR_VE].i);
    end
    if (rst_n && latch_bus.valid[0] && latch_bus.ready[0]) begin
      snapshot_t s;
      s = latch_bus.snap[0];
      got_snaps[int'(s.channel)].push_back(s);
    end
  end

  function automatic shadow_t presented_entry(int ch, int block);
    shadow_t e;
    e = posted[ch][0].entry;
    foreach (posted[ch][i]) begin
      if (posted[ch][i].present_from <= block) e = posted[ch][i].entry;
    end
    return e;
  endfunction

  int restore_cycle;
  int run_cycle;
  int last_cycle;
  int max_ready_wait = 0;
  int max_coast_wait = 0;
  int max_save_wait = 0;

  // Scheduler stand-in
  task automatic run_round(int block, int ch, int reset_at = -1, bit release_reset = 0);
    bit active;
    bit start;
    bit stop;
    bit coast;
    longint latch_at;
    start  = plan[ch].used && block == plan[ch].start_block;
    stop   = plan[ch].used && block == plan[ch].stop_block;
    active = plan[ch].used && block >= plan[ch].start_block && block < plan[ch].stop_block;
    coast  = block >= plan[ch].coast_first && block <= plan[ch].coast_last;
    if (start) begin
      posted[ch].delete();
      posted[ch].push_back('{present_from: block, entry: plan[ch].start_entry});
      posted[ch].push_back('{present_from: block + 1,
                           entry: entry_for(ch, 1, plan[ch].start_entry)});
      if (plan[ch].extra_block >= 0) begin
        posted[ch].push_back('{present_from: plan[ch].extra_block,
                             entry: entry_for(ch, 50, plan[ch].start_entry)});
      end
    end
    latch_at = -1;
    foreach (latch_times[i]) begin
      if (latch_times[i] >= longint'(block) * 4092 && latch_times[i] < longint'(block + 1) * 4092)
        latch_at = latch_times[i];
    end

    @(negedge clk);
    if (release_reset) rst_n <= 1'b1;
    round_bus.round <= 3'(ch);
    round_bus.block <= 32'(block);
    round_bus.active[0] <= active;
    round_bus.start[0] <= start;
    round_bus.stop[0] <= stop;
    round_bus.coast[0] <= 1'b0;
    round_bus.cfg[0] <= plan[ch].cfg;
    round_bus.profile[0] <= plan[ch].profile;
    round_bus.shadow[0] <= plan[ch].used ? presented_entry(ch, block) : '0;
    latch_bus.armed <= latch_at >= 0;
    latch_bus.time_index <= (latch_at >= 0) ? 64'(latch_at) : '0;
    round_bus.restore <= 1'b1;
    restore_cycle = cycle;
    do @(negedge clk); while (!round_bus.ready[0]);
    if (cycle - restore_cycle > max_ready_wait) max_ready_wait = cycle - restore_cycle;
    round_bus.restore <= 1'b0;
    round_bus.run <= 1'b1;
    round_bus.coast[0] <= coast;
    @(negedge clk);
    round_bus.run <= 1'b0;
    run_cycle = cycle;

    if (!coast) begin
      int pos;
      pos = 0;
      repeat (3) @(negedge clk);
      while (pos < 4092) begin
        longint n;
        n = longint'(block) * 4092 + pos;
        if (pos == reset_at) begin
          replay_bus.valid <= 1'b0;
          replay_bus.last <= 1'b0;
          rst_n <= 1'b0;
          repeat (3) @(negedge clk);
          return;
        end
        if (next_random() % 10 == 0) begin
          replay_bus.valid <= 1'b0;
        end else begin
          replay_bus.valid <= 1'b1;
          replay_bus.pos   <= 12'(pos);
          for (int b = 0; b < int'(NUM_BANDS); b++) replay_bus.sample[b] <= sample_at(n, b);
          replay_bus.discontinuity <= break_at.exists(n);
          replay_bus.last <= pos == 4091;
          pos++;
        end
        @(negedge clk);
      end
      replay_bus.valid <= 1'b0;
      replay_bus.last  <= 1'b0;
      last_cycle = cycle;
    end
    while (!round_bus.saved[0]) @(negedge clk);
    if (coast && cycle - run_cycle > max_coast_wait) max_coast_wait = cycle - run_cycle;
    if (!coast && cycle - last_cycle > max_save_wait) max_save_wait = cycle - last_cycle;
    latch_bus.armed <= 1'b0;
  endtask

  // Channel plans
  function automatic void set_taps(int ch, int early, int prompt, int late, int very_late);
    plan[ch].profile.tap_early = 7'(early);
    plan[ch].profile.tap_prompt = 7'(prompt);
    plan[ch].profile.tap_late = 7'(late);
    plan[ch].profile.tap_very_late = 7'(very_late);
  endfunction

  // Start k samples before an epoch
  function automatic void plan_channel(int ch, int start_block, int band, int slot, int code_len,
                                       int code_div, bit [47:0] rate, longint k);
    bit [61:0] start_phase;
    plan[ch].used = 1;
    plan[ch].start_block = start_block;
    plan[ch].fcw_step = 777_777;
    plan[ch].cfg.band = 2'(band);
    plan[ch].cfg.slot = 6'(slot);
    plan[ch].cfg.code_len = 14'(code_len);
    plan[ch].cfg.code_div = 12'(code_div);
    plan[ch].cfg.int_periods = 8'd1;
    plan[ch].start_entry.kind = SH_START;
    plan[ch].start_entry.seq = 8'(ch * 31);
    plan[ch].start_entry.gen = 4'(ch + 1);
    plan[ch].start_entry.start_block = 32'(start_block);
    plan[ch].start_entry.carr_fcw = 48'sh0000_1234_5678 * 48'(ch);
    plan[ch].start_entry.code_rate_int = rate;
    start_phase = (62'(code_len) << 48) - 62'(k) * 62'(rate);
    plan[ch].start_entry.code_chip = start_phase[61:48];
    plan[ch].start_entry.code_frac = start_phase[47:0];
    plan[ch].start_entry.code_block_int = 60'(4092) * 60'(rate);
  endfunction

  // Random plans, drawn from PLAN_SEED
  int unsigned plan_state = PLAN_SEED;

  function automatic int unsigned draw(int unsigned range);
    plan_state = mix32(plan_state + 32'h9E37_79B9);
    return plan_state % range;
  endfunction

  function automatic group_mode_t draw_group();
    group_mode_t g;
    g.mode = subcarrier_e'(draw(8));
    g.boc61_neg = draw(2) == 1;
    return g;
  endfunction

  function automatic void make_random_plans();
    int divisors[5] = '{115, 120, 1200, 1540, 2400};
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int taps[4];
      int code_len;
      real rate;
      plan[c].used = 1;
      plan[c].start_block = RANDOM_FIRST + int'(draw(6));
      plan[c].stop_block = (draw(4) == 0) ? plan[c].start_block + 6 + int'(draw(10)) : 1 << 20;
      plan[c].coast_first = 1 << 20;
      plan[c].coast_last = -1;
      if (draw(2) == 1) begin
        plan[c].coast_first = plan[c].start_block + int'(draw(8));
        plan[c].coast_last  = plan[c].coast_first + int'(draw(2));
      end
      plan[c].fcw_step = longint'(draw(2_000_000)) - 1_000_000;
      plan[c].extra_block = -1;
      plan[c].set_entry = -1;
      plan[c].set_every = (mix32(INDEX_SEED + 32'(c)) % 3 == 0) ?
          1 + int'(mix32(INDEX_SEED - 32'(c)) % 3) : 0;

      code_len = 2000 + int'(draw(2500));
      if (code_len % 32 != 0 && code_len % 32 < 16) code_len += 16;
      rate = 0.12 + 0.16 * real'(draw(1000)) / 1000.0;
      if (real'(code_len) / rate < 8400.0) rate = real'(code_len) / 8400.0;
      plan[c].cfg = '0;
      plan[c].cfg.band = 2'(draw(2));
      plan[c].cfg.slot = 6'(draw(48));
      plan[c].cfg.code_len = 14'(code_len);
      plan[c].cfg.data_en = draw(2) == 1;
      plan[c].cfg.ovl_pilot_len = (draw(3) == 0) ? 12'd0 : 12'(1 + draw(60));
      // Draw the data length apart
      // It then need not divide the pilot's length.
      plan[c].cfg.ovl_data_len = (draw(2) == 0) ? 12'd0 :
          12'(1 + mix32(INDEX_SEED ^ 32'hDA7A_0000 ^ 32'(c)) % 60);
      plan[c].cfg.ovl_data_base = 11'(draw(2048));
      plan[c].cfg.code_div = 12'(divisors[draw(5)]);
      plan[c].cfg.int_periods = 8'(draw(4));

      plan[c].profile.early_late = draw_group();
      plan[c].profile.prompt = draw_group();
      plan[c].profile.data = draw_group();
      plan[c].profile.tm_mask = {1'(draw(2)), 32'(draw(32'hFFFF_FFFF))};
      plan[c].profile.tm_period = 6'(1 + draw(33));
      plan[c].profile.cboc_v = 4'(draw(16));
      plan[c].profile.cboc_w = 4'(draw(16));
      foreach (taps[i]) taps[i] = int'(draw(128));
      taps.sort();
      set_taps(c, taps[0], taps[1], taps[2], taps[3]);

      plan[c].start_entry = '0;
      plan[c].start_entry.kind = SH_START;
      plan[c].start_entry.seq = 8'(draw(256));
      plan[c].start_entry.gen = 4'(draw(16));
      plan[c].start_entry.start_block = 32'(plan[c].start_block);
      plan[c].start_entry.code_chip = 14'(draw(32'(code_len)));
      plan[c].start_entry.code_frac = {16'(draw(65536)), 32'(draw(32'hFFFF_FFFF))};
      plan[c].start_entry.ovl_index = (plan[c].cfg.ovl_pilot_len == 0) ? 11'd0 :
          11'(draw(32'(plan[c].cfg.ovl_pilot_len)));
      plan[c].start_entry.carr_fcw = 48'(longint'(draw(32'hFFFF_FFFF)) * 16 - 64'sh8_0000_0000);
      plan[c].start_entry.code_rate_int = 48'(longint'(rate * 281474976710656.0));
      plan[c].start_entry.code_rate_rem = 12'(draw(32'(plan[c].cfg.code_div)));
      begin
        longint q;
        longint r;
        longint d;
        q = longint'(plan[c].start_entry.code_rate_int);
        r = longint'(plan[c].start_entry.code_rate_rem);
        d = longint'(plan[c].cfg.code_div);
        plan[c].start_entry.code_block_int = 60'(4092 * q + (4092 * r) / d);
        plan[c].start_entry.code_block_rem = 12'((4092 * r) % d);
      end
    end
    for (int i = 0; i < 5; i++) begin
      latch_times.push_back(longint'(RANDOM_FIRST + int'(draw(RANDOM_BLOCKS
                            ))) * 4092 + longint'(draw(4092)));
    end

    // Draw the breaks
    begin
      longint base;
      base = longint'(RANDOM_FIRST + 6 + int'(draw(RANDOM_BLOCKS - 6))) * 4092;
      for (int i = 0; i < 3; i++) break_at[base+longint'(draw(4092))] = 1;
      for (int i = 0; i < 4; i++) begin
        break_at[longint'(RANDOM_FIRST+int'(draw(RANDOM_BLOCKS)))*4092+longint'(draw(4092))] = 1;
      end
    end
  endfunction

  // Triple block breaks in range
  function automatic int triple_breaks(longint first, longint last);
    int mask;
    mask = 0;
    for (int i = 0; i < 3; i++) begin
      longint n;
      n = longint'(TRIPLE_BLOCK) * 4092 + longint'(TRIPLE_POS[i]);
      if (n >= first && n <= last) mask |= 1 << i;
    end
    return mask;
  endfunction

  function automatic void make_plans();
    longint k_a;
    longint k_b;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      plan[c].used = 0;
      plan[c].start_block = 1 << 20;
      plan[c].stop_block = 1 << 20;
      plan[c].coast_first = 1 << 20;
      plan[c].coast_last = -1;
      plan[c].fcw_step = 777_777;
      plan[c].extra_block = -1;
      plan[c].set_entry = -1;
      plan[c].set_ovl = '0;
      plan[c].set_every = 0;
      plan[c].cfg = '0;
      plan[c].profile = '0;
      plan[c].start_entry = '0;
    end

    // Channel 0, E1-like TMBOC
    // The boundary crosses a round edge and the channel stops at block 14.
    plan[0].used = 1;
    plan[0].start_block = 1;
    plan[0].stop_block = 14;
    plan[0].cfg.band = 2'd0;
    plan[0].cfg.slot = 6'd3;
    plan[0].cfg.code_len = 14'd2996;
    plan[0].cfg.data_en = 1'b1;
    plan[0].cfg.ovl_pilot_len = 12'd25;
    plan[0].cfg.ovl_data_len = 12'd25;
    plan[0].cfg.ovl_data_base = 11'd100;
    plan[0].cfg.code_div = 12'd1540;
    plan[0].cfg.int_periods = 8'd1;
    plan[0].profile.early_late = '{mode: SC_TMUX, boc61_neg: 1'b1};
    plan[0].profile.prompt = '{mode: SC_BOC11, boc61_neg: 1'b0};
    plan[0].profile.data = '{mode: SC_CBOC, boc61_neg: 1'b0};
    plan[0].profile.tm_mask = 33'h0_0808_0405;
    plan[0].profile.tm_period = 6'd33;
    plan[0].profile.cboc_v = 4'd10;
    plan[0].profile.cboc_w = 4'd3;
    plan[0].profile.tap_early = 7'd2;
    plan[0].profile.tap_prompt = 7'd4;
    plan[0].profile.tap_late = 7'd6;
    plan[0].profile.tap_very_late = 7'd9;
    plan[0].start_entry.kind = SH_START;
    plan[0].start_entry.seq = 8'd40;
    plan[0].start_entry.gen = 4'd5;
    plan[0].start_entry.start_block = 32'd1;
    plan[0].start_entry.ovl_index = 11'd23;
    plan[0].start_entry.carr_fcw = 48'sh0123_4567_89AB;
    plan[0].start_entry.code_rate_int = 48'h3333_3333_3333;
    k_a = 3 * 4092 + 1;
    begin
      bit [61:0] start_phase;
      start_phase = (62'(2996) << 48) - 62'(k_a) * 62'(plan[0].start_entry.code_rate_int);
      plan[0].start_entry.code_chip = start_phase[61:48];
      plan[0].start_entry.code_frac = start_phase[47:0];
    end
    plan[0].start_entry.code_block_int = 60'(4092) * 60'(plan[0].start_entry.code_rate_int);

    // Channel 1, CBOC prompt
    // BOC(6,1) early-late, coasted over blocks 7 and 8.
    plan[1].used = 1;
    plan[1].start_block = 2;
    plan[1].coast_first = 7;
    plan[1].coast_last = 8;
    plan[1].cfg.band = 2'd1;
    plan[1].cfg.slot = 6'd7;
    plan[1].cfg.code_len = 14'd2100;
    plan[1].cfg.code_div = 12'd115;
    plan[1].cfg.int_periods = 8'd1;
    plan[1].profile.early_late = '{mode: SC_BOC61, boc61_neg: 1'b1};
    plan[1].profile.prompt = '{mode: SC_CBOC, boc61_neg: 1'b1};
    plan[1].profile.data = '{mode: SC_HALF_GATE, boc61_neg: 1'b0};
    plan[1].profile.cboc_v = 4'd9;
    plan[1].profile.cboc_w = 4'd5;
    plan[1].profile.tap_early = 7'd1;
    plan[1].profile.tap_prompt = 7'd3;
    plan[1].profile.tap_late = 7'd3;
    plan[1].profile.tap_very_late = 7'd3;
    plan[1].start_entry.kind = SH_START;
    plan[1].start_entry.seq = 8'd200;
    plan[1].start_entry.gen = 4'd2;
    plan[1].start_entry.start_block = 32'd2;
    plan[1].start_entry.carr_fcw = -48'sh0000_7654_3210;
    plan[1].start_entry.code_rate_int = 48'h147A_E147_AE14;
    k_b = 5 * 4092 + 2000;
    begin
      bit [61:0] start_phase;
      start_phase = (62'(2100) << 48) - 62'(k_b) * 62'(plan[1].start_entry.code_rate_int);
      plan[1].start_entry.code_chip = start_phase[61:48];
      plan[1].start_entry.code_frac = start_phase[47:0];
    end
    plan[1].start_entry.code_block_int = 60'(4092) * 60'(plan[1].start_entry.code_rate_int);

    // Channel 2, latches only
    plan[2].cfg.band = 2'd0;

    // Channel 3, L5-like BPSK(10)
    // A 20-bit pilot and 10-bit data overlay, the boundary on a round's first sample and Doppler
    // through zero.
    plan_channel(3, 3, 1, 11, 2100, 115, 48'h3FF0_0000_0000, 2 * 4092);
    plan[3].fcw_step = -400_000;
    plan[3].start_entry.carr_fcw = 48'sd900_000;
    plan[3].start_entry.ovl_index = 11'd17;
    plan[3].cfg.data_en = 1'b1;
    plan[3].cfg.ovl_pilot_len = 12'd20;
    plan[3].cfg.ovl_data_len = 12'd10;
    plan[3].cfg.ovl_data_base = 11'd40;
    plan[3].profile.early_late = '{mode: SC_NONE, boc61_neg: 1'b0};
    plan[3].profile.prompt = '{mode: SC_NONE, boc61_neg: 1'b0};
    plan[3].profile.data = '{mode: SC_NONE, boc61_neg: 1'b0};
    set_taps(3, 1, 2, 3, 5);

    // Channel 4, TM6 replica
    // The boundary is on the last sample of a round.
    plan_channel(4, 2, 0, 12, 4092, 1540, 48'h3333_3333_3333, 3 * 4092 - 1);
    plan[4].profile.early_late = '{mode: SC_TMUX, boc61_neg: 1'b1};
    plan[4].profile.prompt = '{mode: SC_BOC11, boc61_neg: 1'b0};
    plan[4].profile.data = '{mode: SC_CBOC, boc61_neg: 1'b0};
    plan[4].profile.tm_mask = 33'h0_0000_0001;
    plan[4].profile.tm_period = 6'd2;
    plan[4].profile.cboc_v = 4'd10;
    plan[4].profile.cboc_w = 4'd3;
    plan[4].cfg.data_en = 1'b1;
    set_taps(4, 1, 2, 3, 4);

    // Wrap the data overlay
    // A 13-bit data overlay and no pilot overlay, with the area wrapping past bit 2047.
    plan[4].cfg.ovl_data_len = 12'd13;
    plan[4].cfg.ovl_data_base = 11'd2040;
    plan[4].start_entry.ovl_index = 11'd30;

    // Channel 5, entry on a coast
    plan_channel(5, 2, 1, 13, 2100, 115, 48'h1999_9999_9999, 4 * 4092 + 5);
    plan[5].coast_first = 6;
    plan[5].coast_last = 6;
    plan[5].profile.early_late = '{mode: SC_HALF_GATE, boc61_neg: 1'b0};
    plan[5].profile.prompt = '{mode: SC_BOC61, boc61_neg: 1'b0};
    set_taps(5, 2, 5, 8, 11);

    // Channel 6, priming on a coast
    plan_channel(6, 3, 0, 14, 2996, 1540, 48'h1999_9999_9999, 4 * 4092 - 2 + 4);
    plan[6].coast_first = 7;
    plan[6].coast_last = 7;
    plan[6].profile.early_late = '{mode: SC_BOC11, boc61_neg: 1'b0};
    plan[6].profile.prompt = '{mode: SC_CBOC, boc61_neg: 1'b1};
    plan[6].profile.cboc_v = 4'd15;
    plan[6].profile.cboc_w = 4'd15;
    set_taps(6, 2, 4, 6, 8);

    // Channel 7, started coasted
    plan_channel(7, 4, 1, 15, 2100, 115, 48'h3F00_0000_0000, 777);
    plan[7].coast_first = 4;
    plan[7].coast_last = 5;
    plan[7].stop_block = 22;
    plan[7].cfg.int_periods = 8'd3;
    plan[7].profile.early_late = '{mode: SC_BOC61, boc61_neg: 1'b0};
    plan[7].profile.prompt = '{mode: SC_TMUX, boc61_neg: 1'b1};
    plan[7].profile.tm_mask = 33'h1_0000_0001;
    plan[7].profile.tm_period = 6'd33;
    set_taps(7, 3, 6, 9, 12);

    latch_times.push_back(5 * 4092 + 1234);
    latch_times.push_back(6 * 4092 + 4000);
    latch_times.push_back(8 * 4092 + 100);
    latch_times.push_back(9 * 4092 + 1);
    latch_times.push_back(longint'(TRIPLE_BLOCK) * 4092 + longint'(TRIPLE_LATCH_POS));
    latch_times.push_back(12 * 4092);
    latch_times.push_back(20 * 4092 + 4091);

    // Place the breaks
    // Channel 6 has a boundary between the first two and channel 7 one between the latch and the
    // last, so each of the three is alone in some integration or snapshot.
    break_at.delete();
    break_at[DISC_SAMPLE] = 1;
    foreach (TRIPLE_POS[i]) break_at[longint'(TRIPLE_BLOCK)*4092+longint'(TRIPLE_POS[i])] = 1;
  endfunction

  // Overlay index plans
  function automatic void make_set_plans();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      plan[c].used = 0;
      plan[c].start_block = 1 << 20;
      plan[c].stop_block = 1 << 20;
      plan[c].coast_first = 1 << 20;
      plan[c].coast_last = -1;
      plan[c].fcw_step = 777_777;
      plan[c].extra_block = -1;
      plan[c].set_entry = -1;
      plan[c].set_ovl = '0;
      plan[c].set_every = 0;
      plan[c].cfg = '0;
      plan[c].profile = '0;
      plan[c].start_entry = '0;
    end

    // Channel 0, set on a block start
    // Priming repeats the set step.
    plan_channel(0, SET_FIRST, 0, 20, 2996, 1540, 48'h1999_9999_9999, 2 * 4092 + 4);
    plan[0].cfg.data_en = 1'b1;
    plan[0].cfg.ovl_pilot_len = 12'd25;
    plan[0].cfg.ovl_data_len = 12'd10;
    plan[0].cfg.ovl_data_base = 11'd100;
    plan[0].profile.early_late = '{mode: SC_BOC11, boc61_neg: 1'b0};
    plan[0].profile.data = '{mode: SC_BOC11, boc61_neg: 1'b0};
    set_taps(0, 2, 4, 6, 9);
    plan[0].set_entry = 1;
    plan[0].set_ovl   = 11'd24;

    // Channel 1, set dump on a block start
    // E5a-like overlays of 100 pilot and 20 data bits.
    plan_channel(1, SET_FIRST, 1, 21, 2100, 115, 48'h1999_9999_9999, 2 * 4092);
    plan[1].cfg.data_en = 1'b1;
    plan[1].cfg.ovl_pilot_len = 12'd100;
    plan[1].cfg.ovl_data_len = 12'd20;
    plan[1].cfg.ovl_data_base = 11'd130;
    set_taps(1, 2, 4, 6, 9);
    plan[1].set_entry = 1;
    plan[1].set_ovl   = 11'd87;

    // Channel 2, set while priming
    plan_channel(2, SET_FIRST, 0, 22, 4092, 1200, 48'h2000_0000_0000, 2 * 4092 - 2);
    plan[2].cfg.ovl_pilot_len = 12'd25;
    plan[2].profile.early_late = '{mode: SC_TMUX, boc61_neg: 1'b0};
    plan[2].profile.tm_mask = 33'h0_0000_0003;
    plan[2].profile.tm_period = 6'd4;
    set_taps(2, 1, 3, 7, 12);
    plan[2].set_entry = 1;
    plan[2].set_ovl   = 11'd3;

    // Channel 3, short wrapped overlay
    plan_channel(3, SET_FIRST, 1, 23, 2100, 115, 48'h1999_9999_9999, 4092 + 2000);
    plan[3].cfg.data_en = 1'b1;
    plan[3].cfg.ovl_pilot_len = 12'd20;
    plan[3].cfg.ovl_data_len = 12'd10;
    plan[3].cfg.ovl_data_base = 11'd2040;
    set_taps(3, 1, 2, 3, 5);
    plan[3].set_entry = 1;
    plan[3].set_ovl   = 11'd19;

    // Channel 4, set on the checkpoint
    // The new index is 0.
    plan_channel(4, SET_FIRST, 0, 24, 2996, 1540, 48'h1999_9999_9999, 2 * 4092);
    plan[4].cfg.data_en = 1'b1;
    plan[4].cfg.ovl_pilot_len = 12'd25;
    plan[4].cfg.ovl_data_len = 12'd25;
    plan[4].cfg.ovl_data_base = 11'd5;
    set_taps(4, 1, 1, 1, 1);
    plan[4].set_entry = 1;
    plan[4].set_ovl   = 11'd0;

    // Channel 5, coasted landing
    // The next entry's index is set instead.
    plan_channel(5, SET_FIRST, 1, 25, 2100, 115, 48'h1999_9999_9999, 2 * 4092 + 1500);
    plan[5].coast_first = SET_FIRST + 2;
    plan[5].coast_last = SET_FIRST + 2;
    plan[5].cfg.data_en = 1'b1;
    plan[5].cfg.ovl_pilot_len = 12'd20;
    plan[5].cfg.ovl_data_len = 12'd7;
    set_taps(5, 2, 5, 8, 11);
    plan[5].set_every = 1;

    // Channel 6, set in coasted priming
    plan_channel(6, SET_FIRST, 0, 26, 2996, 1540, 48'h1999_9999_9999, 2 * 4092 + 2);
    plan[6].coast_first = SET_FIRST + 2;
    plan[6].coast_last = SET_FIRST + 2;
    plan[6].cfg.data_en = 1'b1;
    plan[6].cfg.ovl_pilot_len = 12'd25;
    plan[6].cfg.ovl_data_len = 12'd5;
    plan[6].cfg.ovl_data_base = 11'd60;
    set_taps(6, 2, 4, 6, 8);
    plan[6].set_entry = 1;
    plan[6].set_ovl   = 11'd11;

    // Channel 7, sets with a coast
    plan_channel(7, SET_FIRST, 1, 27, 2100, 120, 48'h4000_0000_0000, 1000);
    plan[7].coast_first = SET_FIRST + 7;
    plan[7].coast_last = SET_FIRST + 7;
    plan[7].cfg.data_en = 1'b1;
    plan[7].cfg.ovl_pilot_len = 12'd20;
    plan[7].cfg.ovl_data_len = 12'd10;
    plan[7].cfg.ovl_data_base = 11'd7;
    plan[7].profile.prompt = '{mode: SC_BOC11, boc61_neg: 1'b0};
    set_taps(7, 3, 6, 9, 12);
    plan[7].set_every = 2;

    latch_times.push_back(longint'(SET_FIRST + 2) * 4092 + 7);
    latch_times.push_back(longint'(SET_FIRST + 5) * 4092 + 100);
  endfunction

  // Compare the design against the reference
  int passed;
  int failed;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_slice: FAIL %s", what);
    end
  endtask

  channel_model models[NUM_CHANNELS];
  channel_model restarted;

  function automatic int sets_total();
    int total;
    total = 0;
    foreach (models[c]) total += models[c].sets_applied;
    return total;
  endfunction

  // Compare one record kind
  class record_check #(
      type T = dump_t
  );
    static task automatic compare(string label, int c, string kind, T got[$], T want[$]);
      check(got.size() == want.size(), $sformatf(
            "%s channel %0d: %0d %ss, expected %0d", label, c, got.size(), kind, want.size()));
      for (int i = 0; i < got.size() && i < want.size(); i++) begin
        check(got[i] == want[i], $sformatf(
              "%s channel %0d %s %0d:\n  got  %p\n  want %p", label, c, kind, i, got[i], want[i]));
      end
    endtask
  endclass

  // Compare every channel
  task automatic compare_channels(string label);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      record_check#(dump_t)::compare(label, c, "dump", got_dumps[c], models[c].dumps);
      record_check#(snapshot_t)::compare(label, c, "snapshot", got_snaps[c], models[c].snaps);
    end
  endtask

  // Check the placed indices
  task automatic check_first_set(int c, longint boundary, int index, int data_index, bit overrun);
    check(
        models[c].dumps.size() > 1 && models[c].dumps[0].boundary_time == 64'(boundary) &&
          models[c].dumps[0].ovl_index == 11'(index) &&
          models[c].dump_data_ovl[0] == 11'(data_index) &&
          models[c].dumps[0].seq == plan[c].start_entry.seq + 8'd1 &&
          models[c].dumps[0].flags.overrun == overrun,
        $sformatf(
        "set channel %0d sets indices %0d and %0d at the boundary of sample %0d",
        c,
        index,
        data_index,
        boundary
        ));
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    grant_wait = 0;
    picked = 1'b0;
    rdata_delay = 0;
    round_bus.restore = 1'b0;
    round_bus.run = 1'b0;
    round_bus.active = '0;
    round_bus.start = '0;
    round_bus.stop = '0;
    round_bus.coast = '0;
    round_bus.round = '0;
    round_bus.block = '0;
    round_bus.cfg = '0;
    round_bus.profile = '0;
    round_bus.shadow = '0;
    replay_bus.valid = 1'b0;
    replay_bus.last = 1'b0;
    replay_bus.pos = '0;
    replay_bus.sample = '0;
    replay_bus.discontinuity = 1'b0;
    latch_bus.armed = 1'b0;
    latch_bus.time_index = '0;

    make_plans();

    $display("tb_slice: running the reference model over %0d blocks", NUM_BLOCKS);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      models[c] = new(c, plan[c]);
      models[c].run_plan(0, NUM_BLOCKS);
      $display("tb_slice: channel %0d expects %0d dumps and %0d snapshots", c,
               models[c].dumps.size(), models[c].snaps.size());
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    for (int k = 0; k < NUM_BLOCKS; k++) begin
      $display("tb_slice: block %0d at cycle %0d", k, cycle);
      for (int c = 0; c < NUM_CHANNELS; c++) run_round(k, c);
    end
    repeat (50) @(negedge clk);

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      check(got_dumps[c].size() == models[c].dumps.size(), $sformatf(
            "channel %0d: %0d dumps, expected %0d", c, got_dumps[c].size(), models[c].dumps.size()
            ));
      for (int i = 0; i < got_dumps[c].size() && i < models[c].dumps.size(); i++) begin
        check(
            got_dumps[c][i] == models[c].dumps[i], $sformatf(
            "channel %0d dump %0d:\n  got  %p\n  want %p", c, i, got_dumps[c][i], models[c].dumps[i]
            ));
      end
      check(
          got_snaps[c].size() == models[c].snaps.size(), $sformatf(
          "channel %0d: %0d snapshots, expected %0d", c, got_snaps[c].size(), models[c].snaps.size()
          ));
      for (int i = 0; i < got_snaps[c].size() && i < models[c].snaps.size(); i++) begin
        check(got_snaps[c][i] == models[c].snaps[i], $sformatf(
              "channel %0d snapshot %0d:\n  got  %p\n  want %p",
              c,
              i,
              got_snaps[c][i],
              models[c].snaps[i]
              ));
      end
    end

    // Reference scenario coverage
    check(models[0].dumps.size() >= 3 && models[0].dumps[0].flags.start,
          "channel 0 starts with a start-flagged dump and keeps dumping");
    check(models[0].dumps.size() > 0 && models[0].dumps[0].boundary_time == 64'(4 * 4092 + 1),
          "channel 0 first boundary sits one sample into a round");
    check(
        models[1].dumps.size() > 1 && models[1].dumps[0].flags.overrun &&
          models[1].dumps[0].boundary_time == 64'(7 * 4092),
        "channel 1 boundary falls inside the coasted blocks");
    check(models[3].dumps.size() > 2 && models[3].dumps[0].boundary_time == 64'(5 * 4092),
          "channel 3 first boundary is the first sample of a round");
    check(
        models[3].dumps.size() > 2 && models[3].dumps[0].ovl_index == 11'd18 &&
          models[3].dump_data_ovl[0] == 11'd8 && models[3].dumps[2].ovl_index == 11'd0 &&
          models[3].dump_data_ovl[2] == 11'd0,
        "channel 3 starts its data index at 17 mod 10 and wraps it at 10");
    check(
        models[4].dumps.size() > 1 && models[4].dumps[0].ovl_index == 11'd0 &&
          models[4].dump_data_ovl[0] == 11'd5,
        "channel 4 starts its data index at 30 mod 13 without a pilot overlay");
    check(models[4].dumps.size() > 1 && models[4].dumps[0].boundary_time == 64'(5 * 4092 - 1),
          "channel 4 first boundary is the last sample of a round");
    check(
        models[5].dumps.size() > 1 && models[5].dumps[0].flags.overrun &&
          models[5].dumps[0].boundary_time == 64'(6 * 4092) &&
          models[5].dumps[0].seq != plan[5].start_entry.seq,
        "channel 5 applies an entry on the first step of a coasted block");
    check(
        models[6].dumps.size() > 1 && models[6].dumps[0].flags.overrun &&
          models[6].dumps[0].boundary_time == 64'(7 * 4092),
        "channel 6 dumps a boundary from the priming span as overrun");
    check(
        models[7].dumps.size() > 1 && models[7].dumps[0].flags.start &&
          models[7].dumps[0].flags.overrun,
        "channel 7 starts in a coasted round");

    // Check each break is alone
    begin
      bit alone[3];
      int latch_index;
      alone = '{0, 0, 0};
      latch_index = 0;
      foreach (latch_times[i]) begin
        if (latch_times[i] < longint'(TRIPLE_BLOCK) * 4092) latch_index++;
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        longint open_from;
        open_from = -1;
        for (int i = 0; i < models[c].dumps.size(); i++) begin
          longint boundary;
          int mask;
          boundary = longint'(models[c].dumps[i].boundary_time);
          if (open_from >= 0) begin
            mask = triple_breaks(open_from, boundary - 1);
            for (int b = 0; b < 3; b++) begin
              if (mask == (1 << b) && models[c].dumps[i].flags.discontinuity) alone[b] = 1;
            end
          end
          if (boundary <= longint'(TRIPLE_BLOCK) * 4092 + longint'(TRIPLE_LATCH_POS) &&
              models[c].snaps.size() > latch_index) begin
            mask =
                triple_breaks(boundary, longint'(TRIPLE_BLOCK) * 4092 + longint'(TRIPLE_LATCH_POS));
            if (mask == 2 && models[c].snaps[latch_index].discontinuity) alone[1] = 1;
          end
          open_from = boundary;
        end
      end
      $display("tb_slice: triple block %0d: break alone in an integration or snapshot %0d %0d %0d",
               TRIPLE_BLOCK, alone[0], alone[1], alone[2]);
      check(alone[0], "first break of the triple block alone in a flagged integration");
      check(alone[1], "middle break of the triple block alone in a flagged snapshot");
      check(alone[2], "last break of the triple block alone in a flagged integration");
    end

    $display(
        "tb_slice: longest wait from restore to ready %0d cycles, from run to saved in a coast %0d, from the last sample to saved %0d",
        max_ready_wait, max_coast_wait, max_save_wait);
    check(max_save_wait > 0 && max_save_wait <= 64, "saved within 64 cycles of the last sample");
    check(max_coast_wait > 0 && max_coast_wait <= 32, "saved within 32 cycles of run in a coast");

    // Reset in mid-round
    $display("tb_slice: reset in the middle of a round at block %0d", NUM_BLOCKS);
    run_round(NUM_BLOCKS, 3, 2000);
    got_dumps[3].delete();
    got_snaps[3].delete();
    check(!dump_bus.valid[0] && !latch_bus.valid[0] && !round_bus.ready[0] && !round_bus.saved[0],
          "outputs are quiet in reset");
    plan[3].start_block = NUM_BLOCKS + 1;
    plan[3].start_entry.gen = 4'd9;
    plan[3].start_entry.seq = 8'd77;
    plan[3].start_entry.start_block = 32'(NUM_BLOCKS + 1);

    // Keep the older entry
    // A newer entry arrives for the round that holds the first boundary, so the carrier must keep
    // the entry of the round before.
    begin
      bit [61:0] start_phase;
      start_phase = (62'(2100) << 48) - 62'(2 * 4092 + 2) * 62'(plan[3].start_entry.code_rate_int);
      plan[3].start_entry.code_chip = start_phase[61:48];
      plan[3].start_entry.code_frac = start_phase[47:0];
    end
    plan[3].extra_block = NUM_BLOCKS + 3;
    latch_times.push_back(longint'(NUM_BLOCKS + 4) * 4092 + 500);
    restarted = new(3, plan[3]);
    restarted.run_plan(NUM_BLOCKS + 1, NUM_BLOCKS + 9);
    for (int k = NUM_BLOCKS + 1; k < NUM_BLOCKS + 9; k++) begin
      $display("tb_slice: block %0d at cycle %0d", k, cycle);
      run_round(k, 3, -1, k == NUM_BLOCKS + 1);
    end
    repeat (50) @(negedge clk);
    check(got_dumps[3].size() == restarted.dumps.size() && restarted.dumps.size() > 2, $sformatf(
          "restarted channel: %0d dumps, expected %0d", got_dumps[3].size(), restarted.dumps.size()
          ));
    for (int i = 0; i < got_dumps[3].size() && i < restarted.dumps.size(); i++) begin
      check(got_dumps[3][i] == restarted.dumps[i], $sformatf(
            "restarted channel dump %0d:\n  got  %p\n  want %p",
            i,
            got_dumps[3][i],
            restarted.dumps[i]
            ));
    end
    check(
        restarted.dumps.size() > 1 &&
          restarted.dumps[0].boundary_time == 64'((NUM_BLOCKS + 3) * 4092 + 2) &&
          restarted.dumps[0].seq == plan[3].start_entry.seq + 8'd1,
        "restarted channel applies an entry on the first step of a block");
    check(
        got_snaps[3].size() == 1 && restarted.snaps.size() == 1 &&
          got_snaps[3][0] == restarted.snaps[0],
        "restarted channel snapshot");

    // Random plans on every round
    $display("tb_slice: random plans from seed %08h over blocks %0d to %0d", PLAN_SEED,
             RANDOM_FIRST, RANDOM_FIRST + RANDOM_BLOCKS - 1);
    make_random_plans();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      got_dumps[c].delete();
      got_snaps[c].delete();
      models[c] = new(c, plan[c]);
      models[c].run_plan(RANDOM_FIRST, RANDOM_FIRST + RANDOM_BLOCKS);
      $display("tb_slice: random channel %0d expects %0d dumps and %0d snapshots", c,
               models[c].dumps.size(), models[c].snaps.size());
    end
    $display("tb_slice: random plans set the overlay index %0d times", sets_total());
    check(sets_total() > 0, "random plans set the overlay index");
    for (int k = RANDOM_FIRST; k < RANDOM_FIRST + RANDOM_BLOCKS; k++) begin
      $display("tb_slice: block %0d at cycle %0d", k, cycle);
      for (int c = 0; c < NUM_CHANNELS; c++) run_round(k, c);
    end
    repeat (50) @(negedge clk);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      check(got_dumps[c].size() == models[c].dumps.size(), $sformatf(
            "random channel %0d: %0d dumps, expected %0d",
            c,
            got_dumps[c].size(),
            models[c].dumps.size()
            ));
      for (int i = 0; i < got_dumps[c].size() && i < models[c].dumps.size(); i++) begin
        check(got_dumps[c][i] == models[c].dumps[i], $sformatf(
              "random channel %0d dump %0d:\n  got  %p\n  want %p",
              c,
              i,
              got_dumps[c][i],
              models[c].dumps[i]
              ));
      end
      check(got_snaps[c].size() == models[c].snaps.size(), $sformatf(
            "random channel %0d: %0d snapshots, expected %0d",
            c,
            got_snaps[c].size(),
            models[c].snaps.size()
            ));
      for (int i = 0; i < got_snaps[c].size() && i < models[c].snaps.size(); i++) begin
        check(got_snaps[c][i] == models[c].snaps[i], $sformatf(
              "random channel %0d snapshot %0d:\n  got  %p\n  want %p",
              c,
              i,
              got_snaps[c][i],
              models[c].snaps[i]
              ));
      end
    end

    // Overlay index sets
    $display("tb_slice: overlay index sets over blocks %0d to %0d", SET_FIRST,
             SET_FIRST + SET_BLOCKS - 1);
    make_set_plans();
    max_ready_wait = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      got_dumps[c].delete();
      got_snaps[c].delete();
      models[c] = new(c, plan[c]);
      models[c].run_plan(SET_FIRST, SET_FIRST + SET_BLOCKS);
      $display("tb_slice: set channel %0d expects %0d dumps, %0d snapshots and %0d index sets", c,
               models[c].dumps.size(), models[c].snaps.size(), models[c].sets_applied);
    end
    for (int k = SET_FIRST; k < SET_FIRST + SET_BLOCKS; k++) begin
      $display("tb_slice: block %0d at cycle %0d", k, cycle);
      for (int c = 0; c < NUM_CHANNELS; c++) run_round(k, c);
    end
    repeat (50) @(negedge clk);
    compare_channels("set");

    // Check the set positions
    check_first_set(0, (SET_FIRST + 2) * 4092 + 4, 24, 4, 0);
    check_first_set(1, (SET_FIRST + 2) * 4092, 87, 7, 0);
    check_first_set(2, (SET_FIRST + 2) * 4092 - 2, 3, 0, 0);
    check_first_set(3, (SET_FIRST + 1) * 4092 + 2000, 19, 9, 0);
    check_first_set(4, (SET_FIRST + 2) * 4092, 0, 0, 0);
    check_first_set(6, (SET_FIRST + 2) * 4092, 11, 1, 1);
    check(
        models[5].dumps.size() > 1 && models[5].dumps[0].flags.overrun &&
          models[5].dumps[0].seq == plan[5].start_entry.seq && models[5].dumps[0].ovl_index == 11'd1
          && models[5].dumps[1].seq == plan[5].start_entry.seq + 8'd2 &&
          models[5].dumps[1].ovl_index == entry_for(
        5, 2, plan[5].start_entry).ovl_index && models[5].sets_applied > 0,
        "set channel 5 skips the coasted boundary and sets the next entry's index");
    check(models[7].sets_applied >= 2 && models[7].dumps.size() >= 5,
          "set channel 7 sets the index several times");
    $display(
        "tb_slice: %0d index sets over all set channels, longest wait from restore to ready %0d cycles",
        sets_total(), max_ready_wait);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_slice failed");
    $finish;
  end

endmodule
