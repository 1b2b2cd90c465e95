// Lock results store and query testbench

// Waive lint for the bench
// It keeps its model in blocking assignments, starts from declared values and mixes integer widths.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

module tb_lock_query;
  import bbp_pkg::*;
  import bbp_lock_pkg::*;

  parameter logic [63:0] SEED = 64'h51A7_E0F5_0000_0003;
  parameter int unsigned NUM_SLICES = 2;
  parameter int unsigned QUERIES = 20_000;
  localparam int unsigned NUM_CH = NUM_SLICES * CH_PER_SLICE;
  localparam int unsigned CH_IDX_W = $clog2(NUM_CH);
  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;

  // Random numbers from a fixed seed
  logic [63:0] rng_state = SEED;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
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

  // Unit and its wiring
  bbp_lockq_if query ();

  logic                            pair_we = 1'b0;
  logic        [CH_IDX_W-1:0]      pair_waddr = '0;
  lock_pair_t                      pair_wdata = '0;
  logic                            clear = 1'b0;
  logic                            status_read = 1'b0;
  logic        [CH_IDX_W-1:0]      status_channel = '0;
  logic                            query_read;
  lock_tally_t                     status;
  logic        [  NUM_CH-1:0]      started;
  logic        [  NUM_CH-1:0][7:0] reported_slips;

  bbp_lock_query #(
      .NUM_SLICES(NUM_SLICES)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .query         (query),
      .pair_we       (pair_we),
      .pair_waddr    (pair_waddr),
      .pair_wdata    (pair_wdata),
      .clear         (clear),
      .status_read   (status_read),
      .status_channel(status_channel),
      .query_read    (query_read),
      .status        (status),
      .started       (started),
      .reported_slips(reported_slips)
  );

  // Kept results model
  lock_pair_t model_pair[NUM_CH];
  bit model_started[NUM_CH];
  logic [7:0] model_reported[NUM_CH];

  // Cluster times at a carry
  // Both halves of the 64-bit compare then decide some answers.
  function automatic logic [TIME_W-1:0] random_time();
    logic [31:0] high;
    logic [31:0] low;
    high = 32'(rnd() % 3);
    low  = 32'hFFFF_FFFE + 32'(rnd() % 4);
    return {high, low};
  endfunction

  function automatic lock_result_t random_result();
    lock_result_t result;
    result.valid = (rnd() % 5) != 0;
    result.slips = 8'(rnd() % 3);
    result.state.cn0 = 16'(rnd());
    result.state.pli = 16'(rnd());
    result.state.phase_lock = rnd() % 2;
    result.state.code_lock = rnd() % 2;
    result.state.bit_sync = rnd() % 2;
    result.state.bit_offset = 5'(rnd() % 20);
    result.state.sym_lock = rnd() % 2;
    result.state.sym_offset = 5'(rnd());
    result.state.slip = rnd() % 2;
    result.state.boundary_time = random_time();
    return result;
  endfunction

  function automatic lock_pair_t random_pair();
    lock_pair_t pair;
    pair.tally.updates = 16'(rnd());
    pair.tally.lates = 8'(rnd());
    pair.tally.slips = 8'(rnd());
    pair.tally.sym_epoch = EPOCH_W'(rnd());
    pair.tally.sym_index = OVL_W'(rnd());
    pair.tally.newest = random_result();
    pair.older = random_result();
    return pair;
  endfunction

  bit picked_any = 1'b0;
  bit picked_older = 1'b0;

  logic [7:0] picked_slips = '0;

  // Expected answer
  function automatic lock_state_t expected_answer(
      lock_pair_t pair, bit is_started, logic [7:0] reported, logic [TIME_W-1:0] time_index);
    lock_state_t answer;
    lock_result_t pick;
    bit found;
    answer = '0;
    found = 1'b0;
    picked_any = 1'b0;
    picked_older = 1'b0;
    if (is_started) begin
      if (pair.tally.newest.valid && (pair.tally.newest.state.boundary_time <= time_index)) begin
        pick  = pair.tally.newest;
        found = 1'b1;
      end else if (pair.older.valid && (pair.older.state.boundary_time <= time_index)) begin
        pick = pair.older;
        found = 1'b1;
        picked_older = 1'b1;
      end
    end
    if (found) begin
      picked_any = 1'b1;
      picked_slips = pick.slips;
      answer = pick.state;
      answer.slip = (pick.slips != reported);
    end
    return answer;
  endfunction

  // Query sequencer and traffic
  bit running = 1'b0;
  int unsigned fill_index = 0;
  bit in_flight = 1'b0;
  int unsigned flight_channel = 0;
  logic [TIME_W-1:0] flight_time = '0;
  int unsigned flight_age = 0;
  int unsigned gap = 0;
  int unsigned queries_done = 0;
  int unsigned answers_found = 0;
  int unsigned answers_slip = 0;
  int unsigned answers_older = 0;
  int unsigned answers_unstarted = 0;
  int unsigned write_pct = 25;
  int unsigned clear_pct = 10;
  int unsigned read_pct = 30;
  int unsigned race_pct = 0;
  bit queried_restarts_only = 1'b0;

  // Queried channel snapshot
  lock_pair_t snap_pair = '0;
  bit snap_started = 1'b0;
  logic [7:0] snap_reported = '0;
  bit restart_in_window = 1'b0;

  // Traffic on the queried channel
  localparam int unsigned RACE_WRITE = 0;
  localparam int unsigned RACE_RESTART = 1;
  localparam int unsigned RACE_READ = 2;
  localparam int unsigned RACE_KINDS = 3;
  localparam int unsigned RACE_CYCLES = LOCK_QUERY_LATENCY + 1;
  localparam int unsigned RACE_MIN_HITS = 100;
  int unsigned race_hits[RACE_KINDS][RACE_CYCLES];
  int unsigned restarts_kept = 0;
  int unsigned unstarted_restarts = 0;

  // Hold req through ack
  // The cycle in which req rises is query cycle 0, the store is read in cycle 1, and ack arrives in
  // cycle 4.
  always @(negedge clk) begin
    lock_state_t expected;
    int unsigned channel;
    bit restart;
    bit read;
    int unsigned kind;
    bit answered;
    answered = 1'b0;
    if (running) begin
      if (in_flight) begin
        flight_age++;
        if (flight_age == 1) begin
          snap_pair = model_pair[flight_channel];
          snap_started = model_started[flight_channel];
          snap_reported = model_reported[flight_channel];
        end

        // Check the answer
        if (query.ack) begin
          expected = expected_answer(snap_pair, snap_started, snap_reported, flight_time);
          if (picked_any && !restart_in_window) begin
            model_reported[flight_channel] = picked_slips;
          end
          if (restart_in_window) begin
            restarts_kept++;
            unstarted_restarts += !snap_started;
          end
          check(flight_age == LOCK_QUERY_LATENCY, $sformatf(
                "query of channel %0d answered %0d cycles after req, expected %0d",
                flight_channel,
                flight_age,
                LOCK_QUERY_LATENCY
                ));
          check(query.state == expected, $sformatf(
                "channel %0d at %0h: got cn0 %0h time %0h slip %b, expected cn0 %0h time %0h slip %b",
                flight_channel,
                flight_time,
                query.state.cn0,
                query.state.boundary_time,
                query.state.slip,
                expected.cn0,
                expected.boundary_time,
                expected.slip
                ));
          if (picked_any) begin
            answers_found++;
            answers_slip += expected.slip;
            answers_older += picked_older;
          end
          answers_unstarted += !snap_started;
          queries_done++;
          in_flight = 1'b0;
          answered = 1'b1;
          gap = rnd() % 4;
        end else if (flight_age > LOCK_QUERY_LATENCY) begin
          check(1'b0, $sformatf("query of channel %0d not answered", flight_channel));
          in_flight = 1'b0;
          query.req <= 1'b0;
        end
      end else if ((gap == 0) && (queries_done < QUERIES)) begin
        flight_channel = rnd() % NUM_CH;
        flight_time = random_time();
        flight_age = 0;
        in_flight = 1'b1;
        restart_in_window = 1'b0;
        query.req <= 1'b1;
        query.channel <= CHAN_W'(flight_channel);
        query.time_index <= flight_time;
      end else begin
        if (gap > 0) gap--;
        query.req <= 1'b0;
      end

      // Race traffic against a query
      pair_we <= 1'b0;
      clear   <= 1'b0;
      if ((rnd() % 100) < write_pct) begin
        channel = rnd() % NUM_CH;
        if ((in_flight || answered) && ((rnd() % 100) < race_pct)) channel = flight_channel;
        restart = (rnd() % 100) < clear_pct;
        if (queried_restarts_only && !((in_flight || answered) && (channel == flight_channel))) begin
          restart = 1'b0;
        end
        pair_we <= 1'b1;
        pair_waddr <= CH_IDX_W'(channel);
        pair_wdata <= random_pair();
        clear <= restart;
        if ((in_flight || answered) && (channel == flight_channel) && (flight_age < RACE_CYCLES)) begin
          kind = restart ? RACE_RESTART : RACE_WRITE;
          race_hits[kind][flight_age]++;
          if (restart && (flight_age >= 1) && (flight_age < LOCK_QUERY_LATENCY)) begin
            restart_in_window = 1'b1;
          end
        end
      end
      read = (rnd() % 100) < read_pct;
      status_read <= read;
      channel = rnd() % NUM_CH;
      if ((in_flight || answered) && ((rnd() % 100) < race_pct)) channel = flight_channel;
      status_channel <= CH_IDX_W'(channel);
      if (read && (in_flight || answered) && (channel == flight_channel) && (flight_age < RACE_CYCLES)) begin
        race_hits[RACE_READ][flight_age]++;
      end
    end else begin
      query.req <= 1'b0;
      pair_we <= 1'b0;
      clear <= 1'b0;
      status_read <= 1'b0;
      if (rst_n && (fill_index < NUM_CH)) begin
        pair_we <= 1'b1;
        pair_waddr <= CH_IDX_W'(fill_index);
        pair_wdata <= random_pair();
        fill_index++;
      end
    end
  end

  // Check reads and apply writes
  bit status_due = 1'b0;
  lock_tally_t status_expected;
  int unsigned status_channel_q = 0;
  int unsigned status_checked = 0;

  always @(posedge clk) begin
    if (rst_n && running) begin
      if (status_due) begin
        check(status == status_expected, $sformatf(
              "status of channel %0d: got %0d updates, expected %0d",
              status_channel_q,
              status.updates,
              status_expected.updates
              ));
        status_checked++;
      end
      status_due = status_read && !query_read;
      status_expected = model_pair[status_channel].tally;
      status_channel_q = status_channel;
      for (int c = 0; c < NUM_CH; c++) begin
        if (started[c] != model_started[c]) begin
          check(1'b0, $sformatf(
                "channel %0d started %b, expected %b", c, started[c], model_started[c]));
        end
        if (reported_slips[c] != model_reported[c]) begin
          check(1'b0, $sformatf(
                "channel %0d reported slips %0d, expected %0d",
                c,
                reported_slips[c],
                model_reported[c]
                ));
        end
      end
    end
    if (rst_n) begin
      if (pair_we) begin
        model_pair[pair_waddr] = pair_wdata;
      end
      if (clear) begin
        model_started[pair_waddr]  = 1'b1;
        model_reported[pair_waddr] = '0;
      end
    end
  end

  // Run one query phase
  task automatic run_phase(string what, int unsigned count, int unsigned writes,
                           int unsigned clears, int unsigned reads, int unsigned races);
    int unsigned target;
    write_pct = writes;
    clear_pct = clears;
    read_pct = reads;
    race_pct = races;
    target = queries_done + count;
    $display(
        "phase %s: %0d queries, %0d%% writes, %0d%% restarts, %0d%% status reads, %0d%% on the queried channel",
        what, count, writes, clears, reads, races);
    while (queries_done < target) @(posedge clk);
    $display(
        "phase %s: %0d answers with a result, %0d older, %0d slips, %0d unstarted, %0d status reads",
        what, answers_found, answers_older, answers_slip, answers_unstarted, status_checked);
  endtask

  initial begin
    for (int c = 0; c < NUM_CH; c++) begin
      model_pair[c] = '0;
      model_started[c] = 1'b0;
      model_reported[c] = '0;
    end
    for (int k = 0; k < RACE_KINDS; k++) begin
      for (int a = 0; a < RACE_CYCLES; a++) race_hits[k][a] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Fill the store first
    // No read then returns unwritten contents.
    $display("store: %0d channels written without a start", NUM_CH);
    while (fill_index < NUM_CH) @(posedge clk);
    repeat (2) @(posedge clk);

    running = 1'b1;
    run_phase("unstarted", QUERIES / 20, 20, 0, 30, 30);
    check(answers_found == 0, $sformatf("%0d answers before any start", answers_found));
    // Race first starts with queries
    queried_restarts_only = 1'b1;
    run_phase("first starts", QUERIES / 20, 40, 40, 30, 100);
    queried_restarts_only = 1'b0;
    run_phase("restarts", QUERIES / 4, 40, 40, 30, 30);
    run_phase("writes", QUERIES / 2 - QUERIES / 10, 40, 5, 50, 0);
    run_phase("races", QUERIES / 4, 70, 30, 50, 70);
    running = 1'b0;
    repeat (10) @(posedge clk);

    // Report the race traffic
    for (int a = 0; a < RACE_CYCLES; a++) begin
      $display("query cycle %0d: %0d writes, %0d restarts, %0d status reads of the queried channel",
               a, race_hits[RACE_WRITE][a], race_hits[RACE_RESTART][a], race_hits[RACE_READ][a]);
      for (int k = 0; k < RACE_KINDS; k++) begin
        check(race_hits[k][a] >= RACE_MIN_HITS, $sformatf(
              "only %0d hits of kind %0d in query cycle %0d", race_hits[k][a], k, a));
      end
    end
    $display("%0d answers kept a restart's zero slip count, %0d of them on an unstarted channel",
             restarts_kept, unstarted_restarts);
    check(unstarted_restarts >= NUM_CH / 4, $sformatf(
          "only %0d restarts of an unstarted channel during its query", unstarted_restarts));

    check(answers_found > QUERIES / 4, $sformatf("only %0d answers found a result", answers_found));
    check(answers_older > QUERIES / 20, $sformatf(
          "only %0d answers took the older result", answers_older));
    check(answers_slip > QUERIES / 20, $sformatf("only %0d answers reported a slip", answers_slip));
    check(status_checked > QUERIES, $sformatf("only %0d status reads checked", status_checked));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a hung run
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("[%0d] FAIL: watchdog", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

endmodule
