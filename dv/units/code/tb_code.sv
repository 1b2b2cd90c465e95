// Code store unit testbench

// Waive lint for the models
// They keep state in blocking assignments inside clocked processes and start from declared initial
// values.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module tb_code;
  import bbp_pkg::*;

  localparam int unsigned NUM_REQ = 17;
  localparam int unsigned PORTS = NUM_REQ + 1;
  localparam int unsigned SEED = 32'hC0DE_5702;
  localparam int unsigned HOT_WORDS = 4;

  localparam logic [19:0] STATUS = REG_CODE_CTRL_BASE + 20'h000;
  localparam logic [19:0] GRANTS = REG_CODE_CTRL_BASE + 20'h004;
  localparam logic [19:0] MAX_WAIT = REG_CODE_CTRL_BASE + 20'h008;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  bbp_regbus_if regs ();
  bbp_code_if #(.NUM_REQ(NUM_REQ)) fetch ();

  bbp_code #(
      .NUM_REQ(NUM_REQ)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .regs (regs),
      .fetch(fetch)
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

  // Behavioural memory
  logic [CODE_WORD_W-1:0] memory[CODE_SLOTS*SLOT_WORDS];
  logic [CODE_WORD_W-1:0] overwritten[CODE_SLOTS*SLOT_WORDS];
  longint last_write_grant[CODE_SLOTS*SLOT_WORDS];
  longint last_fetch_grant[CODE_SLOTS*SLOT_WORDS];
  int hot_address[HOT_WORDS];

  function automatic int random_address(input int hot_percent);
    if ($urandom_range(99, 0) < hot_percent) return hot_address[$urandom_range(HOT_WORDS-1, 0)];
    return $urandom_range(CODE_SLOTS - 1, 0) * SLOT_WORDS + $urandom_range(CODE_USED_WORDS - 1, 0);
  endfunction

  function automatic logic [19:0] window_addr(input int address);
    return REG_CODE_WIN_BASE + 20'((address / SLOT_WORDS) * 'h1000 + (address % SLOT_WORDS) * 4);
  endfunction

  // Tallies
  int fetches_checked = 0;
  int fetch_after_write = 0;
  int fetch_before_write = 0;
  int grants_m = 0;
  int max_wait_m = 0;
  int host_grants_m = 0;
  int host_max_wait_m = 0;
  int host_reads_checked = 0;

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

  // Check window accesses on ack
  bit host_pending = 1'b0;
  bit host_write;
  int host_address;
  logic [31:0] host_data;
  longint host_request_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_pending = 1'b0;
    end else begin
      if (regs.req && regs.addr[19] && (!regs.we || regs.wstrb == 4'hF) &&
          int'(regs.addr[17:12]) < CODE_SLOTS && int'(regs.addr[11:2]) < CODE_USED_WORDS &&
          !regs.addr[18]) begin
        host_pending = 1'b1;
        host_write = regs.we;
        host_address = int'(regs.addr[17:12]) * SLOT_WORDS + int'(regs.addr[11:2]);
        host_data = regs.wdata;
        host_request_cycle = cycle;
      end else if (regs.ack && host_pending) begin
        longint grant;
        host_pending = 1'b0;
        check(!regs.err, "window access without error");
        grant = host_write ? cycle - 2 : cycle - 3;
        check(grant > host_request_cycle, "window access granted after its request");
        if (int'(grant - host_request_cycle - 1) > host_max_wait_m) begin
          host_max_wait_m = int'(grant - host_request_cycle - 1);
        end
        check(grant - host_request_cycle - 1 < longint'(PORTS), $sformatf(
              "host wait %0d within %0d cycles", grant - host_request_cycle - 1, PORTS));
        host_grants_m++;
        if (host_write) begin
          overwritten[host_address] = memory[host_address];
          memory[host_address] = host_data;
          last_write_grant[host_address] = grant;
          if (grant - last_fetch_grant[host_address] <= 2 &&
              grant > last_fetch_grant[host_address]) begin
            fetch_before_write++;
          end
        end else begin
          check(regs.rdata == memory[host_address], $sformatf(
                "host read of word %0d: 0x%08h, model 0x%08h",
                host_address,
                regs.rdata,
                memory[host_address]
                ));
          host_reads_checked++;
        end
      end
    end
  end

  // Requesters: slices and acquisition
  int fetch_hot_percent = 0;
  int fetch_gap_max = 4;
  bit fetch_enable = 1'b0;
  int fetch_gap[NUM_REQ];
  longint fetch_start[NUM_REQ];
  int fetch_address[NUM_REQ];
  int bad_fetch_request = -1;

  typedef struct {
    longint due;
    longint grant;
    int address;
  } expected_read_t;

  expected_read_t expected_reads[NUM_REQ][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch.req <= '0;
      for (int r = 0; r < NUM_REQ; r++) begin
        expected_reads[r].delete();
        fetch_gap[r] = 0;
      end
    end else begin
      check($onehot0(fetch.gnt), "at most one grant per cycle");
      check((fetch.gnt & ~fetch.req) == '0, "grants only to requesters");
      for (int r = 0; r < NUM_REQ; r++) begin
        // Check returned words
        if (expected_reads[r].size() > 0 && expected_reads[r][0].due == cycle) begin
          expected_read_t item;
          item = expected_reads[r].pop_front();
          check(fetch.rvalid[r], $sformatf(
                "rvalid %0d cycles after grant for requester %0d", CODE_RD_LAT, r));
          if (item.address >= CODE_SLOTS * SLOT_WORDS ||
              item.address % SLOT_WORDS >= CODE_USED_WORDS) begin
            check(fetch.rdata == '0, "fetch outside the slot map returns zero");
          end else begin
            // Old word before a write
            // A fetch granted before a write returns the old word, even after the write's ack.
            logic [CODE_WORD_W-1:0] expected;
            expected = (item.grant < last_write_grant[item.address]) ?
                overwritten[item.address] : memory[item.address];
            check(fetch.rdata == expected, $sformatf(
                  "requester %0d word %0d: 0x%08h, model 0x%08h",
                  r,
                  item.address,
                  fetch.rdata,
                  expected
                  ));
            if (item.grant > last_write_grant[item.address] &&
                item.grant - last_write_grant[item.address] <= 2) begin
              fetch_after_write++;
            end
          end
          fetches_checked++;
        end else begin
          check(!fetch.rvalid[r], $sformatf("no unexpected rvalid for requester %0d", r));
        end

        // Record grants
        // The grant shows one cycle after the arbiter picks the request, and the RAM order and
        // MAX_WAIT follow the pick.
        if (fetch.req[r] && fetch.gnt[r]) begin
          expected_read_t item;
          longint picked;
          picked = cycle - 1;
          item.due = cycle + longint'(CODE_RD_LAT);
          item.grant = picked;
          item.address = fetch_address[r];
          expected_reads[r].push_back(item);
          check(picked >= fetch_start[r], $sformatf(
                "requester %0d granted after its request", r));
          check(picked - fetch_start[r] < longint'(PORTS), $sformatf(
                "requester %0d wait %0d within %0d cycles", r, picked - fetch_start[r], PORTS));
          if (int'(picked - fetch_start[r]) > max_wait_m) max_wait_m = int'(picked - fetch_start[r]);
          grants_m++;
          if (fetch_address[r] < CODE_SLOTS * SLOT_WORDS)
            last_fetch_grant[fetch_address[r]] = picked;
          fetch_gap[r] = $urandom_range(fetch_gap_max, 0);
        end

        // Raise the next request
        if (!fetch.req[r] || fetch.gnt[r]) begin
          if (fetch_enable && fetch_gap[r] == 0) begin
            if (bad_fetch_request == r) begin
              fetch_address[r]  = CODE_SLOTS * SLOT_WORDS + 5;
              bad_fetch_request = -1;
            end else begin
              fetch_address[r] = random_address(fetch_hot_percent);
            end
            fetch.req[r]  <= 1'b1;
            fetch.addr[r] <= CODE_ADDR_W'(fetch_address[r]);
            fetch_start[r] = cycle + 1;
          end else begin
            fetch.req[r] <= 1'b0;
            if (fetch_gap[r] > 0) fetch_gap[r]--;
          end
        end
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Host traffic through the window
  task automatic host_traffic(input int count, input int hot_percent);
    logic [31:0] value;
    for (int i = 0; i < count; i++) begin
      int address;
      address = random_address(hot_percent);
      if ($urandom_range(2, 0) != 0) begin
        reg_write(window_addr(address), $urandom);
      end else begin
        reg_read(window_addr(address), value);
        check(value == memory[address], $sformatf("window read of word %0d", address));
      end
    end
  endtask

  task automatic wait_quiet();
    fetch_enable = 1'b0;
    repeat (2 * PORTS + 8) @(negedge clk);
    for (int r = 0; r < NUM_REQ; r++) begin
      check(expected_reads[r].size() == 0, $sformatf("requester %0d has no read in flight", r));
    end
  endtask

  task automatic check_counters(input string phase);
    logic [31:0] value;
    int grants;
    int max_wait;
    grants   = grants_m + host_grants_m;
    max_wait = (max_wait_m > host_max_wait_m) ? max_wait_m : host_max_wait_m;
    reg_read(GRANTS, value);
    check(value == 32'(grants), $sformatf("%s: grants %0d, model %0d", phase, value, grants));
    reg_read(MAX_WAIT, value);
    check(value == 32'(max_wait), $sformatf("%s: max wait %0d, model %0d", phase, value, max_wait));
    $display("[%0d] %s: %0d grants, max wait %0d cycles, %0d fetches checked", cycle, phase,
             grants, max_wait, fetches_checked);
  endtask

  // Watchdog
  initial begin
    #20_000_000;
    $display("[%0d] FAIL watchdog expired", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  // Test sequence
  initial begin
    logic [31:0] value;
    bit err;
    void'($urandom(SEED));
    regs.req = 1'b0;
    regs.we = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    regs.wstrb = '0;
    for (int a = 0; a < CODE_SLOTS * SLOT_WORDS; a++) begin
      last_write_grant[a] = -100;
      last_fetch_grant[a] = -100;
    end
    for (int h = 0; h < HOT_WORDS; h++) begin
      hot_address[h] = $urandom_range(CODE_SLOTS - 1, 0) * SLOT_WORDS +
          $urandom_range(CODE_USED_WORDS - 1, 0);
    end
    repeat (8) @(negedge clk);
    rst_n = 1'b1;

    $display("[%0d] load: every used word of every slot through the window", cycle);
    for (int s = 0; s < CODE_SLOTS; s++) begin
      for (int w = 0; w < CODE_USED_WORDS; w++) begin
        reg_write(window_addr(s * SLOT_WORDS + w), $urandom);
      end
    end
    check(host_max_wait_m == 0, "an idle store grants the host at once");

    $display("[%0d] window: slot map limits and partial writes", cycle);
    reg_access(1'b1, REG_CODE_WIN_BASE + 20'(CODE_SLOTS * 'h1000), 32'h1, 4'hF, value, err);
    check(err, "slot beyond the store answers SLVERR");
    reg_access(1'b0, REG_CODE_WIN_BASE + 20'(CODE_USED_WORDS * 4), '0, 4'hF, value, err);
    check(err, "word beyond the slot map answers SLVERR");
    reg_access(1'b1, REG_CODE_WIN_BASE + 20'h10, 32'h1, 4'h1, value, err);
    check(err, "partial window write answers SLVERR");
    reg_access(1'b0, REG_CODE_CTRL_BASE + 20'h0F0, '0, 4'hF, value, err);
    check(err, "unmapped control register answers SLVERR");
    reg_read(STATUS, value);
    check(value == {8'd0, 8'(CODE_SLOTS), 8'(NUM_REQ), 8'd0}, "status after load");

    $display("[%0d] random: fetches from every requester with host writes and reads", cycle);
    fetch_gap_max = 6;
    fetch_enable  = 1'b1;
    host_traffic(3000, 0);
    wait_quiet();
    check_counters("random");

    $display("[%0d] saturated: every requester back to back", cycle);
    fetch_gap_max = 0;
    fetch_enable  = 1'b1;
    host_traffic(500, 0);
    wait_quiet();
    check_counters("saturated");
    check(max_wait_m == int'(PORTS) - 1, $sformatf("saturated wait reaches %0d", PORTS - 1));
    check(host_max_wait_m <= int'(PORTS) - 1, "host wait within the bound");

    $display("[%0d] collisions: host writes and fetches on the same words", cycle);
    fetch_gap_max = 3;
    fetch_hot_percent = 60;
    fetch_enable = 1'b1;
    host_traffic(3000, 90);
    wait_quiet();
    check(fetch_after_write > 0, $sformatf(
          "fetches granted just after a write (%0d)", fetch_after_write));
    check(fetch_before_write > 0, $sformatf(
          "fetches granted just before a write (%0d)", fetch_before_write));
    check_counters("collisions");

    $display("[%0d] counters: clear and address error", cycle);
    reg_write(GRANTS, '0);
    reg_write(MAX_WAIT, '0);
    grants_m = 0;
    max_wait_m = 0;
    host_grants_m = 0;
    host_max_wait_m = 0;
    bad_fetch_request = 3;
    fetch_gap_max = 4;
    fetch_hot_percent = 0;
    fetch_enable = 1'b1;
    repeat (40) @(negedge clk);
    wait_quiet();
    check_counters("cleared");
    reg_read(STATUS, value);
    check(value[0], "fetch outside the slot map sets the address error");
    reg_access(1'b1, STATUS, 32'h1, 4'h1, value, err);
    check(err, "partial control write answers SLVERR");
    reg_read(STATUS, value);
    check(value[0], "partial control write leaves the address error");
    reg_write(STATUS, 32'h1);
    reg_read(STATUS, value);
    check(!value[0], "address error cleared by writing one");

    $display("[%0d] reset: in the middle of traffic, then an access in the first cycle", cycle);
    fetch_enable = 1'b1;
    repeat (30) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      check(fetch.gnt == '0 && !regs.ack, "no grant and no ack in reset");
    end
    fetch_enable = 1'b0;
    rst_n = 1'b1;
    grants_m = 0;
    max_wait_m = 0;
    host_grants_m = 0;
    host_max_wait_m = 0;
    reg_read(GRANTS, value);
    check(value == 32'd0, "grant counter reads zero in the first cycle after reset");
    for (int i = 0; i < 200; i++) begin
      int address;
      address = random_address(0);
      reg_access(1'b0, window_addr(address), '0, 4'hF, value, err);
    end
    fetch_enable = 1'b1;
    host_traffic(300, 20);
    wait_quiet();
    check_counters("after reset");

    $display("[%0d] summary: %0d fetches, %0d host reads, %0d just after a write, %0d just before",
             cycle, fetches_checked, host_reads_checked, fetch_after_write, fetch_before_write);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_code failed");
    $finish;
  end

endmodule
