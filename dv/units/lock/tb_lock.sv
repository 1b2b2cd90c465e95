// Lock engine synchronization testbench

// Waive lint for the model
// It keeps state in blocking assignments, starts from declared initial values, mixes integer widths
// and leaves the estimator inputs unchecked.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

module tb_lock;
  import bbp_pkg::*;

  parameter logic [63:0] SEED = 64'h10C4_5EED_0000_0001;
  parameter int unsigned NUM_SLICES = 4;
  localparam int unsigned NUM_CHANNELS = NUM_SLICES * CH_PER_SLICE;
  localparam longint unsigned WATCHDOG_CYCLES = 40_000_000;

  // Channel page offsets of the lock part
  localparam logic [19:0] O_UNLISTED = 20'h198;
  localparam logic [19:0] O_SYNC_CTRL = 20'h1A0;
  localparam logic [19:0] O_SYNC_PATTERN = 20'h1A4;
  localparam logic [19:0] O_SYNC_BIT = 20'h1A8;
  localparam logic [19:0] O_SYNC_SYM_WINDOW = 20'h1AC;
  localparam logic [19:0] O_SYNC_SYM_THRESH = 20'h1B0;
  localparam logic [19:0] O_SYNC_STATUS = 20'h1B4;
  localparam logic [19:0] O_SYM_EPOCH = 20'h1B8;
  localparam logic [19:0] O_SYM_INDEX = 20'h1BC;

  // Secondary codes, bit i is chip i
  localparam logic [31:0] NH10 = 32'b1010110000;
  localparam logic [31:0] NH20 = 32'b01110010101100100000;
  localparam logic [31:0] CS25 = 32'b0100110110101000000011100;

  // Random numbers from a fixed seed
  logic [63:0] rng_state = SEED;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  // Draw a biased bit
  // The probability is in parts per thousand.
  function automatic bit chance(int unsigned per_mille);
    return (rnd() % 1000) < per_mille;
  endfunction

  // Clock, reset and results
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("[%0d] FAIL: %s", cycle, message);
    end
  endfunction

  // Interfaces and the unit
  bbp_regbus_if rb ();
  bbp_lock_if lk ();
  bbp_lockq_if query ();

  bbp_lock #(
      .NUM_SLICES(NUM_SLICES)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .regs (rb),
      .lock (lk),
      .query(query)
  );

  // Channel settings and state
  typedef struct {
    bit          bit_en;
    bit          bit_source;
    bit          sym_en;
    bit          sym_source;
    int unsigned sym_length;
    logic [31:0] pattern;
    int unsigned bit_window;
    int unsigned bit_min;
    int unsigned bit_margin;
    int unsigned sym_window;
    int unsigned sym_min;
    int unsigned sym_margin;
  } settings_t;

  typedef struct {
    bit          prev_valid;
    bit          prev_sign;
    int unsigned prev_epoch;
    int unsigned histogram[BIT_BINS];
    int unsigned bit_count;
    bit          bit_sync;
    int unsigned bit_offset;
    int          sums[SYM_MAX_LEN];
    int unsigned scores[SYM_MAX_LEN];
    int unsigned sym_count;
    bit          sym_lock;
    int unsigned sym_offset;
    int unsigned sym_epoch;
    int unsigned sym_index;
  } model_t;

  settings_t settings[NUM_CHANNELS];
  model_t model[NUM_CHANNELS];
  longint unsigned next_time = 1000;

  // Rank a list
  // Ties go to the lowest index.
  function automatic void rank(input int unsigned values[SYM_MAX_LEN], input int unsigned count,
                               output int unsigned best, output int unsigned index,
                               output int unsigned second);
    best   = 0;
    index  = 0;
    second = 0;
    for (int k = 0; k < count; k++) begin
      if (values[k] > best || k == 0) begin
        best  = values[k];
        index = k;
      end
    end
    for (int k = 0; k < count; k++) begin
      if (k != index && values[k] > second) begin
        second = values[k];
      end
    end
  endfunction

  // Apply one full update
  function automatic void model_update(int unsigned channel, int unsigned epoch,
                                       int unsigned ovl_index, bit sign_p, bit sign_dp);
    settings_t cfg = settings[channel];
    model_t m = model[channel];
    bit bit_sign = cfg.bit_source ? sign_dp : sign_p;
    bit sym_sign = cfg.sym_source ? sign_dp : sign_p;
    int unsigned length = cfg.sym_length;
    int unsigned values[SYM_MAX_LEN];
    int unsigned best;
    int unsigned index;
    int unsigned second;

    // Bit synchronization
    if (!cfg.bit_en) begin
      foreach (m.histogram[j]) m.histogram[j] = 0;
      m.bit_count  = 0;
      m.bit_sync   = 0;
      m.bit_offset = 0;
    end else if (m.prev_valid && epoch == m.prev_epoch + 1) begin
      int unsigned bin = epoch % 20;
      if (bit_sign != m.prev_sign && m.histogram[bin] < 127) begin
        m.histogram[bin]++;
      end
      m.bit_count++;
      if (m.bit_count >= ((cfg.bit_window == 0) ? 1 : cfg.bit_window)) begin
        foreach (values[k]) values[k] = (k < BIT_BINS) ? m.histogram[k] : 0;
        rank(values, BIT_BINS, best, index, second);
        m.bit_sync   = (best >= cfg.bit_min) && (best - second >= cfg.bit_margin);
        m.bit_offset = index;
        foreach (m.histogram[j]) m.histogram[j] = 0;
        m.bit_count = 0;
      end
    end
    m.prev_valid = 1;
    m.prev_sign  = bit_sign;
    m.prev_epoch = epoch;

    // Symbol synchronization
    if (!cfg.sym_en) begin
      foreach (m.sums[k]) m.sums[k] = 0;
      foreach (m.scores[k]) m.scores[k] = 0;
      m.sym_count  = 0;
      m.sym_lock   = 0;
      m.sym_offset = 0;
    end else begin
      int unsigned x = (ovl_index == 0) ? length - 1 : ovl_index - 1;
      bit raw = sym_sign ^ cfg.pattern[x];
      int unsigned last = length - 1 - x;
      for (int k = 0; k < length; k++) begin
        if (raw == cfg.pattern[(x+k)%length]) begin
          if (m.sums[k] < 63) m.sums[k]++;
        end else begin
          if (m.sums[k] > -63) m.sums[k]--;
        end
      end
      m.scores[last] += (m.sums[last] < 0) ? -m.sums[last] : m.sums[last];
      if (m.scores[last] > 2047) m.scores[last] = 2047;
      m.sums[last] = 0;
      m.sym_count++;
      if (m.sym_count >= ((cfg.sym_window == 0) ? 1 : cfg.sym_window)) begin
        foreach (values[k]) values[k] = m.scores[k];
        rank(values, length, best, index, second);
        m.sym_lock   = (best >= cfg.sym_min) && (best - second >= cfg.sym_margin);
        m.sym_offset = index;
        m.sym_epoch  = epoch;
        m.sym_index  = (ovl_index + index) % length;
        foreach (m.sums[k]) m.sums[k] = 0;
        foreach (m.scores[k]) m.scores[k] = 0;
        m.sym_count = 0;
      end
    end
    model[channel] = m;
  endfunction

  function automatic void model_clear(int unsigned channel);
    model_t m;
    m.prev_valid = 0;
    m.prev_sign  = 0;
    m.prev_epoch = 0;
    foreach (m.histogram[j]) m.histogram[j] = 0;
    m.bit_count  = 0;
    m.bit_sync   = 0;
    m.bit_offset = 0;
    foreach (m.sums[k]) m.sums[k] = 0;
    foreach (m.scores[k]) m.scores[k] = 0;
    m.sym_count = 0;
    m.sym_lock = 0;
    m.sym_offset = 0;
    m.sym_epoch = 0;
    m.sym_index = 0;
    model[channel] = m;
  endfunction

  // Register access
  task automatic bus_access(input bit we, input logic [19:0] addr, input logic [31:0] wdata,
                            input logic [3:0] wstrb, output logic [31:0] rdata, output bit err);
    int unsigned waited = 0;
    @(posedge clk);
    rb.req <= 1'b1;
    rb.we <= we;
    rb.addr <= addr;
    rb.wdata <= wdata;
    rb.wstrb <= wstrb;
    @(posedge clk);
    rb.req <= 1'b0;
    do begin
      @(posedge clk);
      waited++;
    end while (!rb.ack && waited < 100);
    check(rb.ack == 1'b1, $sformatf("0x%05h acknowledged after %0d cycles", addr, waited));
    rdata = rb.rdata;
    err   = rb.err;
  endtask

  function automatic logic [19:0] page(int unsigned channel, logic [19:0] offset);
    return 20'h1_0000 + 20'(512 * channel) + offset;
  endfunction

  task automatic reg_write(int unsigned channel, logic [19:0] offset, logic [31:0] data);
    logic [31:0] unused;
    bit err;
    bus_access(1'b1, page(channel, offset), data, 4'hF, unused, err);
    check(!err, $sformatf("write of channel %0d offset 0x%03h accepted", channel, offset));
  endtask

  task automatic reg_read(int unsigned channel, logic [19:0] offset, output logic [31:0] data);
    bit err;
    bus_access(1'b0, page(channel, offset), '0, 4'hF, data, err);
    check(!err, $sformatf("read of channel %0d offset 0x%03h accepted", channel, offset));
  endtask

  // Write a channel's settings
  task automatic apply_settings(int unsigned channel);
    settings_t cfg = settings[channel];
    reg_write(channel, O_SYNC_PATTERN, cfg.pattern);
    reg_write(channel, O_SYNC_BIT, {
              1'b0, 7'(cfg.bit_margin), 1'b0, 7'(cfg.bit_min), 5'd0, 11'(cfg.bit_window)});
    reg_write(channel, O_SYNC_SYM_WINDOW, 32'(cfg.sym_window));
    reg_write(channel, O_SYNC_SYM_THRESH, {5'd0, 11'(cfg.sym_margin), 5'd0, 11'(cfg.sym_min)});
    reg_write(
        channel, O_SYNC_CTRL, {
        19'd0, 5'(cfg.sym_length - 1), 4'd0, cfg.sym_source, cfg.sym_en, cfg.bit_source, cfg.bit_en
        });
  endtask

  // Send one update
  task automatic send_update(int unsigned channel, int unsigned epoch, int unsigned ovl_index,
                             bit sign_p, bit sign_dp);
    @(posedge clk);
    lk.valid <= 1'b1;
    lk.clear <= 1'b0;
    lk.channel <= CHAN_W'(channel);
    lk.boundary_time <= next_time;
    lk.phase <= 16'(rnd());
    lk.dphase <= 16'(rnd());
    lk.dphase_valid <= 1'b1;
    lk.mag_prompt <= 36'(rnd());
    lk.mag_noise <= 36'(rnd());
    lk.late <= 1'b0;
    lk.epoch <= epoch;
    lk.ovl_index <= OVL_W'(ovl_index);
    lk.sign_p <= sign_p;
    lk.sign_dp <= sign_dp;
    do @(posedge clk); while (!lk.ready);
    lk.valid <= 1'b0;
    next_time += 4092;
    model_update(channel, epoch, ovl_index, sign_p, sign_dp);
  endtask

  task automatic send_clear(int unsigned channel);
    @(posedge clk);
    lk.valid   <= 1'b1;
    lk.clear   <= 1'b1;
    lk.channel <= CHAN_W'(channel);
    do @(posedge clk); while (!lk.ready);
    lk.valid <= 1'b0;
    lk.clear <= 1'b0;
    model_clear(channel);
  endtask

  // Query the newest result
  task automatic query_newest(int unsigned channel, output lock_state_t state);
    @(posedge clk);
    while (!lk.ready) @(posedge clk);
    query.req <= 1'b1;
    query.channel <= CHAN_W'(channel);
    query.time_index <= '1;
    do @(posedge clk); while (!query.ack);
    state = query.state;
    query.req <= 1'b0;
    @(posedge clk);
  endtask

  // Compare the channel view
  task automatic compare(int unsigned channel, string what);
    lock_state_t state;
    logic [31:0] status;
    logic [31:0] epoch;
    logic [31:0] index;
    model_t m = model[channel];

    // Let the last update land
    @(posedge clk);
    while (!lk.ready) @(posedge clk);
    query_newest(channel, state);
    check(state.bit_sync == m.bit_sync && state.bit_offset == m.bit_offset, $sformatf(
          "%s: bit sync %0d offset %0d, model %0d offset %0d",
          what,
          state.bit_sync,
          state.bit_offset,
          m.bit_sync,
          m.bit_offset
          ));
    check(state.sym_lock == m.sym_lock && state.sym_offset == m.sym_offset, $sformatf(
          "%s: symbol lock %0d offset %0d, model %0d offset %0d",
          what,
          state.sym_lock,
          state.sym_offset,
          m.sym_lock,
          m.sym_offset
          ));
    reg_read(channel, O_SYNC_STATUS, status);
    check(status == {11'd0, 5'(m.sym_offset), 3'd0, 5'(m.bit_offset), 6'd0, m.sym_lock, m.bit_sync},
          $sformatf("%s: SYNC_STATUS 0x%08h", what, status));
    reg_read(channel, O_SYM_EPOCH, epoch);
    reg_read(channel, O_SYM_INDEX, index);
    check(epoch == m.sym_epoch && index == m.sym_index, $sformatf(
          "%s: SYM_EPOCH %0d SYM_INDEX %0d, model %0d %0d",
          what,
          epoch,
          index,
          m.sym_epoch,
          m.sym_index
          ));
  endtask

  // Find a 20 ms bit edge
  task automatic test_bit_sync();
    int unsigned channel = 3;
    int unsigned truth = 7;
    int unsigned epoch = 1;
    bit data = 1'b0;
    lock_state_t state;
    $display("bit sync: channel %0d, bit edges at epoch mod 20 = %0d", channel, truth);
    settings[channel] = '{
        bit_en: 1,
        bit_source: 0,
        sym_en: 0,
        sym_source: 0,
        sym_length: 1,
        pattern: 0,
        bit_window: 1000,
        bit_min: 15,
        bit_margin: 8,
        sym_window: 0,
        sym_min: 0,
        sym_margin: 0
    };
    send_clear(channel);
    apply_settings(channel);

    // Noisy bits with gaps
    for (int n = 0; n < 4200; n++) begin
      if (epoch % 20 == truth) data = 1'(rnd());
      if (n % 700 == 350) epoch += 1 + rnd() % 3;
      send_update(channel, epoch, 0, data ^ chance(30), 1'(rnd()));
      if (n % 500 == 499) compare(channel, $sformatf("bit sync after %0d updates", n + 1));
      epoch++;
    end
    query_newest(channel, state);
    check(state.bit_sync && state.bit_offset == truth, $sformatf(
          "bit sync found edge %0d (sync %0d), truth %0d", state.bit_offset, state.bit_sync, truth
          ));

    // Lose sync without edges
    $display("bit sync: random signs until sync is lost");
    for (int n = 0; n < 2100; n++) begin
      send_update(channel, epoch, 0, 1'(rnd()), 1'(rnd()));
      epoch++;
    end
    compare(channel, "bit sync on random signs");
    query_newest(channel, state);
    check(!state.bit_sync, "bit sync lost on random signs");

    // Disable and check cleared
    settings[channel].bit_en = 0;
    apply_settings(channel);
    send_update(channel, epoch, 0, 1'b0, 1'b0);
    compare(channel, "bit sync disabled");
  endtask

  // Find and align an overlay
  task automatic test_symbol(int unsigned channel, string name, logic [31:0] pattern,
                             int unsigned length, bit data_source, bit with_data,
                             int unsigned window, int unsigned min_score, int unsigned margin,
                             int unsigned error_per_mille);
    int unsigned truth = rnd() % length;
    int unsigned replica = rnd() % length;
    int unsigned epoch = 0;
    bit data = 1'b0;
    int unsigned target_epoch;
    int unsigned target_index;
    logic [31:0] status;
    logic [31:0] sym_epoch;
    logic [31:0] sym_index;
    lock_state_t state;
    $display("symbol sync: %s on channel %0d, length %0d, replica index %0d, offset %0d", name,
             channel, length, replica, truth);
    settings[channel] = '{
        bit_en: 0,
        bit_source: 0,
        sym_en: 1,
        sym_source: data_source,
        sym_length: length,
        pattern: pattern,
        bit_window: 0,
        bit_min: 0,
        bit_margin: 0,
        sym_window: window,
        sym_min: min_score,
        sym_margin: margin
    };
    send_clear(channel);
    apply_settings(channel);

    // Integrate with the overlay
    for (int n = 0; n < 6 * window; n++) begin
      int unsigned signal = (replica + truth) % length;
      bit sign;
      if (with_data && signal == 0) data = 1'(rnd());
      sign = data ^ pattern[signal] ^ pattern[replica] ^ chance(error_per_mille);
      epoch++;
      replica = (replica + 1) % length;
      send_update(channel, epoch, replica, data_source ? 1'(rnd()) : sign,
                  data_source ? sign : 1'(rnd()));
      if (n % window == window - 1)
        compare(channel, $sformatf("%s after %0d updates", name, n + 1));
    end
    query_newest(channel, state);
    check(state.sym_lock && state.sym_offset == truth, $sformatf(
          "%s found offset %0d (lock %0d), truth %0d", name, state.sym_offset, state.sym_lock, truth
          ));

    // Check the hand-off index
    reg_read(channel, O_SYNC_STATUS, status);
    reg_read(channel, O_SYM_EPOCH, sym_epoch);
    reg_read(channel, O_SYM_INDEX, sym_index);
    target_epoch = epoch + 5;
    target_index = (sym_index + target_epoch - sym_epoch) % length;
    check(target_index == (replica + 5 + truth) % length, $sformatf(
          "%s hand-off index %0d at epoch %0d, signal index %0d",
          name,
          target_index,
          target_epoch,
          (replica + 5 + truth) % length
          ));

    // Apply the secondary index
    for (int n = 0; n < 2 * window + 5; n++) begin
      int unsigned signal = (replica + truth) % length;
      bit sign;
      if (with_data && signal == 0) data = 1'(rnd());
      sign = data ^ pattern[signal] ^ pattern[replica] ^ chance(error_per_mille);
      epoch++;
      if (epoch == target_epoch) begin
        replica = target_index;
        truth   = 0;
      end else begin
        replica = (replica + 1) % length;
      end
      send_update(channel, epoch, replica, data_source ? 1'(rnd()) : sign,
                  data_source ? sign : 1'(rnd()));
    end
    compare(channel, $sformatf("%s after alignment", name));
    query_newest(channel, state);
    check(state.sym_lock && state.sym_offset == 0, $sformatf(
          "%s aligned offset %0d lock %0d", name, state.sym_offset, state.sym_lock));

    // Lose the lock on random signs
    for (int n = 0; n < 2 * window; n++) begin
      epoch++;
      replica = (replica + 1) % length;
      send_update(channel, epoch, replica, 1'(rnd()), 1'(rnd()));
    end
    compare(channel, $sformatf("%s on random signs", name));
    query_newest(channel, state);
    check(!state.sym_lock, $sformatf("%s lock kept on random signs", name));

    // Disable the search
    settings[channel].sym_en = 0;
    apply_settings(channel);
    epoch++;
    send_update(channel, epoch, (replica + 1) % length, 1'b0, 1'b0);
    compare(channel, $sformatf("%s disabled", name));
  endtask

  // Check settings and strobes
  task automatic test_registers();
    logic [31:0] data;
    bit err;
    $display("registers: read back, partial writes, unlisted offsets");
    reg_write(5, O_SYNC_PATTERN, 32'hA5C3_0F96);
    reg_read(5, O_SYNC_PATTERN, data);
    check(data == 32'hA5C3_0F96, $sformatf("SYNC_PATTERN reads 0x%08h", data));
    reg_write(5, O_SYNC_BIT, 32'hFFFF_FFFF);
    reg_read(5, O_SYNC_BIT, data);
    check(data == 32'h7F7F_07FF, $sformatf("SYNC_BIT reads 0x%08h", data));
    reg_write(5, O_SYNC_SYM_WINDOW, 32'hFFFF_FFFF);
    reg_read(5, O_SYNC_SYM_WINDOW, data);
    check(data == 32'h0000_07FF, $sformatf("SYNC_SYM_WINDOW reads 0x%08h", data));
    reg_write(5, O_SYNC_SYM_THRESH, 32'hFFFF_FFFF);
    reg_read(5, O_SYNC_SYM_THRESH, data);
    check(data == 32'h07FF_07FF, $sformatf("SYNC_SYM_THRESH reads 0x%08h", data));
    reg_write(5, O_SYNC_CTRL, 32'hFFFF_FFFF);
    reg_read(5, O_SYNC_CTRL, data);
    check(data == 32'h0000_1F0F, $sformatf("SYNC_CTRL reads 0x%08h", data));
    reg_read(6, O_SYNC_CTRL, data);
    check(data[0] == 1'b0 && data[2] == 1'b0, "enables of another channel stay 0 after reset");
    reg_write(5, O_SYNC_CTRL, 32'h0);

    bus_access(1'b1, page(5, O_SYNC_PATTERN), 32'h1234_5678, 4'h3, data, err);
    check(err, "partial write answers SLVERR");
    reg_read(5, O_SYNC_PATTERN, data);
    check(data == 32'hA5C3_0F96, "partial write changes nothing");
    bus_access(1'b1, page(5, O_SYNC_STATUS), 32'h1, 4'hF, data, err);
    check(err, "write to SYNC_STATUS answers SLVERR");
    bus_access(1'b0, page(5, O_UNLISTED), '0, 4'hF, data, err);
    check(err, "unlisted offset 0x198 answers SLVERR");
    bus_access(1'b0, page(NUM_CHANNELS, O_SYNC_CTRL), '0, 4'hF, data, err);
    check(err, "channel beyond the build answers SLVERR");
    reg_read(5, O_SYNC_STATUS, data);
    check(data == '0, "SYNC_STATUS of a channel not started reads 0");
  endtask

  // Drained blocks against updates
  task automatic test_done_handover();
    int unsigned delay;
    int unsigned worst = 0;
    $display("done hand-over: idle engine, update in progress, updates back to back");
    @(posedge clk);
    lk.done_valid <= 1'b1;
    lk.done_block <= 32'd100;
    @(posedge clk);
    @(posedge clk);
    check(query.done_valid && query.done_block == 32'd100,
          "an idle engine passes the block on in the next cycle");

    // Raise a block mid-update
    fork
      send_update(0, 1, 0, 1'b0, 1'b0);
      begin
        repeat (4) @(posedge clk);
        lk.done_block <= 32'd101;
        delay = 0;
        do begin
          @(posedge clk);
          delay++;
          check(query.done_block != 32'd101 || lk.ready,
                "the block waits for the update in progress");
        end while (query.done_block != 32'd101 && delay < 200);
        check(delay <= 24, $sformatf("block passed on %0d cycles after it arrived", delay));
      end
    join

    // Hold valid and move the block
    fork
      begin
        for (int n = 0; n < 40; n++) begin
          @(posedge clk);
          lk.valid   <= 1'b1;
          lk.clear   <= 1'b0;
          lk.channel <= CHAN_W'(1);
          lk.epoch   <= 32'(n);
          do @(posedge clk); while (!lk.ready);
        end
        lk.valid <= 1'b0;
      end
      begin
        for (int b = 0; b < 25; b++) begin
          repeat (37) @(posedge clk);
          lk.done_block <= 32'(200 + b);
          delay = 0;
          do begin
            @(posedge clk);
            delay++;
          end while (query.done_block != 32'(200 + b) && delay < 200);
          if (delay > worst) worst = delay;
        end
      end
    join
    check(worst <= 24, $sformatf("back to back, longest hand-over %0d cycles", worst));
    $display("done hand-over: longest delay under continuous updates %0d cycles", worst);
  endtask

  // Run the tests
  initial begin
    rb.req = 1'b0;
    rb.we = 1'b0;
    rb.addr = '0;
    rb.wdata = '0;
    rb.wstrb = '0;
    lk.valid = 1'b0;
    lk.clear = 1'b0;
    lk.channel = '0;
    lk.boundary_time = '0;
    lk.phase = '0;
    lk.dphase = '0;
    lk.dphase_valid = 1'b0;
    lk.mag_prompt = '0;
    lk.mag_noise = '0;
    lk.late = 1'b0;
    lk.epoch = '0;
    lk.ovl_index = '0;
    lk.sign_p = 1'b0;
    lk.sign_dp = 1'b0;
    lk.avg_shift = 4'd5;
    lk.cn0_offset = 16'sd7680;
    lk.cn0_threshold = 16'd0;
    lk.pli_threshold = 16'd4000;
    lk.slip_threshold = 16'd8000;
    lk.done_valid = 1'b0;
    lk.done_block = '0;
    query.req = 1'b0;
    query.channel = '0;
    query.time_index = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) model_clear(c);
    repeat (5) @(posedge clk);
    check(!lk.ready, "ready low in reset");
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    check(lk.ready, "ready high once reset ends");

    test_registers();
    test_bit_sync();
    test_symbol(9, "NH20 pilot", NH20, 20, 1'b0, 1'b0, 200, 120, 40, 100);
    test_symbol(17, "NH10 data", NH10, 10, 1'b1, 1'b1, 200, 120, 30, 50);
    test_symbol(25, "CS25 pilot", CS25, 25, 1'b0, 1'b0, 250, 150, 50, 100);
    test_symbol(30, "length 32", 32'hC0FF_EE15, 32, 1'b0, 1'b0, 320, 200, 60, 50);
    test_done_handover();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a run that hangs
  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $display("watchdog expired at cycle %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
