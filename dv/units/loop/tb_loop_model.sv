// Loop and lock engines against the model

module tb_loop_model;
  import bbp_pkg::*;

  `include "bbp_model_dpi.svh"

  localparam int NUM_SLICES = 16;
  localparam int NUM_CH = NUM_SLICES * CH_PER_SLICE;
  localparam int SEED = 7151;
  localparam int EVENTS = 1500;
  localparam int CHANNELS = 24;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int BASE_BLOCK = 100;
  localparam int OP_START = 1;
  localparam int OP_STOP = 2;
  localparam int OP_RETUNE = 3;
  localparam int OP_SECONDARY = 4;
  localparam int OP_PROFILE = 5;

  logic   clk;
  logic   rst_n;
  int     passed;
  int     failed;
  longint cycle;
  chandle model;

  bbp_regbus_if rb_loop ();
  bbp_regbus_if rb_lock ();
  bbp_dump_if #(.NUM_SLICES(NUM_SLICES)) dump ();
  bbp_shadow_if shadow ();
  bbp_round_if #(.NUM_SLICES(NUM_SLICES)) round ();
  bbp_lock_if lock ();
  bbp_lockq_if query ();
  bbp_record_if #(.NUM_PROD(3)) records ();

  logic irq_cmd_done;
  logic irq_loop_late;

  bbp_loop #(
      .NUM_SLICES(NUM_SLICES),
      .PROD_INDEX(0),
      .NUM_PROD  (3)
  ) u_loop (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs         (rb_loop),
      .dump         (dump),
      .shadow       (shadow),
      .round        (round),
      .lock         (lock),
      .records      (records),
      .irq_cmd_done (irq_cmd_done),
      .irq_loop_late(irq_loop_late)
  );

  bbp_lock #(
      .NUM_SLICES(NUM_SLICES)
  ) u_lock (
      .clk  (clk),
      .rst_n(rst_n),
      .regs (rb_lock),
      .lock (lock),
      .query(query)
  );

  shadow_t         exp_shadow   [    NUM_CH] [$];
  dump_t           slice_q      [NUM_SLICES] [$];
  shadow_t         last_entry   [    NUM_CH];
  bit              last_valid   [    NUM_CH];
  int              gen          [    NUM_CH];
  bit              running      [    NUM_CH];
  bit              pending      [    NUM_CH];
  int              pending_op   [    NUM_CH];
  int              band_of      [    NUM_CH];
  int              div_of       [    NUM_CH];
  int              records_open;
  logic    [127:0] record_beats [         $];
  longint          time_now;
  longint          boundary     [    NUM_CH];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Report a check
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Queue a new entry
  function automatic void take_model_entry(input int ch);
    shadow_t entry;
    if (bbp_model_shadow_get(model, ch, "valid") == 0) return;
    entry = '0;
    entry.kind = shadow_kind_e'(bbp_model_shadow_get(model, ch, "kind"));
    entry.seq = SEQ_W'(bbp_model_shadow_get(model, ch, "seq"));
    entry.gen = GEN_W'(bbp_model_shadow_get(model, ch, "gen"));
    entry.start_block = BLOCK_NUM_W'(bbp_model_shadow_get(model, ch, "start_block"));
    entry.code_chip = CHIP_W'(bbp_model_shadow_get(model, ch, "code_chip"));
    entry.code_frac = CODE_FRAC_W'(bbp_model_shadow_get(model, ch, "code_frac"));
    entry.ovl_index = OVL_W'(bbp_model_shadow_get(model, ch, "ovl_index"));
    entry.carr_fcw = FCW_W'(bbp_model_shadow_get(model, ch, "carr_fcw"));
    entry.code_rate_int = CODE_FRAC_W'(bbp_model_shadow_get(model, ch, "code_rate_int"));
    entry.code_rate_rem = CODE_DIV_W'(bbp_model_shadow_get(model, ch, "code_rate_rem"));
    entry.code_block_int = CODE_BLOCK_W'(bbp_model_shadow_get(model, ch, "code_block_int"));
    entry.code_block_rem = CODE_DIV_W'(bbp_model_shadow_get(model, ch, "code_block_rem"));
    if (!last_valid[ch] || (entry != last_entry[ch])) begin
      exp_shadow[ch].push_back(entry);
      last_entry[ch] = entry;
      last_valid[ch] = 1'b1;
      gen[ch] = int'(entry.gen);
    end
  endfunction

  // Register bus
  task automatic bus_access(input bit to_lock, input bit write, input int unsigned address,
                            input logic [31:0] data, output logic [31:0] result, output bit error);
    int waited = 0;
    @(negedge clk);
    if (to_lock) begin
      rb_lock.req = 1'b1;
      rb_lock.we = write;
      rb_lock.addr = REG_ADDR_W'(address);
      rb_lock.wdata = data;
      rb_lock.wstrb = 4'hF;
    end else begin
      rb_loop.req = 1'b1;
      rb_loop.we = write;
      rb_loop.addr = REG_ADDR_W'(address);
      rb_loop.wdata = data;
      rb_loop.wstrb = 4'hF;
    end
    @(negedge clk);
    rb_loop.req = 1'b0;
    rb_lock.req = 1'b0;
    while (!(to_lock ? rb_lock.ack : rb_loop.ack) && (waited < REGBUS_TIMEOUT)) begin
      @(negedge clk);
      waited++;
    end
    check(to_lock ? rb_lock.ack : rb_loop.ack, $sformatf("ack for 0x%05x", address));
    result = to_lock ? rb_lock.rdata : rb_loop.rdata;
    error  = to_lock ? rb_lock.err : rb_loop.err;
  endtask

  task automatic loop_write(input int unsigned address, input logic [31:0] data,
                            input bit expect_err = 1'b0);
    logic [31:0] result;
    bit error;
    bus_access(1'b0, 1'b1, address, data, result, error);
    check(error == expect_err, $sformatf("loop write 0x%05x error %0d", address, error));
  endtask

  function automatic int unsigned page(input int ch, input int offset);
    return int'(REG_CHAN_BASE) + 512 * ch + offset;
  endfunction

  // Write a loop profile to both
  task automatic set_profile(input int p, input loop_profile_t prof);
    int unsigned base = int'(REG_LOOP_BASE) + 'h100 + 32 * p;
    loop_write(base + 0, {31'd0, prof.arctan});
    loop_write(base + 4, {11'd0, prof.pll_p.shift, prof.pll_p.coef});
    loop_write(base + 8, {11'd0, prof.pll_i.shift, prof.pll_i.coef});
    loop_write(base + 12, {11'd0, prof.fll.shift, prof.fll.coef});
    loop_write(base + 16, {11'd0, prof.dll.shift, prof.dll.coef});
    loop_write(base + 20, {prof.cn0_offset, 12'd0, prof.avg_shift});
    loop_write(base + 24, {prof.pli_threshold, prof.cn0_threshold});
    loop_write(base + 28, {16'd0, prof.slip_threshold});
    void'(bbp_model_loop_profile_set(model, p, "mode", longint'(prof.arctan)));
    void'(bbp_model_loop_profile_set(model, p, "c_pll_p", longint'(prof.pll_p.coef)));
    void'(bbp_model_loop_profile_set(model, p, "s_pll_p", longint'(prof.pll_p.shift)));
    void'(bbp_model_loop_profile_set(model, p, "c_pll_i", longint'(prof.pll_i.coef)));
    void'(bbp_model_loop_profile_set(model, p, "s_pll_i", longint'(prof.pll_i.shift)));
    void'(bbp_model_loop_profile_set(model, p, "c_fll", longint'(prof.fll.coef)));
    void'(bbp_model_loop_profile_set(model, p, "s_fll", longint'(prof.fll.shift)));
    void'(bbp_model_loop_profile_set(model, p, "c_dll", longint'(prof.dll.coef)));
    void'(bbp_model_loop_profile_set(model, p, "s_dll", longint'(prof.dll.shift)));
    void'(bbp_model_loop_profile_set(model, p, "cn0_shift", longint'(prof.avg_shift)));
    void'(bbp_model_loop_profile_set(model, p, "cn0_offset", longint'(prof.cn0_offset)));
    void'(bbp_model_loop_profile_set(model, p, "cn0_threshold", longint'(prof.cn0_threshold)));
    void'(bbp_model_loop_profile_set(model, p, "pli_threshold", longint'(prof.pli_threshold)));
    void'(bbp_model_loop_profile_set(model, p, "slip_threshold", longint'(prof.slip_threshold)));
  endtask

  task automatic set_fcw_if(input int band, input logic [47:0] value);
    loop_write(int'(REG_LOOP_BASE) + 8 * band, value[31:0]);
    loop_write(int'(REG_LOOP_BASE) + 8 * band + 4, {16'd0, value[47:32]});
    void'(bbp_model_fe_set(model, band, "fcw_if", longint'($signed(value))));
  endtask

  // Start a channel in both
  task automatic start_channel(input int ch, input int band, input int div, input int prof,
                               input bit rec_en, input logic [47:0] fcw);
    int chip = $urandom_range(0, 4091);
    logic [47:0] frac = {$urandom(), 16'($urandom())};
    int ovl = $urandom_range(0, 2047);
    int start_block = int'(time_now / 4092) + 3 + $urandom_range(0, 50);
    int result;
    loop_write(page(ch, 'h148), {31'd0, rec_en});
    loop_write(page(ch, 'h100), start_block);
    loop_write(page(ch, 'h104), {5'd0, 11'(ovl), 2'd0, 14'(chip)});
    loop_write(page(ch, 'h108), frac[31:0]);
    loop_write(page(ch, 'h10C), {16'd0, frac[47:32]});
    loop_write(page(ch, 'h110), fcw[31:0]);
    loop_write(page(ch, 'h114), {16'd0, fcw[47:32]});
    loop_write(page(ch, 'h118), {5'd0, 3'(prof), 6'd0, 2'(band), 4'd0, 12'(div)});
    void'(bbp_model_channel_set(model, ch, "band", band));
    void'(bbp_model_channel_set(model, ch, "code_div", div));
    void'(bbp_model_channel_set(model, ch, "loop_profile", prof));
    void'(bbp_model_channel_set(model, ch, "corr_rec_en", longint'(rec_en)));
    result = bbp_model_channel_start(model, ch, time_now, start_block, chip, longint'(frac), ovl,
                                     longint'($signed(fcw)));
    check(result == 0, $sformatf("model accepts the start of channel %0d (%0d)", ch, result));
    loop_write(page(ch, 'h140), OP_START);
    take_model_entry(ch);
    running[ch]  = 1'b1;
    band_of[ch]  = band;
    div_of[ch]   = div;
    boundary[ch] = longint'(start_block) * 4092 + 40920 + longint'($urandom_range(0, 4091));
  endtask

  // Issue a command in both
  task automatic command(input int ch, input int op, input logic [47:0] fcw, input int prof);
    int result;
    string kind;
    case (op)
      OP_STOP: kind = "stop";
      OP_RETUNE: kind = "retune";
      OP_SECONDARY: kind = "secondary";
      default: kind = "profile";
    endcase
    if (!pending[ch] && (op == OP_RETUNE)) begin
      loop_write(page(ch, 'h110), fcw[31:0]);
      loop_write(page(ch, 'h114), {16'd0, fcw[47:32]});
    end
    if (!pending[ch] && (op == OP_PROFILE)) begin
      loop_write(page(ch, 'h118), {5'd0, 3'(prof), 6'd0, 2'(band_of[ch]), 4'd0, 12'(div_of[ch])});
    end
    result = bbp_model_command(model, ch, time_now, kind,
                               (op == OP_RETUNE) ? longint'($signed(fcw)) : longint'(prof), 0);
    check((result == -4) == pending[ch], $sformatf("model pending state of channel %0d", ch));
    loop_write(page(ch, 'h140), op, result == -4);
    if (result == 0) begin
      pending[ch] = 1'b1;
      pending_op[ch] = op;
    end
    take_model_entry(ch);
    if ((op == OP_STOP) && (result == 1)) running[ch] = 1'b0;
  endtask

  // Build random correlator sums
  function automatic dump_t make_dump(input int ch, input int gen_value);
    dump_t d;
    real angle, amplitude, code_error;
    d = '0;
    d.channel = CHAN_W'(ch);
    d.gen = GEN_W'(gen_value);
    d.seq = 8'($urandom());
    d.boundary_time = time_now;
    d.epoch = EPOCH_W'(time_now / 4092);
    d.ovl_index = OVL_W'($urandom());
    amplitude = real'($urandom_range(100, 80000));
    angle = 2.0 * 3.14159265358979 * real'($urandom_range(0, 9999)) / 10000.0;
    code_error = (real'($urandom_range(0, 1000)) - 500.0) / 1000.0;
    for (int k = 0; k < NUM_CORR; k++) begin
      d.sums[k].i = ACC_W'(int'($urandom_range(0, 2000)) - 1000);
      d.sums[k].q = ACC_W'(int'($urandom_range(0, 2000)) - 1000);
    end
    d.sums[CORR_P].i = d.sums[CORR_P].i + ACC_W'(int'(amplitude * $cos(angle)));
    d.sums[CORR_P].q = d.sums[CORR_P].q + ACC_W'(int'(amplitude * $sin(angle)));
    d.sums[CORR_E].i = d.sums[CORR_E].i +
        ACC_W'(int'(amplitude * (0.5 + code_error) * $cos(angle)));
    d.sums[CORR_E].q = d.sums[CORR_E].q +
        ACC_W'(int'(amplitude * (0.5 + code_error) * $sin(angle)));
    d.sums[CORR_L].i = d.sums[CORR_L].i +
        ACC_W'(int'(amplitude * (0.5 - code_error) * $cos(angle)));
    d.sums[CORR_L].q = d.sums[CORR_L].q +
        ACC_W'(int'(amplitude * (0.5 - code_error) * $sin(angle)));
    if ($urandom_range(0, 30) == 0) begin
      d.sums[CORR_E] = '0;
    end
    if ($urandom_range(0, 40) == 0) begin
      d.sums[CORR_P].i = 32'sh8000_0000;
      d.sums[CORR_P].q = 32'sh7FFF_FFFF;
    end
    return d;
  endfunction

  // Feed a dump to both
  task automatic send_dump(input dump_t d);
    int ch = int'(d.channel);
    int result;
    result = bbp_model_loop_dump(
        model,
        d.sums,
        ch,
        int'(d.gen),
        int'(d.seq),
        d.boundary_time,
        longint'(d.epoch),
        int'(d.ovl_index),
        int'({
          d.flags.late_code, d.flags.discontinuity, d.flags.overrun, d.flags.start
        })
    );
    check(result == 0, $sformatf("model takes the dump of channel %0d (%0d)", ch, result));
    if ((d.gen == GEN_W'(gen[ch])) && running[ch] && !d.flags.overrun && !d.flags.discontinuity &&
        !d.flags.late_code) begin
      if (pending[ch] && (pending_op[ch] == OP_STOP)) running[ch] = 1'b0;
      pending[ch] = 1'b0;
    end
    boundary[ch] = d.boundary_time;
    take_model_entry(ch);
    slice_q[ch/CH_PER_SLICE].push_back(d);
  endtask

  // Compare a lock query
  task automatic check_query(input int ch, input longint time_index);
    lock_state_t expected;
    lock_state_t got;
    bit acked;
    int waited = 0;
    expected = '0;
    if (bbp_model_lock_query(model, ch, time_index) == 1) begin
      expected.cn0 = CN0_W'(bbp_model_lock_field(model, "cn0"));
      expected.pli = PLI_W'(bbp_model_lock_field(model, "pli"));
      expected.phase_lock = bbp_model_lock_field(model, "phase_lock") != 0;
      expected.code_lock = bbp_model_lock_field(model, "code_lock") != 0;
      expected.bit_sync = bbp_model_lock_field(model, "bit_sync") != 0;
      expected.slip = bbp_model_lock_field(model, "slip") != 0;
      expected.boundary_time = bbp_model_lock_field(model, "boundary_time");
    end
    @(negedge clk);
    query.req = 1'b1;
    query.channel = CHAN_W'(ch);
    query.time_index = time_index;
    @(negedge clk);
    while (!query.ack && (waited < 8)) begin
      @(negedge clk);
      waited++;
    end
    got   = query.state;
    acked = query.ack;
    @(negedge clk);
    query.req = 1'b0;
    check(acked && (got == expected), $sformatf(
          "query ch %0d at %0d: got cn0 %0d pli %0d lock %b%b slip %b time %0d, model cn0 %0d pli %0d lock %b%b slip %b time %0d",
          ch,
          time_index,
          got.cn0,
          got.pli,
          got.phase_lock,
          got.code_lock,
          got.slip,
          got.boundary_time,
          expected.cn0,
          expected.pli,
          expected.phase_lock,
          expected.code_lock,
          expected.slip,
          expected.boundary_time
          ));
  endtask

  // Wait for every expected output
  task automatic drain(input string what);
    int waited = 0;
    bit busy = 1'b1;
    while (busy && (waited < 100000)) begin
      @(negedge clk);
      waited++;
      busy = (records_open != 0);
      for (int s = 0; s < NUM_SLICES; s++) if (slice_q[s].size() != 0) busy = 1'b1;
      for (int c = 0; c < NUM_CH; c++) if (exp_shadow[c].size() != 0) busy = 1'b1;
    end
    repeat (400) @(negedge clk);
    check(!busy, $sformatf("%s: outputs drained", what));
    for (int c = 0; c < NUM_CH; c++) begin
      if (exp_shadow[c].size() != 0) begin
        $display("  channel %0d still expects %0d shadow entries", c, exp_shadow[c].size());
        exp_shadow[c].delete();
      end
      if (bbp_model_pending(model, 1, c) != 0) begin
        check(1'b0, $sformatf(
              "channel %0d: model expects %0d more records", c, bbp_model_pending(model, 1, c)));
      end
    end
  endtask

  // Drive slice dump ports
  always @(posedge clk) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (dump.valid[s] && dump.ready[s]) begin
        void'(slice_q[s].pop_front());
      end
    end
  end

  always @(negedge clk) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      dump.valid[s] <= rst_n && (slice_q[s].size() != 0);
      if (slice_q[s].size() != 0) begin
        dump.dump[s] <= slice_q[s][0];
      end
    end
    shadow.ready <= ($urandom_range(0, 4) != 0);
    records.ready[0] <= records.valid[0] && ($urandom_range(0, 1) == 0 || records_open != 0);
    records.ready[1] <= 1'b0;
    records.ready[2] <= 1'b0;
    records.valid[1] <= 1'b0;
    records.valid[2] <= 1'b0;
    records.data[1] <= '0;
    records.data[2] <= '0;
    records.last[1] <= 1'b0;
    records.last[2] <= 1'b0;
  end

  // Check shadow entries against the model
  always @(posedge clk) begin : shadow_check
    int ch;
    shadow_t expected;
    if (rst_n && shadow.valid && shadow.ready) begin
      ch = int'(shadow.channel);
      if (exp_shadow[ch].size() == 0) begin
        check(1'b0, $sformatf("unexpected shadow entry on channel %0d", ch));
      end else begin
        expected = exp_shadow[ch].pop_front();
        check(shadow.entry == expected, $sformatf(
              "shadow ch %0d: got kind %0d seq %0d gen %0d fcw %h rate %h/%0d block %h/%0d, model kind %0d seq %0d gen %0d fcw %h rate %h/%0d block %h/%0d",
              ch,
              shadow.entry.kind,
              shadow.entry.seq,
              shadow.entry.gen,
              shadow.entry.carr_fcw,
              shadow.entry.code_rate_int,
              shadow.entry.code_rate_rem,
              shadow.entry.code_block_int,
              shadow.entry.code_block_rem,
              expected.kind,
              expected.seq,
              expected.gen,
              expected.carr_fcw,
              expected.code_rate_int,
              expected.code_rate_rem,
              expected.code_block_int,
              expected.code_block_rem
              ));
      end
    end
  end

  // Check records against the model
  always @(posedge clk) begin : record_check
    int result;
    if (rst_n && records.valid[0] && records.ready[0]) begin
      void'(bbp_model_record_beat(model, records.data[0]));
      records_open <= records.last[0] ? 0 : 1;
      if (records.last[0]) begin
        result = bbp_model_record_check(model);
        check(result == 1, $sformatf("record check %0d: %s", result, bbp_model_diff(model)));
      end
    end
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL: watchdog fired after %0d cycles", WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  loop_profile_t profile_a;
  real cn0_targets[3] = '{35.0, 45.0, 55.0};
  real cn0_measured;
  real cn0_sum = 0.0;
  real cn0_square = 0.0;
  int cn0_count = 0;
  loop_profile_t profile_b;

  initial begin
    int ch;
    int action;
    dump_t d;

    passed = 0;
    failed = 0;
    cycle = 0;
    records_open = 0;
    void'($urandom(SEED));
    $display("tb_loop_model: seed %0d", SEED);
    model = bbp_model_create(SEED, 3);
    void'(bbp_model_loop_only(model, 1));
    rst_n = 1'b0;
    rb_loop.req = 1'b0;
    rb_lock.req = 1'b0;
    query.req = 1'b0;
    round.restore = 1'b0;
    round.round = '0;
    round.block = BLOCK_NUM_W'(BASE_BLOCK);
    round.run = 1'b0;
    round.active = '0;
    round.start = '0;
    round.stop = '0;
    round.coast = '0;
    round.cfg = '0;
    round.profile = '0;
    round.shadow = '0;
    time_now = longint'(BASE_BLOCK) * 4092;
    for (int c = 0; c < NUM_CH; c++) begin
      last_valid[c] = 1'b0;
      gen[c] = 0;
      running[c] = 1'b0;
      pending[c] = 1'b0;
    end
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // Program both sides
    $display("step: program profiles and band IF words");
    profile_a = '0;
    profile_a.pll_p = '{coef: 16'sd22432, shift: 5'd13};
    profile_a.pll_i = '{coef: 16'sd2368, shift: 5'd10};
    profile_a.fll = '{coef: -16'sd1500, shift: 5'd12};
    profile_a.dll = '{coef: 16'sd9000, shift: 5'd14};
    profile_a.avg_shift = 4'd3;
    profile_a.cn0_offset = 16'sd7680;
    profile_a.cn0_threshold = 16'd8960;
    profile_a.pli_threshold = 16'd6000;
    profile_a.slip_threshold = 16'd9000;
    set_profile(0, profile_a);
    profile_b = profile_a;
    profile_b.arctan = 1'b1;
    profile_b.pll_p = '{coef: -16'sd31000, shift: 5'd20};
    profile_b.dll = '{coef: -16'sd700, shift: 5'd31};
    profile_b.avg_shift = 4'd15;
    profile_b.cn0_offset = -16'sd300;
    set_profile(1, profile_b);
    set_fcw_if(0, 48'h0A3D_70A3_D70A);
    set_fcw_if(1, 48'hFEDC_BA98_7655);
    set_fcw_if(2, 48'h0000_0000_1000);
    @(negedge clk);
    round.restore = 1'b1;
    @(negedge clk);
    round.restore = 1'b0;

    // Start channels on every band
    $display("step: start %0d channels", CHANNELS);
    for (int k = 0; k < CHANNELS; k++) begin
      ch = 3 * k + 1;
      case (k % 4)
        0: start_channel(ch, 0, 1540, 0, 1'b1, 48'h0A3D_70A3_D70A + 48'(k * 6878000));
        1: start_channel(ch, 1, 115, 1, 1'b1, 48'hFEDC_BA98_7655 - 48'(k * 6878000));
        2: start_channel(ch, 2, 120, 0, 1'b0, 48'h0000_0000_1000 + 48'(k * 68780));
        default: start_channel(ch, 2, 2400, 1, 1'b1, 48'h0000_7000_0000);
      endcase
    end
    drain("starts");

    // Random dumps and commands
    $display("step: %0d random events", EVENTS);
    for (int k = 0; k < EVENTS; k++) begin
      ch = 3 * $urandom_range(0, CHANNELS - 1) + 1;
      action = $urandom_range(0, 39);
      time_now += longint'($urandom_range(1, 800));
      if ((action == 0) && running[ch] && (exp_shadow[ch].size() == 0)) begin
        command(ch, OP_RETUNE, 48'h0A3D_70A3_D70A + 48'($urandom_range(0, 1 << 30)), 0);
      end else if ((action == 1) && running[ch] && (exp_shadow[ch].size() == 0)) begin
        command(ch, OP_PROFILE, '0, $urandom_range(0, 1));
      end else if ((action == 2) && running[ch] && (exp_shadow[ch].size() == 0)) begin
        command(ch, OP_STOP, '0, 0);
      end else if ((action == 3) && !running[ch] && !pending[ch] &&
                   (exp_shadow[ch].size() == 0)) begin
        start_channel(ch, band_of[ch], div_of[ch], $urandom_range(0, 1), 1'b1,
                      48'h0A3D_70A3_D70A - 48'($urandom_range(0, 1 << 28)));
      end else if (action == 4) begin
        d = make_dump(ch, (gen[ch] + 15) % 16);
        send_dump(d);
      end else if (action == 5) begin
        d = make_dump(ch, gen[ch]);
        d.flags.overrun = 1'b1;
        send_dump(d);
      end else begin
        d = make_dump(ch, gen[ch]);
        d.flags.start = ($urandom_range(0, 9) == 0);
        send_dump(d);
      end
      if ($urandom_range(0, 3) == 0) begin
        repeat ($urandom_range(1, 400)) @(negedge clk);
      end
      if (k % 250 == 249) begin
        drain($sformatf("event %0d", k));
        for (int c = 1; c < 3 * CHANNELS; c += 3) begin
          check_query(c, boundary[c] - longint'($urandom_range(0, 2000)));
        end
        $display("  %0d events, %0d passed, %0d failed", k + 1, passed, failed);
      end
    end
    drain("random events");

    // Estimate C/N0
    $display("step: C/N0 estimate against the simulated C/N0");
    profile_a = '0;
    profile_a.avg_shift = 4'd5;
    profile_a.cn0_offset = 16'sd7680;
    set_profile(2, profile_a);

    // Configure the analytic model
    void'(bbp_model_analytic_set(model, "kind", 0));
    void'(bbp_model_analytic_set(model, "samples", 40920));
    void'(bbp_model_analytic_set(model, "noise_rms", 2.0));
    void'(bbp_model_analytic_set(model, "noise", 1));
    void'(bbp_model_analytic_set(model, "pilot_share", 1.0));
    void'(bbp_model_analytic_set(model, "seed", SEED));

    // Run each target
    foreach (cn0_targets[n]) begin
      start_channel(100, 0, 1540, 2, 1'b0, 48'h0A3D_70A3_D70A);
      drain("C/N0 start");
      void'(bbp_model_analytic_set(model, "cn0_dbhz", cn0_targets[n]));

      // Feed 250 dumps
      for (int k = 0; k < 250; k++) begin
        time_now += 40920;
        void'(bbp_model_analytic_set(model, "phase_cycles", 0.01 * (k % 7)));
        void'(bbp_model_analytic_run(model));
        d = '0;
        d.channel = CHAN_W'(100);
        d.gen = GEN_W'(gen[100]);
        d.boundary_time = time_now;
        d.epoch = EPOCH_W'(time_now / 4092);
        for (int c = 0; c < NUM_CORR; c++) begin
          d.sums[c].i = ACC_W'(bbp_model_analytic_sum(model, c, 0));
          d.sums[c].q = ACC_W'(bbp_model_analytic_sum(model, c, 1));
        end
        send_dump(d);
        if (k % 16 == 15) begin
          drain("C/N0 dumps");
          if (k >= 90) begin
            check_query(100, time_now);
            cn0_sum += real'(query.state.cn0) / 256.0;
            cn0_square += (real'(query.state.cn0) / 256.0) ** 2;
            cn0_count++;
          end
        end
      end
      drain("C/N0 dumps");

      // Check the mean reading
      cn0_measured = cn0_sum / real'(cn0_count);
      $display(
          "result: simulated %0.1f dB-Hz, estimated %0.2f dB-Hz (mean of %0d readings, spread %0.2f dB)",
          cn0_targets[n], cn0_measured, cn0_count,
          $sqrt(cn0_square / real'(cn0_count) - cn0_measured ** 2));
      cn0_sum = 0.0;
      cn0_square = 0.0;
      cn0_count = 0;
      check((cn0_measured > cn0_targets[n] - 1.0) && (cn0_measured < cn0_targets[n] + 1.0),
            $sformatf("C/N0 estimate %0.2f within 1 dB of %0.1f", cn0_measured, cn0_targets[n]));

      // Stop the channel
      command(100, OP_STOP, '0, 0);
      time_now += 40920;
      d.boundary_time = time_now;
      send_dump(d);
      drain("C/N0 stop");
    end


    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) begin
      $fatal(1, "tb_loop_model failed");
    end
    $finish;
  end

endmodule
