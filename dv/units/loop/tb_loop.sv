// Loop and lock engine testbench

module tb_loop;
  import bbp_pkg::*;

  localparam int NUM_SLICES = 16;
  localparam int NUM_CH = NUM_SLICES * CH_PER_SLICE;
  localparam int SEED = 20261220;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam longint MASK48 = (64'd1 << 48) - 1;
  localparam longint MASK54 = (64'd1 << 54) - 1;
  localparam longint MASK60 = (64'd1 << 60) - 1;
  localparam int OP_START = 1;
  localparam int OP_STOP = 2;
  localparam int OP_RETUNE = 3;
  localparam int OP_SECONDARY = 4;
  localparam int OP_PROFILE = 5;
  localparam int BASE_BLOCK = 100;

  typedef logic [REC_W-1:0] beat_t;
  localparam int REC_BEATS = 6;

  typedef logic [REC_BEATS*REC_W-1:0] record_t;

  typedef struct {
    longint w;
    longint rate;
    int     prev;
    bit     have_prev;
    int     seq;
    int     gen;
    int     state;
    int     profile;
    int     band;
    int     div;
    int     pending_op;
    longint pending_fcw;
    int     pending_profile;
    longint pending_epoch;
    int     pending_ovl;
    int     pending_len;
    int     pending_periods;
    int     served_seq;
    bit     served_by_update;
    longint served_epoch;
  } model_chan_t;

  typedef struct {
    longint      avg_p;
    longint      avg_n;
    longint      avg_ph;
    int          updates;
    int          lates;
    int          slips;
    int          reported;
    int          newer_slips;
    int          older_slips;
    bit          started;
    bit          newer_valid;
    lock_state_t newer;
    bit          older_valid;
    lock_state_t older;
  } model_lock_t;

  logic clk = 1'b0;
  logic rst_n;
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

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

  // Model state
  loop_profile_t profiles[LOOP_PROFILES];
  longint fcw_if_model[MAX_BANDS];
  model_chan_t mch[NUM_CH];
  model_lock_t mlk[NUM_CH];
  shadow_t exp_shadow[NUM_CH][$];
  record_t exp_record[NUM_CH][$];
  dump_t slice_q[NUM_SLICES][$];
  bit chan_rec_en[NUM_CH];
  longint shadow_cycles[$];
  int shadow_seen = 0;
  int record_seen = 0;
  int cmd_irqs = 0;
  int late_irqs = 0;
  bit shadow_hold = 1'b0;
  bit shadow_random = 1'b0;
  bit record_stall = 1'b0;
  logic [3:0] strobe = 4'hF;

  // Report a check
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic longint sext48(input longint value);
    return (value <<< 16) >>> 16;
  endfunction

  function automatic int sext16(input int value);
    logic [15:0] low;
    low = 16'(value);
    return int'({16'd0, low ^ 16'h8000}) - 32768;
  endfunction

  // Reference CORDIC
  function automatic void model_cordic(input int in_i, input int in_q, output longint magnitude,
                                       output int phase);
    int angle[16] = '{
        131072,
        77376,
        40884,
        20753,
        10417,
        5213,
        2607,
        1304,
        652,
        326,
        163,
        81,
        41,
        20,
        10,
        5
    };
    longint x, y, x_next, y_next;
    int z;
    x = longint'(in_i) * 4;
    y = longint'(in_q) * 4;
    z = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      z = 1 << 19;
    end
    for (int i = 0; i < 16; i++) begin
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y_next = y - (x >>> i);
        z = z + angle[i];
      end else begin
        x_next = x - (y >>> i);
        y_next = y + (x >>> i);
        z = z - angle[i];
      end
      x = x_next;
      y = y_next;
      z = z & 32'hFFFFF;
    end
    magnitude = x;
    phase = sext16((z + 8) >> 4);
  endfunction

  function automatic int fold(input int a);
    if (a >= 16384) return a - 32768;
    if (a < -16384) return a + 32768;
    return a;
  endfunction

  function automatic longint term(input int d, input loop_coef_t c);
    longint product;
    product = longint'(d) * longint'(c.coef);
    product = product <<< c.shift;
    product = product >>> 16;
    return sext48(product);
  endfunction

  function automatic int band_k(input int band);
    case (band)
      0: return 154;
      1: return 115;
      2: return 120;
      default: return 0;
    endcase
  endfunction

  // Reference code aiding
  function automatic void model_aid(input int band, input int div, input longint fcw,
                                    input longint dll, inout shadow_t entry);
    longint unsigned dividend, q, r, rate_int, z, bq, br, block_int;
    dividend = ((longint'(band_k(band)) << 46) + fcw - fcw_if_model[band]) & MASK54;
    q = dividend / longint'(div);
    r = dividend % longint'(div);
    rate_int = (q + dll) & MASK48;
    z = 4092 * r;
    bq = z / longint'(div);
    br = z % longint'(div);
    block_int = (4092 * rate_int + bq) & MASK60;
    entry.carr_fcw = fcw[FCW_W-1:0];
    entry.code_rate_int = rate_int[CODE_FRAC_W-1:0];
    entry.code_rate_rem = r[CODE_DIV_W-1:0];
    entry.code_block_int = block_int[CODE_BLOCK_W-1:0];
    entry.code_block_rem = br[CODE_DIV_W-1:0];
  endfunction

  function automatic int bit_length(input longint unsigned value);
    int length = 0;
    for (int index = 0; index < 64; index++) begin
      if (value[index]) length = index + 1;
    end
    return length;
  endfunction

  function automatic int log2_q8(input longint unsigned value);
    int table_q8[32] = '{
        0,
        11,
        22,
        33,
        44,
        54,
        63,
        73,
        82,
        92,
        100,
        109,
        118,
        126,
        134,
        142,
        150,
        157,
        165,
        172,
        179,
        186,
        193,
        200,
        207,
        213,
        220,
        226,
        232,
        238,
        244,
        250
    };
    int e;
    int index;
    e = bit_length(value) - 1;
    if (e >= 5) index = int'((value >> (e - 5)) & 31);
    else index = int'((value << (5 - e)) & 31);
    return 256 * e + table_q8[index];
  endfunction

  // Reference lock update
  function automatic void model_lock(
      input int ch, input longint mag_p, input longint mag_n, input int ph, input int dph,
      input bit dph_valid, input bit late, input longint boundary_time, input loop_profile_t prof);
    longint peak, a, b, b2, pp, pn, diff;
    int shift, snr, pli, abs_ph, abs_dph;
    longint cn0_wide;
    int cn0;
    bit first, phase_lock, code_lock, slip_now;
    lock_state_t result;

    // Average the magnitudes
    abs_ph  = (ph < 0) ? -ph : ph;
    abs_dph = (dph < 0) ? -dph : dph;
    first   = !mlk[ch].newer_valid;
    if (first) begin
      mlk[ch].avg_p  = mag_p * 16;
      mlk[ch].avg_n  = mag_n * 16;
      mlk[ch].avg_ph = abs_ph * 16;
    end else begin
      mlk[ch].avg_p  = mlk[ch].avg_p + ((mag_p * 16 - mlk[ch].avg_p) >>> prof.avg_shift);
      mlk[ch].avg_n  = mlk[ch].avg_n + ((mag_n * 16 - mlk[ch].avg_n) >>> prof.avg_shift);
      mlk[ch].avg_ph = mlk[ch].avg_ph + ((abs_ph * 16 - mlk[ch].avg_ph) >>> prof.avg_shift);
    end

    // Estimate C/N0
    // 18487 is 2 / sqrt(pi) in Q14, and 771 is 10 log10(2) in Q8.
    peak  = (mlk[ch].avg_p > mlk[ch].avg_n) ? mlk[ch].avg_p : mlk[ch].avg_n;
    shift = bit_length(peak) - 16;
    if (shift < 0) shift = 0;
    a = mlk[ch].avg_p >> shift;
    b = mlk[ch].avg_n >> shift;
    b2 = (b * 18487) >> 14;
    pp = a * a;
    pn = b2 * b2;
    diff = pp - pn;
    if (diff <= 0) begin
      cn0 = 0;
    end else if (pn == 0) begin
      cn0 = 65535;
    end else begin
      snr = log2_q8(diff) - log2_q8(pn);
      cn0_wide = ((longint'(snr) * 771) >>> 8) + longint'(prof.cn0_offset);
      cn0 = (cn0_wide < 0) ? 0 : (cn0_wide > 65535) ? 65535 : int'(cn0_wide);
    end

    // Judge the locks
    pli = int'(mlk[ch].avg_ph >> 4);
    if (pli > 32767) pli = 32767;
    phase_lock = pli < int'(prof.pli_threshold);
    code_lock = cn0 >= int'(prof.cn0_threshold);
    slip_now = mlk[ch].newer_valid && mlk[ch].newer.phase_lock &&
        (!phase_lock || (dph_valid && (abs_dph > int'(prof.slip_threshold))));

    // Count and publish
    mlk[ch].updates++;
    mlk[ch].lates += late;
    mlk[ch].slips += slip_now;
    result.cn0 = 16'(cn0);
    result.pli = 16'(pli);
    result.phase_lock = phase_lock;
    result.code_lock = code_lock;
    result.bit_sync = 1'b0;
    result.slip = slip_now;
    result.boundary_time = boundary_time;
    mlk[ch].older_slips = mlk[ch].newer_slips;
    mlk[ch].newer_slips = mlk[ch].slips % 256;
    mlk[ch].older = mlk[ch].newer;
    mlk[ch].older_valid = mlk[ch].newer_valid;
    mlk[ch].newer = result;
    mlk[ch].newer_valid = 1'b1;
  endfunction

  // Reference record
  function automatic record_t model_record(input dump_t d, input logic [7:0] flags,
                                           input int entry_seq = 0, input int cmd_op = 0,
                                           input int cmd_result = 0, input corr_sum_t cboc = '0);
    record_t rec;
    rec[REC_W-1:0] = {d.boundary_time, d.epoch, flags, 8'(d.channel), 8'(REC_BEATS), 8'd1};
    for (int n = 1; n <= 4; n++) begin
      rec[n*REC_W+:REC_W] = {d.sums[2*n-1].q, d.sums[2*n-1].i, d.sums[2*n-2].q, d.sums[2*n-2].i};
    end
    rec[5*REC_W+:REC_W] = {
      cboc.q,
      cboc.i,
      21'd0,
      d.ovl_index,
      2'd0,
      2'(cmd_result),
      1'b0,
      3'(cmd_op),
      d.seq,
      4'd0,
      d.gen,
      8'(entry_seq)
    };
    return rec;
  endfunction

  // Reference CBOC-matched prompt
  function automatic corr_sum_t model_cboc(input corr_sum_t p, input corr_sum_t b,
                                           input loop_profile_t prof);
    corr_sum_t c;
    longint total;
    total = longint'(p.i) * longint'(prof.cboc_v) + longint'(b.i) * longint'(prof.cboc_w);
    c.i   = ACC_W'(total >>> 15);
    total = longint'(p.q) * longint'(prof.cboc_v) + longint'(b.q) * longint'(prof.cboc_w);
    c.q   = ACC_W'(total >>> 15);
    return c;
  endfunction

  // Reference dump processing
  // Returns 1 when the dump is expected to give a full update.
  function automatic bit model_dump(input dump_t d, input bit late, input bit rec_en);
    int ch;
    loop_profile_t prof;
    longint mag_p, mag_e, mag_l, mag_n, num, den, w_next, fcw, dll, rate_next;
    longint mag_pilot, mag_c, landing, distance;
    int phi_p, phi_pilot, phi_c, phase_e, ph, dph, e, periods, result, index, op;
    bit served, complete, flagged, had_prev, index_set;
    corr_sum_t cboc;
    shadow_t entry;
    logic [7:0] flags;
    ch = int'(d.channel);
    if ((int'(d.gen) != mch[ch].gen) || (mch[ch].state == 0)) begin
      return 1'b0;
    end
    flagged = d.flags.overrun || d.flags.discontinuity || d.flags.late_code;
    flags   = {4'd0, d.flags.late_code, d.flags.discontinuity, d.flags.overrun, d.flags.start};
    if (flagged) begin
      flags[6] = 1'b1;
      if (rec_en) exp_record[ch].push_back(model_record(d, flags));
      return 1'b0;
    end

    // Discriminators
    prof = profiles[mch[ch].profile];
    had_prev = mch[ch].have_prev;
    model_cordic(d.sums[CORR_P].i, d.sums[CORR_P].q, mag_pilot, phi_pilot);
    cboc  = '0;
    mag_c = 0;
    phi_c = 0;
    if (prof.prompt_pll || prof.prompt_cn0) begin
      cboc = model_cboc(d.sums[CORR_P], d.sums[CORR_B61], prof);
      model_cordic(cboc.i, cboc.q, mag_c, phi_c);
    end
    phi_p = prof.prompt_pll ? phi_c : phi_pilot;
    mag_p = prof.prompt_cn0 ? mag_c : mag_pilot;
    model_cordic(d.sums[CORR_E].i, d.sums[CORR_E].q, mag_e, phase_e);
    model_cordic(d.sums[CORR_L].i, d.sums[CORR_L].q, mag_l, phase_e);
    model_cordic(d.sums[CORR_N].i, d.sums[CORR_N].q, mag_n, phase_e);
    ph  = prof.arctan ? fold(phi_p) : phi_p;
    dph = sext16(phi_p - mch[ch].prev);
    if (prof.arctan) dph = fold(dph);
    if (!mch[ch].have_prev) dph = 0;
    num = mag_e - mag_l;
    den = mag_e + mag_l;
    if (den == 0) e = 0;
    else if (((num < 0) ? -num : num) >= den) e = (num < 0) ? -32767 : 32767;
    else if (num < 0) e = -int'(((-num) << 15) / den);
    else e = int'((num << 15) / den);

    // Filters
    rate_next = sext48(mch[ch].rate + term(ph, prof.pll_a));
    w_next = sext48(mch[ch].w + rate_next + term(ph, prof.pll_i) + term(dph, prof.fll));
    fcw = sext48(w_next + term(ph, prof.pll_p));
    dll = term(e, prof.dll);
    served = (mch[ch].pending_op == OP_STOP) || (mch[ch].pending_op == OP_RETUNE) ||
        (mch[ch].pending_op == OP_PROFILE) || (mch[ch].pending_op == OP_SECONDARY);
    complete = served;
    op = mch[ch].pending_op;
    result = 1;
    index_set = 1'b0;
    index = 0;
    if (mch[ch].pending_op == OP_SECONDARY) begin
      periods  = (mch[ch].pending_periods == 0) ? 1 : mch[ch].pending_periods;
      landing  = (longint'(d.epoch) + longint'(periods)) & 64'hFFFF_FFFF;
      distance = (mch[ch].pending_epoch - landing) & 64'hFFFF_FFFF;
      if ((mch[ch].pending_len == 0) || (mch[ch].pending_ovl >= mch[ch].pending_len) ||
          (distance >= 64'd65536)) begin
        result = 3;
      end else if (distance >= longint'(periods)) begin
        complete = 1'b0;
      end else begin
        index_set = 1'b1;
        index = (mch[ch].pending_ovl - int'(distance % longint'(mch[ch].pending_len)) +
                 mch[ch].pending_len) % mch[ch].pending_len;
      end
    end
    if (served && (mch[ch].pending_op == OP_RETUNE)) begin
      w_next = mch[ch].pending_fcw;
      fcw = mch[ch].pending_fcw;
      rate_next = 0;
    end

    // Shadow entry
    entry = '0;
    entry.gen = GEN_W'(mch[ch].gen);
    entry.seq = SEQ_W'(mch[ch].seq + 1);
    if (served && (mch[ch].pending_op == OP_STOP)) begin
      entry.kind = SH_STOP;
    end else begin
      entry.kind = SH_UPDATE;
      model_aid(mch[ch].band, mch[ch].div, fcw, dll, entry);
      entry.ovl_set   = index_set;
      entry.ovl_index = OVL_W'(index);
    end
    if (!late) begin
      exp_shadow[ch].push_back(entry);
      mch[ch].w = w_next;
      mch[ch].rate = rate_next;
      mch[ch].prev = phi_p;
      mch[ch].have_prev = !(served && (mch[ch].pending_op == OP_RETUNE));
      mch[ch].seq = (mch[ch].seq + 1) % 256;
      if (served && (mch[ch].pending_op == OP_PROFILE)) mch[ch].profile = mch[ch].pending_profile;
      if (served && (mch[ch].pending_op == OP_STOP)) mch[ch].state = 0;
      else mch[ch].state = 2;
      if (complete) begin
        mch[ch].pending_op = 0;
        mch[ch].served_seq = int'(entry.seq);
        mch[ch].served_by_update = 1'b1;
        mch[ch].served_epoch = longint'(d.epoch);
      end
    end
    flags[4] = late;
    flags[5] = complete && !late;
    if (rec_en) begin
      exp_record[ch].push_back(model_record(
                               d,
                               flags,
                               late ? 0 : int'(entry.seq),
                               (complete && !late) ? op : 0,
                               (complete && !late) ? result : 0,
                               cboc
                               ));
    end
    model_lock(ch, mag_p, mag_n, ph, dph, had_prev, late, d.boundary_time, prof);
    return 1'b1;
  endfunction

  // Register bus
  task automatic bus_access(ref logic req, ref logic we, ref logic [REG_ADDR_W-1:0] addr,
                            ref logic [REG_DATA_W-1:0] wdata, ref logic [3:0] wstrb, ref logic ack,
                            ref logic err, ref logic [REG_DATA_W-1:0] rdata, input bit write,
                            input int unsigned address, input logic [31:0] data,
                            output logic [31:0] result, output bit error);
    int waited = 0;
    @(negedge clk);
    req = 1'b1;
    we = write;
    addr = REG_ADDR_W'(address);
    wdata = data;
    wstrb = strobe;
    @(negedge clk);
    req = 1'b0;
    while (!ack && (waited < REGBUS_TIMEOUT)) begin
      @(negedge clk);
      waited++;
    end
    check(ack == 1'b1, $sformatf("register bus ack for 0x%05x", address));
    result = rdata;
    error  = err;
  endtask

  task automatic loop_write(input int unsigned address, input logic [31:0] data,
                            input bit expect_err = 1'b0);
    logic [31:0] result;
    bit error;
    bus_access(rb_loop.req, rb_loop.we, rb_loop.addr, rb_loop.wdata, rb_loop.wstrb, rb_loop.ack,
               rb_loop.err, rb_loop.rdata, 1'b1, address, data, result, error);
    check(error == expect_err, $sformatf(
          "loop write 0x%05x error %0d, expected %0d", address, error, expect_err));
  endtask

  task automatic loop_read(input int unsigned address, output logic [31:0] data);
    bit error;
    bus_access(rb_loop.req, rb_loop.we, rb_loop.addr, rb_loop.wdata, rb_loop.wstrb, rb_loop.ack,
               rb_loop.err, rb_loop.rdata, 1'b0, address, 32'd0, data, error);
    check(!error, $sformatf("loop read 0x%05x", address));
  endtask

  task automatic lock_read(input int unsigned address, output logic [31:0] data,
                           input bit expect_err = 1'b0);
    bit error;
    bus_access(rb_lock.req, rb_lock.we, rb_lock.addr, rb_lock.wdata, rb_lock.wstrb, rb_lock.ack,
               rb_lock.err, rb_lock.rdata, 1'b0, address, 32'd0, data, error);
    check(error == expect_err, $sformatf("lock read 0x%05x", address));
  endtask

  function automatic int unsigned page(input int ch, input int offset);
    return int'(REG_CHAN_BASE) + 512 * ch + offset;
  endfunction

  // Write a profile
  task automatic set_profile(input int p, input loop_profile_t prof);
    int unsigned base = int'(REG_LOOP_BASE) + 'h100 + 32 * p;
    profiles[p] = prof;
    loop_write(
        base + 0, {
        prof.pll_a.coef, 3'd0, prof.pll_a.shift, 5'd0, prof.prompt_cn0, prof.prompt_pll, prof.arctan
        });
    loop_write(base + 4, {11'd0, prof.pll_p.shift, prof.pll_p.coef});
    loop_write(base + 8, {11'd0, prof.pll_i.shift, prof.pll_i.coef});
    loop_write(base + 12, {11'd0, prof.fll.shift, prof.fll.coef});
    loop_write(base + 16, {11'd0, prof.dll.shift, prof.dll.coef});
    loop_write(base + 20, {prof.cn0_offset, 12'd0, prof.avg_shift});
    loop_write(base + 24, {prof.pli_threshold, prof.cn0_threshold});
    loop_write(base + 28, {16'd0, prof.slip_threshold});
    loop_write(int'(REG_LOOP_BASE) + 'h200 + 4 * p, {prof.cboc_w, prof.cboc_v});
  endtask

  task automatic set_fcw_if(input int band, input longint value);
    fcw_if_model[band] = sext48(value);
    loop_write(int'(REG_LOOP_BASE) + 8 * band, value[31:0]);
    loop_write(int'(REG_LOOP_BASE) + 8 * band + 4, {16'd0, value[47:32]});
  endtask

  // Issue a command
  task automatic command(input int ch, input int op, input bit expect_err = 1'b0);
    loop_write(page(ch, 'h140), op, expect_err);
  endtask

  task automatic start_channel(input int ch, input int start_block, input longint fcw,
                               input int band, input int div, input int profile_index,
                               input int chip = 17, input longint frac = 48'h1234_5678_9ABC,
                               input int ovl = 3, input bit expect_ok = 1'b1);
    shadow_t entry;
    loop_write(page(ch, 'h100), start_block);
    loop_write(page(ch, 'h104), {5'd0, 11'(ovl), 2'd0, 14'(chip)});
    loop_write(page(ch, 'h108), frac[31:0]);
    loop_write(page(ch, 'h10C), {16'd0, frac[47:32]});
    loop_write(page(ch, 'h110), fcw[31:0]);
    loop_write(page(ch, 'h114), {16'd0, fcw[47:32]});
    loop_write(page(ch, 'h118), {5'd0, 3'(profile_index), 6'd0, 2'(band), 4'd0, 12'(div)});
    if (expect_ok) begin
      mch[ch].gen = (mch[ch].gen + 1) % 16;
      mch[ch].state = 1;
      mch[ch].w = sext48(fcw);
      mch[ch].rate = 0;
      mch[ch].have_prev = 1'b0;
      mch[ch].prev = 0;
      mch[ch].seq = 0;
      mch[ch].profile = profile_index;
      mch[ch].band = band;
      mch[ch].div = div;
      mch[ch].pending_op = 0;
      mch[ch].served_seq = 0;
      mch[ch].served_by_update = 1'b0;
      mch[ch].served_epoch = 0;
      entry = '0;
      entry.kind = SH_START;
      entry.gen = GEN_W'(mch[ch].gen);
      entry.seq = '0;
      entry.start_block = BLOCK_NUM_W'(start_block);
      entry.code_chip = CHIP_W'(chip);
      entry.code_frac = frac[CODE_FRAC_W-1:0];
      entry.ovl_index = OVL_W'(ovl);
      model_aid(band, div, sext48(fcw), 0, entry);
      exp_shadow[ch].push_back(entry);
      mlk[ch] = '{default: 0};
      mlk[ch].started = 1'b1;
    end
    command(ch, OP_START);
  endtask

  // Check the command status register
  task automatic expect_status(input int ch, input bit pending, input int last_op, input int result,
                               input string what);
    logic [31:0] status;
    loop_read(page(ch, 'h144), status);
    check(
        (status[0] == pending) && (int'(status[6:4]) == last_op) &&
          (int'(status[9:8]) == result) && (int'(status[19:16]) == mch[ch].gen) &&
          (int'(status[21:20]) == mch[ch].state),
        $sformatf(
        "%s: status 0x%08x (pending %0d op %0d result %0d gen %0d state %0d)",
        what,
        status,
        pending,
        last_op,
        result,
        mch[ch].gen,
        mch[ch].state
        ));
  endtask

  // Check the completing update
  task automatic expect_served(input int ch, input bit valid, input string what);
    logic [31:0] status;
    logic [31:0] epoch;
    int exp_seq;
    longint exp_epoch;
    bit exp_by_update;
    exp_seq = valid ? mch[ch].served_seq : 0;
    exp_by_update = valid && mch[ch].served_by_update;
    exp_epoch = valid ? mch[ch].served_epoch : 0;
    loop_read(page(ch, 'h144), status);
    loop_read(page(ch, 'h14C), epoch);
    check(
        (int'(status[31:24]) == exp_seq) && (status[22] == exp_by_update) &&
          (longint'(epoch) == exp_epoch),
        $sformatf(
        "%s: served seq %0d by update %0d epoch %0d, expected %0d %0d %0d",
        what,
        status[31:24],
        status[22],
        epoch,
        exp_seq,
        exp_by_update,
        exp_epoch
        ));
  endtask

  // Issue a secondary-index command
  task automatic secondary_index(input int ch, input longint epoch, input int index,
                                 input int length, input int periods);
    mch[ch].pending_op = OP_SECONDARY;
    mch[ch].pending_epoch = epoch;
    mch[ch].pending_ovl = index;
    mch[ch].pending_len = length;
    mch[ch].pending_periods = periods;
    loop_write(page(ch, 'h104), {5'd0, 11'(index), 16'd0});
    loop_write(page(ch, 'h11C), 32'(epoch));
    loop_write(page(ch, 'h120), {8'd0, 8'(periods), 4'd0, 12'(length)});
    command(ch, OP_SECONDARY);
  endtask

  // Wait for the expected outputs to drain
  task automatic drain(input string what, input int limit = 20000);
    int waited = 0;
    bit busy = 1'b1;
    while (busy && (waited < limit)) begin
      @(negedge clk);
      waited++;
      busy = 1'b0;
      for (int s = 0; s < NUM_SLICES; s++) if (slice_q[s].size() != 0) busy = 1'b1;
      for (int c = 0; c < NUM_CH; c++) begin
        if ((exp_shadow[c].size() != 0) || (exp_record[c].size() != 0)) busy = 1'b1;
      end
    end
    repeat (300) @(negedge clk);
    check(!busy, $sformatf("%s: expected outputs drained", what));
    for (int c = 0; c < NUM_CH; c++) begin
      if (exp_shadow[c].size() != 0) begin
        $display("  channel %0d still expects %0d shadow entries", c, exp_shadow[c].size());
        exp_shadow[c].delete();
      end
      if (exp_record[c].size() != 0) begin
        $display("  channel %0d still expects %0d records", c, exp_record[c].size());
        exp_record[c].delete();
      end
    end
  endtask

  // Build a dump
  function automatic dump_t make_dump(input int ch, input longint boundary_time,
                                      input int amplitude, input real phase_cycles,
                                      input real code_error);
    dump_t d;
    real   angle;
    d = '0;
    d.channel = CHAN_W'(ch);
    d.gen = GEN_W'(mch[ch].gen);
    d.seq = SEQ_W'(mch[ch].seq);
    d.boundary_time = boundary_time;
    d.epoch = EPOCH_W'(boundary_time / 4092);
    d.ovl_index = OVL_W'(ch);
    angle = 2.0 * 3.14159265358979 * phase_cycles;
    for (int k = 0; k < NUM_CORR; k++) begin
      d.sums[k].i = $signed(ACC_W'(int'($urandom_range(0, 600)) - 300));
      d.sums[k].q = $signed(ACC_W'(int'($urandom_range(0, 600)) - 300));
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
    return d;
  endfunction

  // Queue a dump
  task automatic send_dump(input dump_t d, input bit late = 1'b0);
    int ch = int'(d.channel);
    void'(model_dump(d, late, chan_rec_en[ch]));
    slice_q[ch/CH_PER_SLICE].push_back(d);
  endtask

  // Check a lock query
  task automatic check_query(input int ch, input longint time_index, input string what);
    lock_state_t expected;
    lock_state_t got;
    bit acked;
    int waited = 0;
    expected = '0;
    if (mlk[ch].started) begin
      if (mlk[ch].newer_valid && (mlk[ch].newer.boundary_time <= time_index)) begin
        expected = mlk[ch].newer;
        expected.slip = (mlk[ch].newer_slips != mlk[ch].reported);
        mlk[ch].reported = mlk[ch].newer_slips;
      end else if (mlk[ch].older_valid && (mlk[ch].older.boundary_time <= time_index)) begin
        expected = mlk[ch].older;
        expected.slip = (mlk[ch].older_slips != mlk[ch].reported);
        mlk[ch].reported = mlk[ch].older_slips;
      end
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
    repeat (4) begin
      @(negedge clk);
      check(!query.ack, "one answer per query");
    end
    check(acked && (got == expected), $sformatf(
          "%s: lock query ch %0d at %0d got cn0 %0d pli %0d flags %b time %0d, expected cn0 %0d pli %0d flags %b time %0d",
          what,
          ch,
          time_index,
          got.cn0,
          got.pli,
          {
            got.phase_lock, got.code_lock, got.slip
          },
          got.boundary_time,
          expected.cn0,
          expected.pli,
          {
            expected.phase_lock, expected.code_lock, expected.slip
          },
          expected.boundary_time
          ));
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
      dump.valid[s] <= (slice_q[s].size() != 0);
      if (slice_q[s].size() != 0) begin
        dump.dump[s] <= slice_q[s][0];
      end
    end
    shadow.ready <= !shadow_hold && (!shadow_random || ($urandom_range(0, 3) != 0));
  end

  // Check shadow entries
  always @(posedge clk) begin : shadow_check
    int ch;
    shadow_t expected;
    if (rst_n && shadow.valid && shadow.ready) begin
      ch = int'(shadow.channel);
      shadow_seen++;
      shadow_cycles.push_back(cycle);
      if (exp_shadow[ch].size() == 0) begin
        check(1'b0, $sformatf(
              "unexpected shadow entry kind %0d on channel %0d", shadow.entry.kind, ch));
      end else begin
        expected = exp_shadow[ch].pop_front();
        check(shadow.entry == expected, $sformatf(
              "shadow ch %0d: got kind %0d seq %0d gen %0d fcw %h rate %h/%0d block %h/%0d, expected kind %0d seq %0d gen %0d fcw %h rate %h/%0d block %h/%0d",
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

  // Take records like the host
  beat_t record_beats[$];
  bit record_granted = 1'b0;

  always @(negedge clk) begin
    records.ready[0] <= records.valid[0] && (record_granted || !record_stall);
    records.ready[1] <= 1'b0;
    records.ready[2] <= 1'b0;
    records.valid[1] <= 1'b0;
    records.valid[2] <= 1'b0;
    records.data[1]  <= '0;
    records.data[2]  <= '0;
    records.last[1]  <= 1'b0;
    records.last[2]  <= 1'b0;
  end

  always @(posedge clk) begin : record_check
    int ch;
    record_t expected;
    bit same;
    if (rst_n && records.valid[0] && records.ready[0]) begin
      record_beats.push_back(records.data[0]);
      record_granted <= !records.last[0];
      if (records.last[0]) begin
        ch = int'(record_beats[0][23:16]);
        record_seen++;
        if (exp_record[ch].size() == 0) begin
          check(1'b0, $sformatf("unexpected record on channel %0d", ch));
        end else begin
          expected = exp_record[ch].pop_front();
          same = (record_beats.size() == REC_BEATS);
          for (int n = 0; n < REC_BEATS && same; n++) begin
            same = (record_beats[n] == expected[n*REC_W+:REC_W]);
          end
          check(same, $sformatf(
                "record ch %0d: header %h tail %h, expected %h tail %h",
                ch,
                record_beats[0],
                record_beats[record_beats.size()-1],
                expected[REC_W-1:0],
                expected[(REC_BEATS-1)*REC_W+:REC_W]
                ));
        end
        record_beats.delete();
      end
    end
  end

  // Count interrupt pulses
  always @(posedge clk) begin
    if (rst_n && irq_cmd_done) cmd_irqs++;
    if (rst_n && irq_loop_late) late_irqs++;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL: watchdog fired after %0d cycles", WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  // Pulse a restore of one round
  task automatic restore_round(input int round_index);
    @(negedge clk);
    round.restore = 1'b1;
    round.round   = ROUND_W'(round_index);
    @(negedge clk);
    round.restore = 1'b0;
  endtask

  loop_profile_t track;
  loop_profile_t open_loop;
  loop_profile_t cboc;

  initial begin
    logic [31:0] value;
    int updates_before;
    int cmd_irqs_before;
    longint t;
    dump_t d;
    real angle;

    void'($urandom(SEED));
    $display("tb_loop: seed %0d", SEED);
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
    for (int c = 0; c < NUM_CH; c++) begin
      mch[c] = '{default: 0};
      mlk[c] = '{default: 0};
      chan_rec_en[c] = 1'b0;
    end
    for (int p = 0; p < LOOP_PROFILES; p++) profiles[p] = '0;
    for (int b = 0; b < MAX_BANDS; b++) fcw_if_model[b] = 0;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // Program profiles and band IF words
    $display("step: program profiles");
    track = '0;
    track.pll_p = '{coef: 16'sd22432, shift: 5'd13};
    track.pll_i = '{coef: 16'sd2368, shift: 5'd10};
    track.fll = '{coef: 16'sd1500, shift: 5'd12};
    track.pll_a = '{coef: 16'sd500, shift: 5'd2};
    track.dll = '{coef: 16'sd9000, shift: 5'd14};
    track.avg_shift = 4'd3;
    track.cn0_offset = 16'sd7680;
    track.cn0_threshold = 16'd8960;
    track.pli_threshold = 16'd5000;
    track.slip_threshold = 16'd12000;
    set_profile(0, track);
    open_loop = track;
    open_loop.arctan = 1'b1;
    open_loop.pll_p.coef = -16'sd11000;
    open_loop.dll.coef = 16'sd0;
    open_loop.pll_a = '{coef: -16'sd1234, shift: 5'd4};
    open_loop.avg_shift = 4'd0;
    set_profile(1, open_loop);
    set_fcw_if(0, 48'sh0A3D_70A3_D70A);
    set_fcw_if(1, -48'sh0123_4567_89AB);
    set_fcw_if(2, 48'sh0000_0000_1000);
    restore_round(0);
    loop_read(int'(REG_LOOP_BASE) + 'h104, value);
    check(value == {11'd0, track.pll_p.shift, track.pll_p.coef}, "profile readback");

    // Honour byte strobes
    $display("step: byte strobes");
    loop_write(page(9, 'h11C), 32'h1122_3344);
    strobe = 4'b0010;
    loop_write(page(9, 'h11C), 32'hAABB_CCDD);
    loop_write(int'(REG_LOOP_BASE) + 'h1F8, 32'hAABB_CCDD);
    loop_write(page(9, 'h140), 32'd1, 1'b1);
    strobe = 4'hF;
    loop_read(page(9, 'h11C), value);
    check(value == 32'h1122_CC44, $sformatf("argument word after a byte write 0x%08x", value));
    loop_read(int'(REG_LOOP_BASE) + 'h1F8, value);
    check(value == 32'h0000_CC00, $sformatf("profile word after a byte write 0x%08x", value));
    loop_write(int'(REG_LOOP_BASE) + 'h1F8, 32'd0);
    loop_write(int'(REG_LOOP_BASE) + 'h2C, 32'd0, 1'b1);
    loop_write(int'(REG_LOOP_BASE) + 'h20, 32'd0, 1'b1);
    loop_write(page(9, 'h144), 32'd0, 1'b1);
    loop_write(page(NUM_CH, 'h100), 32'd0, 1'b1);
    expect_status(9, 1'b0, 0, 0, "no command after a strobe-less command write");

    // Reject, then start
    $display("step: command to a stopped channel, then start");
    cmd_irqs_before = cmd_irqs;
    command(5, OP_RETUNE);
    expect_status(5, 1'b0, OP_RETUNE, 2, "retune to stopped channel");
    command(5, 0, 1'b1);
    command(5, 6, 1'b1);
    chan_rec_en[5] = 1'b1;
    loop_write(page(5, 'h148), 32'd1);
    start_channel(5, 1000, 48'sh0A3D_70A3_D70A + 48'sd6878000 * 1500, 0, 1540, 0);
    repeat (200) @(negedge clk);
    expect_status(5, 1'b0, OP_START, 1, "start after reject");
    check(cmd_irqs == cmd_irqs_before + 2, $sformatf(
          "two command interrupts, saw %0d", cmd_irqs - cmd_irqs_before));

    // Track channel 5 for a few updates
    $display("step: updates on channel 5");
    t = 1000 * 4092 + 77;
    for (int k = 0; k < 12; k++) begin
      send_dump(make_dump(5, t, 20000, 0.02 - 0.003 * k, 0.05));
      t += 40920;
      drain("channel 5 update");
      check_query(5, t, "newest result");
    end
    check_query(5, t - 40920 - 1, "older result");
    check_query(5, 0, "no result before any boundary");

    // Deferred retune and profile switch
    $display("step: retune and profile switch");
    mch[5].pending_op  = OP_RETUNE;
    mch[5].pending_fcw = sext48(48'sh0A3D_70A3_D70A + 48'sd6878000 * 1400);
    loop_write(page(5, 'h110), mch[5].pending_fcw[31:0]);
    loop_write(page(5, 'h114), {16'd0, mch[5].pending_fcw[47:32]});
    command(5, OP_RETUNE);
    command(5, OP_STOP, 1'b1);
    loop_write(page(5, 'h110), 32'd0, 1'b1);
    expect_status(5, 1'b1, OP_START, 1, "retune pending");
    send_dump(make_dump(5, t, 20000, 0.01, 0.0));
    t += 40920;
    drain("retune update");
    expect_status(5, 1'b0, OP_RETUNE, 1, "retune served");
    mch[5].pending_op = OP_PROFILE;
    mch[5].pending_profile = 1;
    loop_write(page(5, 'h118), {5'd0, 3'd1, 6'd0, 2'd0, 4'd0, 12'd1540});
    command(5, OP_PROFILE);
    for (int k = 0; k < 3; k++) begin
      send_dump(make_dump(5, t, 15000, 0.4 + 0.05 * k, -0.1));
      t += 40920;
      drain("profile update");
    end
    expect_status(5, 1'b0, OP_PROFILE, 1, "profile served");
    expect_served(5, 1'b1, "profile switch served by an update");

    // Convert a secondary index
    $display("step: secondary index");
    secondary_index(5, t / 4092 + 10 + 25, 3, 4, 10);
    for (int k = 0; k < 2; k++) begin
      send_dump(make_dump(5, t, 20000, 0.01, 0.0));
      t += 40920;
      drain("secondary index waits");
      expect_status(5, 1'b1, OP_PROFILE, 1, "secondary index still pending");
    end
    send_dump(make_dump(5, t, 20000, 0.01, 0.0));
    t += 40920;
    drain("secondary index served");
    expect_status(5, 1'b0, OP_SECONDARY, 1, "secondary index done");
    expect_served(5, 1'b1, "secondary index served by an update");
    secondary_index(5, t / 4092 + 10, 1500, 2000, 10);
    send_dump(make_dump(5, t, 20000, 0.01, 0.0));
    t += 40920;
    drain("secondary index at the landing boundary");
    expect_status(5, 1'b0, OP_SECONDARY, 1, "secondary index at the landing boundary");
    secondary_index(5, t / 4092 + 9, 2, 4, 10);
    send_dump(make_dump(5, t, 20000, 0.01, 0.0));
    t += 40920;
    drain("secondary index already past");
    expect_status(5, 1'b0, OP_SECONDARY, 3, "secondary index already past refused");
    expect_served(5, 1'b1, "refused secondary index reports its update");
    secondary_index(5, t / 4092 + 10, 0, 0, 10);
    send_dump(make_dump(5, t, 20000, 0.01, 0.0));
    t += 40920;
    drain("secondary index without overlay");
    expect_status(5, 1'b0, OP_SECONDARY, 3, "secondary index without overlay refused");
    secondary_index(5, t / 4092 + 10, 25, 25, 10);
    loop_read(page(5, 'h120), value);
    check(value == {8'd0, 8'd10, 4'd0, 12'd25}, $sformatf("ARG_OVERLAY readback 0x%08x", value));
    send_dump(make_dump(5, t, 20000, 0.01, 0.0));
    t += 40920;
    drain("secondary index beyond the overlay");
    expect_status(5, 1'b0, OP_SECONDARY, 3, "secondary index beyond the overlay refused");
    loop_write(page(5, 'h124), 32'd0, 1'b1);
    secondary_index(5, t / 4092 + 10 + 70000, 0, 25, 10);
    send_dump(make_dump(5, t, 20000, 0.01, 0.0));
    t += 40920;
    drain("secondary index too far ahead");
    expect_status(5, 1'b0, OP_SECONDARY, 3, "secondary index too far ahead refused");

    // CBOC-matched prompt
    $display("step: CBOC-matched prompt");
    cboc = track;
    cboc.prompt_pll = 1'b1;
    cboc.prompt_cn0 = 1'b1;
    cboc.cboc_v = 16'sd31243;
    cboc.cboc_w = -16'sd9880;
    set_profile(2, cboc);
    cboc.prompt_pll = 1'b0;
    cboc.cboc_v = 16'sd20000;
    cboc.cboc_w = 16'sd25000;
    set_profile(3, cboc);
    chan_rec_en[6] = 1'b1;
    loop_write(page(6, 'h148), 32'd1);
    chan_rec_en[7] = 1'b1;
    loop_write(page(7, 'h148), 32'd1);
    start_channel(6, 1000, 48'sh0A3D_70A3_D70A + 48'sd6878000 * 900, 0, 1540, 2);
    start_channel(7, 1000, 48'sh0A3D_70A3_D70A - 48'sd6878000 * 300, 0, 1540, 3);
    repeat (400) @(negedge clk);
    for (int k = 0; k < 6; k++) begin
      for (int ch = 6; ch <= 7; ch++) begin
        d = make_dump(ch, 1000 * 4092 + 40920 * k + 13, 30000, 0.05 - 0.02 * k, 0.02);
        angle = 2.0 * 3.14159265358979 * (0.05 - 0.02 * k);
        d.sums[CORR_B61].i = d.sums[CORR_B61].i - ACC_W'(int'(9000.0 * $cos(angle)));
        d.sums[CORR_B61].q = d.sums[CORR_B61].q - ACC_W'(int'(9000.0 * $sin(angle)));
        if (k == 5) d.sums[CORR_B61] = '{i: 32'sh7FFF_FFFF, q: -32'sh8000_0000};
        send_dump(d);
      end
      drain("CBOC updates");
      check_query(6, 1000 * 4092 + 40920 * k + 13, "lock result from the CBOC prompt");
      check_query(7, 1000 * 4092 + 40920 * k + 13, "lock result from the CBOC C/N0 prompt");
    end
    send_dump(make_dump(6, 1000 * 4092 + 40920 * 6 + 13, 30000, 0.0, 0.0));
    drain("CBOC update for the cycle count");
    loop_read(int'(REG_LOOP_BASE) + 'h30, value);
    $display("result: an update with the CBOC prompt in the PLL took %0d cycles in the engine",
             value[15:0]);
    check(value[15:0] <= 16'd200, $sformatf("CBOC update within 200 cycles: %0d", value[15:0]));

    // Stale generation after a restart
    $display("step: stale dump after a restart");
    loop_read(int'(REG_LOOP_BASE) + 'h24, value);
    updates_before = int'(value);
    d = make_dump(5, t, 20000, 0.0, 0.0);
    start_channel(5, 2000, 48'sh0A3D_70A3_D70A - 48'sd6878000 * 2500, 0, 1540, 0);
    repeat (200) @(negedge clk);
    send_dump(d);
    d = make_dump(5, t + 5, 20000, 0.1, 0.0);
    send_dump(d);
    drain("stale and fresh dump");
    loop_read(int'(REG_LOOP_BASE) + 'h24, value);
    check(int'(value) == updates_before + 1, $sformatf(
          "stale count %0d, expected %0d", value, updates_before + 1));

    // Stop a waiting start
    $display("step: stop cancels a waiting start");
    start_channel(40, 3000, 48'sh0123_4567, 1, 115, 0);
    repeat (300) @(negedge clk);
    mch[40].state = 0;
    exp_shadow[40].push_back('{kind: SH_STOP, seq: 8'd1, gen: GEN_W'(mch[40].gen), default: '0});
    command(40, OP_STOP);
    repeat (300) @(negedge clk);
    drain("stop of waiting start");
    expect_status(40, 1'b0, OP_STOP, 1, "stop served at once");
    mch[40].served_seq = 1;
    expect_served(40, 1'b1, "stop served without an update");
    send_dump(make_dump(40, t, 20000, 0.0, 0.0));
    drain("dump after stop");
    command(40, OP_RETUNE);
    expect_status(40, 1'b0, OP_RETUNE, 2, "retune after stop rejected");
    expect_served(40, 1'b0, "rejected command clears the served update");

    // Refuse a late start
    $display("step: refused start");
    start_channel(41, BASE_BLOCK + 1, 48'sh0123_4567, 1, 115, 0, 0, 0, 0, 1'b0);
    repeat (300) @(negedge clk);
    expect_status(41, 1'b0, OP_START, 3, "start refused");
    expect_served(41, 1'b0, "refused start reports no update");
    start_channel(42, 5000, 48'sh0123_4567, 3, 1540, 0, 0, 0, 0, 1'b0);
    repeat (300) @(negedge clk);
    expect_status(42, 1'b0, OP_START, 3, "start on band 3 refused");

    // Flagged dump and late update
    $display("step: flagged dump and late update");
    send_dump(make_dump(5, t, 20000, 0.02, 0.0));
    t += 40920;
    drain("update before flagged");
    d = make_dump(5, t, 20000, 0.02, 0.0);
    d.flags.overrun = 1'b1;
    send_dump(d);
    t += 40920;
    drain("flagged dump");
    shadow_hold = 1'b1;
    send_dump(make_dump(5, t, 20000, 0.03, 0.0), 1'b1);
    t += 40920;
    wait (shadow.valid);
    restore_round(5 % 8);
    repeat (20) @(negedge clk);
    shadow_hold = 1'b0;
    drain("late update");
    check(late_irqs == 1, $sformatf("late interrupt count %0d", late_irqs));
    loop_read(int'(REG_LOOP_BASE) + 'h28, value);
    check(value == 32'd1, $sformatf("late count %0d", value));

    // Raise ready with the restore at the end of a snapshot of the channel's round, as the
    // scheduler does, so only the withheld offer keeps the late entry from being taken
    $display("step: late update at the end of its round's snapshot");
    shadow_hold = 1'b1;
    @(negedge clk);
    round.round = ROUND_W'(5 % 8);
    send_dump(make_dump(5, t, 20000, 0.03, 0.0), 1'b1);
    t += 40920;
    wait (u_loop.u_engine.state == E_SHADOW);
    @(negedge clk);
    check(!shadow.valid, "entry withheld in the snapshot of its round");
    @(posedge clk);
    shadow_hold = 1'b0;
    restore_round(5 % 8);
    drain("late update at the end of a snapshot");
    check(late_irqs == 2, $sformatf("late interrupt count %0d", late_irqs));

    // Offer across the snapshot of another round, which keeps the entry in time
    $display("step: update across another round's snapshot");
    shadow_hold = 1'b1;
    @(negedge clk);
    round.round = ROUND_W'(4);
    send_dump(make_dump(5, t, 20000, 0.03, 0.0));
    t += 40920;
    wait (u_loop.u_engine.state == E_SHADOW);
    @(negedge clk);
    check(shadow.valid, "entry offered in the snapshot of another round");
    @(posedge clk);
    shadow_hold = 1'b0;
    restore_round(4);
    drain("update across another snapshot");
    check(late_irqs == 2, $sformatf("late interrupt count %0d", late_irqs));
    loop_read(int'(REG_LOOP_BASE) + 'h28, value);
    check(value == 32'd2, $sformatf("late count %0d", value));
    send_dump(make_dump(5, t, 20000, 0.03, 0.0));
    t += 40920;
    drain("update after late");
    lock_read(page(5, 'h18C), value);
    check(int'(value[15:0]) == mlk[5].updates && int'(value[23:16]) == mlk[5].lates, $sformatf(
          "lock counts 0x%08x, expected updates %0d lates %0d", value, mlk[5].updates, mlk[5].lates
          ));
    lock_read(page(5, 'h180), value);
    check(value[15:0] == mlk[5].newer.cn0, $sformatf(
          "CN0 register %0d, expected %0d", value, mlk[5].newer.cn0));
    lock_read(page(5, 'h180), value, 1'b0);
    lock_read(page(5, 'h198), value, 1'b1);

    // Query drained blocks
    $display("step: done block");
    @(negedge clk);
    round.block = BLOCK_NUM_W'(BASE_BLOCK + 1);
    repeat (50) @(negedge clk);
    check(query.done_valid && (query.done_block == BLOCK_NUM_W'(BASE_BLOCK)), $sformatf(
          "done block %0d valid %0d", query.done_block, query.done_valid));

    // Detect and clear a slip
    $display("step: slip flag");
    start_channel(12, 6000, 48'sh0A3D_70A3_D70A, 0, 1540, 0);
    repeat (300) @(negedge clk);
    t = 6000 * 4092 + 11;
    for (int k = 0; k < 4; k++) begin
      send_dump(make_dump(12, t, 30000, 0.01, 0.0));
      t += 40920;
    end
    drain("slip setup");
    check(mlk[12].newer.phase_lock, "channel 12 in phase lock before the jump");
    send_dump(make_dump(12, t, 30000, 0.32, 0.0));
    t += 40920;
    send_dump(make_dump(12, t, 30000, 0.32, 0.0));
    t += 40920;
    drain("phase jump");
    check(mlk[12].slips != 0, "model sees the slip");
    check(mlk[12].older_slips != mlk[12].reported, "the first answer after the jump has a slip");
    check_query(12, t - 40920 - 1, "older result after the slip");
    check_query(12, t, "newest result with the slip");
    send_dump(make_dump(12, t, 30000, 0.32, 0.0));
    t += 40920;
    drain("after the slip query");
    check_query(12, t, "slip flag cleared by the query");
    lock_read(page(12, 'h184), value);
    check(
        value[3:0] == {1'b1, mlk[12].newer_slips != mlk[12].reported, mlk[12].newer.code_lock,
                         mlk[12].newer.phase_lock},
        $sformatf("LOCK register 0x%08x", value));
    lock_read(page(12, 'h188), value);
    check(value[15:0] == mlk[12].newer.pli, $sformatf("PLI register %0d", value));
    lock_read(page(12, 'h190), value);
    check(value == mlk[12].newer.boundary_time[31:0], "TIME_LO register");
    send_dump(make_dump(12, (64'd1 << 32) + t, 30000, 0.32, 0.0));
    drain("dump past 2^32 samples");
    lock_read(page(12, 'h194), value);
    check(value == 32'd0, $sformatf("TIME_HI keeps the half latched by TIME_LO (%0d)", value));
    lock_read(page(12, 'h190), value);
    check(value == mlk[12].newer.boundary_time[31:0], "TIME_LO of the newer result");
    lock_read(page(12, 'h194), value);
    check(value == 32'd1, $sformatf("TIME_HI of the newer result (%0d)", value));
    t = (64'd1 << 32) + t + 40920;
    $display("  channel 12: C/N0 %0.2f dB-Hz, pli %0d, slips %0d",
             real'(mlk[12].newer.cn0) / 256.0, int'(mlk[12].newer.pli), mlk[12].slips);

    // Hold the record buffer
    $display("step: record buffer held by the host");
    chan_rec_en[12] = 1'b1;
    loop_write(page(12, 'h148), 32'd1);
    record_stall = 1'b1;
    send_dump(make_dump(12, t, 30000, 0.32, 0.0));
    t += 40920;
    send_dump(make_dump(12, t, 30000, 0.32, 0.0));
    t += 40920;

    repeat (600) @(negedge clk);
    record_stall = 1'b0;
    check(exp_record[12].size() == 2, "records wait while the host is busy");
    drain("record stall");
    loop_write(int'(REG_LOOP_BASE) + 'h2C, 32'd0, 1'b1);
    chan_rec_en[12] = 1'b0;
    loop_write(page(12, 'h148), 32'd0);

    // Random traffic over many channels
    $display("step: random traffic");
    shadow_random = 1'b1;
    for (int c = 64; c < 88; c++) begin
      chan_rec_en[c] = ($urandom_range(0, 1) == 1);
      loop_write(page(c, 'h148), {31'd0, chan_rec_en[c]});
      start_channel(c, 7000, 48'sh0A3D_70A3_D70A + 48'sd6878000 * ($urandom_range(0, 8000) - 4000),
                    (c % 2 == 0) ? 0 : 1, (c % 2 == 0) ? 1540 : 115, $urandom_range(0, 1),
                    $urandom_range(0, 4091), {$urandom(), 16'(c)}, $urandom_range(0, 100));
    end
    repeat (2000) @(negedge clk);
    drain("random starts");
    t = 7000 * 4092;
    for (int k = 0; k < 400; k++) begin
      automatic int c = 64 + $urandom_range(0, 23);
      automatic int action = $urandom_range(0, 19);
      if ((action == 0) && (exp_shadow[c].size() == 0) && (mch[c].pending_op == 0)) begin
        mch[c].pending_op = OP_RETUNE;
        mch[c].pending_fcw =
            sext48(48'sh0A3D_70A3_D70A + 48'sd6878000 * ($urandom_range(0, 8000) - 4000));
        loop_write(page(c, 'h110), mch[c].pending_fcw[31:0]);
        loop_write(page(c, 'h114), {16'd0, mch[c].pending_fcw[47:32]});
        command(c, OP_RETUNE);
      end else if ((action == 1) && (exp_shadow[c].size() == 0) && (mch[c].pending_op == 0)) begin
        mch[c].pending_op = OP_PROFILE;
        mch[c].pending_profile = $urandom_range(0, 1);
        loop_write(page(c, 'h118), {
                   5'd0, 3'(mch[c].pending_profile), 6'd0, 2'(mch[c].band), 4'd0, 12'(mch[c].div)});
        command(c, OP_PROFILE);
      end else begin
        d = make_dump(
            c,
            t + c,
            $urandom_range(
                300, 60000
            ),
            real'($urandom_range(
                0, 999
            )) / 1000.0,
            (real'($urandom_range(
                0, 600)) - 300.0) / 1000.0
        );
        if (action == 2) d.flags.discontinuity = 1'b1;
        if (action == 3) d.flags.start = 1'b1;
        send_dump(d);
      end
      if (k % 8 == 7) t += 4092;
      repeat ($urandom_range(0, 60)) @(negedge clk);
    end
    drain("random traffic", 200000);
    shadow_random = 1'b0;
    for (int c = 64; c < 88; c++) begin
      check_query(c, t + 200, $sformatf("random channel %0d newest", c));
      check_query(c, t - 4092 * 8, $sformatf("random channel %0d earlier", c));
    end

    // Fill the queue at once
    $display("step: full queue from 16 slices");
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int r = 0; r < 3; r++) begin
        start_channel(8 * s + r, 5000, 48'sh0A3D_70A3_D70A + 48'sd6878000 * (100 * s - 700), 0,
                      1540, 0);
      end
    end
    repeat (300) @(negedge clk);
    drain("starts");
    loop_read(int'(REG_LOOP_BASE) + 'h20, value);
    updates_before = int'(value);
    for (int r = 0; r < 3; r++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        send_dump(make_dump(8 * s + r, 5000 * 4092 + 10 * r + s, 10000 + 500 * s, 0.01 * s, 0.02));
      end
    end
    shadow_cycles.delete();
    drain("full queue", 100000);
    check(shadow_cycles.size() == 48, $sformatf("shadow entries %0d", shadow_cycles.size()));
    if (shadow_cycles.size() > 1) begin
      $display("result: %0d updates in %0d cycles, %0.1f cycles per update", shadow_cycles.size(),
               shadow_cycles[$] - shadow_cycles[0],
               real'(shadow_cycles[$] - shadow_cycles[0]) / real'(shadow_cycles.size() - 1));
      check(real'(shadow_cycles[$] - shadow_cycles[0]) / real'(shadow_cycles.size() - 1) <= 200.0,
            "cycles per update within the target of 200");
    end
    loop_read(int'(REG_LOOP_BASE) + 'h20, value);
    check(int'(value) == updates_before + 48, $sformatf(
          "updates %0d, expected %0d", value, updates_before + 48));
    loop_read(int'(REG_LOOP_BASE) + 'h34, value);
    check(value[5:0] == 6'd32, $sformatf("queue peak %0d", value[5:0]));
    loop_read(int'(REG_LOOP_BASE) + 'h30, value);
    $display("result: last update took %0d cycles in the engine", value[15:0]);
    check(value[15:0] <= 16'd200, "last update within the target");

    // Reset in traffic
    $display("step: core reset in mid-traffic");
    for (int s = 0; s < NUM_SLICES; s++) begin
      slice_q[s].push_back(make_dump(8 * s, 9000 * 4092, 20000, 0.1, 0.0));
    end
    repeat (40) @(negedge clk);
    check(shadow.valid || !u_loop.u_engine.idle, "engine busy when reset is asserted");

    // Assert reset with dumps waiting
    rst_n = 1'b0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      slice_q[s].push_back(make_dump(8 * s + 1, 9000 * 4092, 20000, 0.1, 0.0));
    end
    repeat (5) begin
      @(negedge clk);
      check(
          !rb_loop.ack && !shadow.valid && !lock.valid && !lock.ready && !records.valid[0] &&
            (&dump.valid) && !(|dump.ready),
          "no transfer accepted in reset");
    end

    // Clear the model
    for (int s = 0; s < NUM_SLICES; s++) slice_q[s].delete();
    for (int c = 0; c < NUM_CH; c++) begin
      mch[c] = '{default: 0};
      mlk[c] = '{default: 0};
      exp_shadow[c].delete();
      exp_record[c].delete();
      chan_rec_en[c] = 1'b0;
    end
    for (int p = 0; p < LOOP_PROFILES; p++) profiles[p] = '0;
    for (int b = 0; b < MAX_BANDS; b++) fcw_if_model[b] = 0;

    // Offer a request across the release
    rb_loop.req = 1'b1;
    rb_loop.we = 1'b0;
    rb_loop.addr = REG_ADDR_W'(page(5, 'h144));
    rst_n = 1'b1;
    @(negedge clk);
    rb_loop.req = 1'b0;
    repeat (5) @(negedge clk);
    check(rb_loop.ack == 1'b0, "request in reset is ignored");

    // Check the cleared state
    loop_read(page(5, 'h144), value);
    check(value == 32'd0, $sformatf("status after reset 0x%08x", value));
    loop_read(int'(REG_LOOP_BASE) + 'h20, value);
    check(value == 32'd0, "update count cleared by reset");
    lock_read(page(5, 'h180), value);
    check(value == 32'd0, "lock status cleared by reset");
    check_query(5, 64'd1 << 40, "query after reset");
    send_dump(make_dump(5, 9000 * 4092, 20000, 0.1, 0.0));
    drain("stale dump after reset");
    loop_read(int'(REG_LOOP_BASE) + 'h24, value);
    check(value == 32'd1, $sformatf("dump of a stopped channel dropped after reset (%0d)", value));

    // Write a command in a short reset
    @(negedge clk);
    round.block = BLOCK_NUM_W'(BASE_BLOCK + 3);
    repeat (3) @(negedge clk);
    rb_loop.req = 1'b1;
    rb_loop.we = 1'b1;
    rb_loop.wdata = 32'd1;
    rb_loop.addr = REG_ADDR_W'(page(5, 'h140));
    rst_n = 1'b0;
    @(negedge clk);
    rb_loop.req = 1'b0;
    rst_n = 1'b1;
    loop_write(page(5, 'h148), 32'd1);
    loop_read(page(5, 'h148), value);
    check(value == 32'd1, "access in the first cycles after a short reset");
    loop_read(page(5, 'h144), value);
    check(value == 32'd0, "command written in reset is lost");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) begin
      $fatal(1, "tb_loop failed");
    end
    $finish;
  end

endmodule
