// Acquisition unit bench

module tb_acq_bench #(
    parameter int unsigned FFT_PATHS = 2,
    parameter bit          LONG_RUN  = 1'b0
);
  import bbp_pkg::*;

  localparam int unsigned NUM_BANDS = 3;
  localparam int unsigned NUM_REQ = 5;
  localparam int unsigned REQ_INDEX = NUM_REQ - 1;
  localparam int unsigned NUM_PROD = 3;
  localparam int unsigned PROD_INDEX = 2;
  localparam int unsigned POINTS = 16384;
  localparam int unsigned PREROLL = 1000;
  localparam int unsigned SECOND_PREROLL = 2000;
  localparam int unsigned CENTER_AT = 88;
  localparam int unsigned SEARCH_TARGET_CYCLES = 3682800;
  localparam int unsigned SNAPSHOT_TIMEOUT = 1200000;
  localparam int unsigned SEARCH_TIMEOUT = 8000000;
  localparam int unsigned REQUANT_SHIFT = 6;
  localparam int unsigned SEARCH_SLOT = 13;
  localparam int unsigned BENCH_SEED = 7;
  localparam int unsigned FIRST_LONG_SEED = 1001;
  localparam int unsigned LONG_SEEDS = 50;
  localparam int unsigned QUICK_SEED = 1001;
  localparam int unsigned OVERLAY_SEED = 2001;
  localparam real OVERLAY_DOPPLER = 1000.0;
  localparam real BLOCK_INPUT_SAMPLES = 163680.0;
  localparam int unsigned HIT_TARGET = 48;
  localparam int unsigned SHORT_PERIOD = 4096;
  localparam int unsigned SHORT_SEED = 3001;
  localparam real SHORT_DOPPLER = -700.0;
  localparam int unsigned DISCONTINUITY_INDEX = 300000;
  localparam int unsigned RESULT_BEATS = 4;
  localparam int SURFACE_FIRST_BIN = -14;
  localparam int unsigned SURFACE_BEATS = 9;
  localparam int unsigned SURFACE_RECORDS = 512;
  localparam real REFINED_PHASE_TOLERANCE = 0.1;
  localparam real REFINED_DOPPLER_TOLERANCE = 0.05;
  localparam real SURFACE_TOLERANCE = 0.03;
  localparam real SIDE_MARGIN = 0.05;
  localparam string GAIN_STEP = "400000:0.25";

  // Register offsets
  localparam logic [11:0] OFS_CONTROL = 12'h000;
  localparam logic [11:0] OFS_STATUS = 12'h004;
  localparam logic [11:0] OFS_CONFIG = 12'h008;
  localparam logic [11:0] OFS_CENTER = 12'h00C;
  localparam logic [11:0] OFS_SEARCH = 12'h010;
  localparam logic [11:0] OFS_SNAP_INDEX_LO = 12'h014;
  localparam logic [11:0] OFS_SNAP_INDEX_HI = 12'h018;
  localparam logic [11:0] OFS_SNAP_PHASE = 12'h01C;
  localparam logic [11:0] OFS_RESULT_POSITION = 12'h020;
  localparam logic [11:0] OFS_RESULT_PEAK = 12'h024;
  localparam logic [11:0] OFS_RESULT_PREVIOUS = 12'h028;
  localparam logic [11:0] OFS_RESULT_NEXT = 12'h02C;
  localparam logic [11:0] OFS_RESULT_SECOND = 12'h030;
  localparam logic [11:0] OFS_RESULT_SUM_LO = 12'h038;
  localparam logic [11:0] OFS_RESULT_CYCLES = 12'h040;
  localparam logic [11:0] OFS_RESULT_REFINED_PHASE = 12'h044;
  localparam logic [11:0] OFS_RESULT_REFINED_DOPPLER = 12'h048;
  localparam logic [11:0] OFS_UNMAPPED = 12'h0F0;

  logic clk;
  logic rst_n;
  logic irq_acq_done;
  longint cycle;
  int passed;
  int failed;
  string work;
  int ideal_hits;
  bit ideal_hit;
  bit ideal_hit_unrefined;
  int ideal_unrefined_hits;
  int aligned_blocks;

  bbp_regbus_if regs ();
  bbp_fe_if #(.NUM_BANDS(NUM_BANDS)) fe ();
  bbp_code_if #(.NUM_REQ(NUM_REQ)) code ();
  bbp_record_if #(.NUM_PROD(NUM_PROD)) records ();

  bbp_acq #(
      .FFT_PATHS (FFT_PATHS),
      .NUM_BANDS (NUM_BANDS),
      .PROD_INDEX(PROD_INDEX),
      .NUM_PROD  (NUM_PROD),
      .NUM_REQ   (NUM_REQ)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .regs        (regs),
      .fe_in       (fe),
      .code        (code),
      .records     (records),
      .irq_acq_done(irq_acq_done)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Find the model script
  // It is looked up from the repository root or from a build folder below it.
  function automatic string find_model();
    string candidates[6] = '{".", "..", "../..", "../../..", "../../../..", "../../../../.."};
    string path;
    int file;
    if ($value$plusargs("acq_root=%s", path)) return {path, "/dv/units/acq/acq_model.py"};
    foreach (candidates[i]) begin
      path = {candidates[i], "/dv/units/acq/acq_model.py"};
      file = $fopen(path, "r");
      if (file != 0) begin
        $fclose(file);
        return path;
      end
    end
    $fatal(1, "cannot find dv/units/acq/acq_model.py; pass +acq_root=<repository root>");
    return "";
  endfunction

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
      $display("PASS %s", what);
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
    $fflush();
  endtask

  // Register bus host
  task automatic reg_access(input bit write, input logic [11:0] offset, input logic [31:0] data,
                            output logic [31:0] rdata, output bit err);
    int waited = 0;
    @(posedge clk);
    regs.req <= 1'b1;
    regs.we <= write;
    regs.addr <= REG_ACQ_BASE | REG_ADDR_W'(offset);
    regs.wdata <= data;
    regs.wstrb <= 4'hF;
    @(posedge clk);
    regs.req <= 1'b0;
    while (!regs.ack) begin
      @(posedge clk);
      waited++;
      if (waited >= REGBUS_TIMEOUT) $fatal(1, "register bus timeout at offset %h", offset);
    end
    rdata = regs.rdata;
    err   = regs.err;
  endtask

  task automatic reg_write(input logic [11:0] offset, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    reg_access(1'b1, offset, data, unused, err);
  endtask

  task automatic reg_read(input logic [11:0] offset, output logic [31:0] data);
    bit err;
    reg_access(1'b0, offset, '0, data, err);
    if (err) $fatal(1, "read of offset %h answered SLVERR", offset);
  endtask

  // Code store with random grants
  // A request is picked after a random wait, and its grant shows in the next cycle, while the
  // request is still held.
  logic [CODE_WORD_W-1:0] code_words[CODE_SLOTS][SLOT_WORDS];
  int grant_wait;
  logic pick;
  logic [CODE_RD_LAT-1:0] read_pipe;
  logic [CODE_RD_LAT-1:0][CODE_ADDR_W-1:0] read_addr;

  assign pick = code.req[REQ_INDEX] && !code.gnt[REQ_INDEX] &&
      (grant_wait >= (int'(cycle) % 3));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_wait <= 0;
      read_pipe  <= '0;
      code.gnt   <= '0;
    end else begin
      code.gnt <= '0;
      code.gnt[REQ_INDEX] <= pick;
      read_pipe <= {read_pipe[CODE_RD_LAT-2:0], code.gnt[REQ_INDEX]};
      read_addr <= {read_addr[CODE_RD_LAT-2:0], code.addr[REQ_INDEX]};
      if (code.req[REQ_INDEX] && !code.gnt[REQ_INDEX] && !pick) begin
        grant_wait <= grant_wait + 1;
      end else begin
        grant_wait <= 0;
      end
    end
  end

  always_comb begin
    code.rvalid = '0;
    code.rvalid[REQ_INDEX] = read_pipe[CODE_RD_LAT-1];
    code.rdata = code_words[read_addr[CODE_RD_LAT-1][CODE_ADDR_W-1:SLOT_WORD_W]]
        [read_addr[CODE_RD_LAT-1][SLOT_WORD_W-1:0]];
  end

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_other_requesters
    if (r != REQ_INDEX) begin : g_idle
      assign code.req[r]  = 1'b0;
      assign code.addr[r] = '0;
    end
  end

  // Record host
  // Ready may drop only before a header, and only result records are counted.
  logic [REC_W-1:0] beats[$];
  int records_seen;
  bit in_record;
  bit ready_hold;
  logic [7:0] record_type;

  for (genvar p = 0; p < NUM_PROD; p++) begin : g_other_producers
    if (p != PROD_INDEX) begin : g_idle
      assign records.valid[p] = 1'b0;
      assign records.data[p]  = '0;
      assign records.last[p]  = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_record <= 1'b0;
      records_seen <= 0;
      ready_hold <= 1'b0;
    end else begin
      ready_hold <= ($urandom % 4) != 0;
      if (records.valid[PROD_INDEX] && records.ready[PROD_INDEX]) begin
        beats.push_back(records.data[PROD_INDEX]);
        in_record <= !records.last[PROD_INDEX];
        if (!in_record) record_type <= records.data[PROD_INDEX][7:0];
        if (records.last[PROD_INDEX] &&
            ((in_record ? record_type : records.data[PROD_INDEX][7:0]) == REC_ACQ_RESULT)) begin
          records_seen <= records_seen + 1;
        end
      end
    end
  end

  always_comb begin
    records.ready = '0;
    records.ready[PROD_INDEX] = in_record || ready_hold;
  end

  // Sample feed on band 0
  int feed_i[];
  int feed_q[];
  int feed_index;
  int feed_band;
  int discontinuity_at;
  bit feeding;
  longint samples_fed;
  longint feed_base;

  // Count the samples since reset, as the engine numbers them
  always_ff @(posedge clk) begin
    if (!rst_n) samples_fed <= 0;
    else if (fe.valid) samples_fed <= samples_fed + 1;
  end

  always_ff @(posedge clk) begin
    if (feeding && feed_index < feed_i.size()) begin
      fe.valid <= 1'b1;
      for (int b = 0; b < NUM_BANDS; b++) begin
        if (b == feed_band) begin
          fe.sample[b].i <= 3'(feed_i[feed_index]);
          fe.sample[b].q <= 3'(feed_q[feed_index]);
        end else begin
          fe.sample[b] <= 6'($urandom);
        end
      end
      fe.discontinuity <= (feed_index == discontinuity_at);
      feed_index <= feed_index + 1;
    end else begin
      fe.valid <= 1'b0;
      fe.discontinuity <= 1'b0;
    end
  end

  task automatic load_signal(input int seed, input real cn0, input string extra);
    string command;
    int file;
    int count;
    int line_i;
    int line_q;
    int words;
    logic [31:0] word;
    command = $sformatf("python3 %s signal --seed %0d --cn0 %.1f --work %s %s", find_model(), seed,
                        cn0, work, extra);
    if ($system(command) != 0) $fatal(1, "signal generation failed: %s", command);
    file = $fopen({work, "/samples.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open samples");
    feed_i = new[821000];
    feed_q = new[821000];
    for (int n = 0; n < 821000; n++) begin
      count = $fscanf(file, "%d %d", line_i, line_q);
      if (count != 2) $fatal(1, "short sample file at %0d", n);
      feed_i[n] = line_i;
      feed_q[n] = line_q;
    end
    $fclose(file);
    file  = $fopen({work, "/code.txt"}, "r");
    words = 0;
    while ($fscanf(
        file, "%h", word
    ) == 1) begin
      code_words[SEARCH_SLOT][CODE_PILOT_BASE+words] = word;
      words++;
    end
    $fclose(file);
    $display("loaded seed %0d: %0d samples, %0d code words", seed, feed_i.size(), words);
  endtask

  task automatic pulse_reset();
    feeding = 1'b0;
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Feed the band from the first sample of the file and arm a capture
  task automatic start_capture(input int preroll, output longint command_index);
    bit err;
    reg_write(OFS_CONFIG, 32'(REQUANT_SHIFT << 4) | 32'(feed_band), err);
    feed_base = samples_fed;
    feed_index = 0;
    feeding = 1'b1;

    // Set the mixer in traffic
    while (feed_index < CENTER_AT) @(posedge clk);
    reg_write(OFS_CENTER, 32'd262400250, err);
    while (feed_index < preroll) @(posedge clk);
    command_index = feed_base + longint'(feed_index);
    reg_write(OFS_CONTROL, 32'd1, err);
    check(!err, "capture command accepted");
  endtask

  // Wait for the snapshot within the watchdog and check its start
  task automatic await_snapshot(input longint command_index, input string label,
                                output longint start, output int phase, output bit held);
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    longint began;
    began = cycle;
    do begin
      repeat (4096) @(posedge clk);
      reg_read(OFS_STATUS, status);
    end while (!status[1] && cycle - began <= 64'(SNAPSHOT_TIMEOUT));
    feeding = 1'b0;
    held = status[1];
    if (!held) begin
      check(1'b0, $sformatf(
            "%ssnapshot held within %0d cycles of the command (STATUS %h after %0d cycles)",
            label,
            SNAPSHOT_TIMEOUT,
            status,
            cycle - began
            ));
      return;
    end
    reg_read(OFS_SNAP_INDEX_LO, low);
    reg_read(OFS_SNAP_INDEX_HI, high);
    start = {high, low};
    reg_read(OFS_SNAP_PHASE, status);
    phase = int'(status);
    $display(
        "%ssnapshot held after %0d cycles: start sample %0d (file sample %0d), resampler phase %0d",
        label, cycle - began, start, start - feed_base, phase);
    $fflush();
    check(
        start >= command_index && start < command_index + 40 &&
          phase == int'((start * 512) % 5115) && phase < 512,
        {label, "snapshot starts on a resampler dump boundary just after the command"});
  endtask

  // Capture a snapshot and check its start
  task automatic capture(output longint start, output int phase);
    longint command_index;
    bit held;
    start_capture(PREROLL, command_index);
    await_snapshot(command_index, "", start, phase, held);
    if (!held) $fatal(1, "snapshot never held");
  endtask

  function automatic logic [31:0] search_request(input int first_bin, input int bin_count,
                                                 input bit short_code, input bit surfaces);
    return {8'd0, surfaces, 7'(bin_count), 8'(first_bin), short_code, !short_code, 6'(SEARCH_SLOT)};
  endfunction

  // Search one slot
  task automatic search_and_check(input int first_bin, input int bin_count, input longint start,
                                  input int phase, input bit short_code, input string label,
                                  output bit hit, output longint search_cycles,
                                  input bit surfaces = 1'b0, input bit queued = 1'b0);
    string command;
    int file;
    int count;
    int truth_bin;
    real truth_phase;
    int numpy_bin;
    int numpy_phase;
    int numpy_scan_bin;
    int numpy_reported_phase;
    real numpy_refined_phase;
    real numpy_refined_doppler;
    real numpy_side_margin;
    int ideal_bin;
    int ideal_phase;
    int ideal_flag;
    int ideal_unrefined_flag;
    logic [REC_W-1:0] refined;
    logic [31:0] refined_phase_reg;
    logic [31:0] refined_doppler_reg;
    real dut_refined_phase;
    real dut_refined_doppler;
    int dut_peak_phase;
    int result_at;
    real ratio_previous;
    real ratio_next;
    real ratio_second;
    real ratio_sum;
    real ratio_runner;
    logic [31:0] value;
    logic [31:0] peak;
    logic [31:0] previous;
    logic [31:0] next;
    logic [31:0] second;
    logic [31:0] sum_low;
    logic [31:0] cycles_reg;
    logic [REC_W-1:0] header;
    logic [REC_W-1:0] body;
    logic [REC_W-1:0] tail;
    int dut_bin;
    int dut_phase;
    real difference;
    longint issued;
    bit err;
    int records_before;
    int period;

    period = short_code ? SHORT_PERIOD : POINTS;
    command = $sformatf(
        {
          "python3 %s check --work %s --start %0d ",
          "--phase %0d --shift %0d --first-bin %0d --bins %0d%s%s"
        },
        find_model(),
        work,
        start - feed_base,
        phase,
        REQUANT_SHIFT,
        first_bin,
        bin_count,
        short_code ? " --short" : "",
        surfaces ? $sformatf(
            " --surface-bin %0d", first_bin + bin_count / 2
        ) : ""
    );
    if ($system(command) != 0) $fatal(1, "NumPy check failed: %s", command);
    file = $fopen({work, "/expect.txt"}, "r");
    count = $fscanf(file, "%d %f", truth_bin, truth_phase);
    count = $fscanf(file, "%d %d %d", numpy_bin, numpy_phase, numpy_scan_bin);
    count = $fscanf(file, "%f %f %f %f %f", ratio_previous, ratio_next, ratio_second, ratio_sum,
                    ratio_runner);
    count = $fscanf(file, "%d %d %d %d", ideal_bin, ideal_phase, ideal_flag, ideal_unrefined_flag);
    if (count != 4) $fatal(1, "%s: no ideal search line in expect.txt", label);
    count = $fscanf(
        file,
        "%d %f %f %f",
        numpy_reported_phase,
        numpy_refined_phase,
        numpy_refined_doppler,
        numpy_side_margin
    );
    if (count != 4) $fatal(1, "%s: no refined line in expect.txt", label);
    $fclose(file);
    ideal_hit = (ideal_flag != 0);
    ideal_hit_unrefined = (ideal_unrefined_flag != 0);

    // Issue the search unless it waits in the queue already
    records_before = records_seen;
    if (!queued) begin
      beats.delete();
      reg_write(OFS_SEARCH, search_request(first_bin, bin_count, short_code, surfaces), err);
      check(!err, {label, ": search command accepted"});
    end
    issued = cycle;
    while (records_seen == records_before) begin
      @(posedge clk);
      if (cycle - issued > 64'(SEARCH_TIMEOUT)) $fatal(1, "%s: no result record", label);
    end
    search_cycles = cycle - issued;
    repeat (4) @(posedge clk);

    result_at = beats.size() - int'(RESULT_BEATS);
    if (surfaces) check_surfaces(first_bin, bin_count, label);
    header = beats[result_at];
    body = beats[result_at+1];
    tail = beats[result_at+2];
    refined = beats[result_at+3];
    dut_phase = int'(header[45:32]);
    dut_peak_phase = int'(refined[125:112]);
    dut_refined_phase = real'(refined[85:64]) / 256.0;
    dut_refined_doppler = real'($signed(refined[111:96])) / 256.0;
    dut_bin = int'($signed(header[55:48]));
    $display("%s: search took %0d cycles (%.2f ms at 368.28 MHz)", label, search_cycles,
             real'(search_cycles) / 368280.0);
    $display(
        "%s: design bin %0d phase %0d, NumPy bin %0d (surface peak %0d) phase %0d, truth bin %0d phase %.2f",
        label, dut_bin, dut_phase, numpy_bin, numpy_scan_bin, numpy_reported_phase, truth_bin,
        truth_phase);
    $display(
        "%s: refined phase design %.3f NumPy %.3f, refined Doppler design %.3f NumPy %.3f bins, surface peak phase design %0d NumPy %0d",
        label, dut_refined_phase, numpy_refined_phase, dut_refined_doppler, numpy_refined_doppler,
        dut_peak_phase, numpy_phase);
    // Allow a near tie
    // A near tie between two bins may put the surface peak in either, and the flag and ratios then
    // describe different bins.
    if (ratio_runner > 1.1) begin
      check(header[26] == (numpy_bin != numpy_scan_bin), {
            label, ": overlay flag set exactly when the rule moves the bin"});
    end
    check(
        result_at >= 0 && header[7:0] == REC_ACQ_RESULT && header[15:8] == 8'(RESULT_BEATS) &&
          header[23:16] == 8'(SEARCH_SLOT) && header[127:64] == 64'(start),
        {label, ": record header type, length, slot and snapshot start"});

    // Registers repeat the record
    reg_read(OFS_RESULT_POSITION, value);
    reg_read(OFS_RESULT_PEAK, peak);
    reg_read(OFS_RESULT_PREVIOUS, previous);
    reg_read(OFS_RESULT_NEXT, next);
    reg_read(OFS_RESULT_SECOND, second);
    reg_read(OFS_RESULT_SUM_LO, sum_low);
    reg_read(OFS_RESULT_CYCLES, cycles_reg);
    reg_read(OFS_RESULT_REFINED_PHASE, refined_phase_reg);
    reg_read(OFS_RESULT_REFINED_DOPPLER, refined_doppler_reg);
    check(
        refined_phase_reg == 32'(refined[85:64]) && refined_doppler_reg == {16'd0, refined[111:96]},
        {label, ": refined result registers match the record"});
    check(refined[127:126] == 2'b00 && refined[95:86] == '0 && header[47:46] == 2'b00, {
          label, ": unused result record bits are zero"});
    check(
        int'(refined[85:64] + 22'd128) / 256 % int'(POINTS) == dut_phase &&
            (dut_refined_doppler - real'(dut_bin)) <= 0.5 &&
            (dut_refined_doppler - real'(dut_bin)) >= -0.5,
        {label, ": reported code phase and bin round from the refined values"});
    if (!(value[13:0] == 14'(dut_phase) && value[23:16] == header[55:48] && peak == body[31:0] &&
          cycles_reg == tail[127:96] && tail[76:64] == 13'(phase) && sum_low == tail[31:0])) begin
      $display(
          "%s: registers position %h peak %h cycles %0d sum %h, record phase %0d bin %h peak %h cycles %0d sum %h snapshot phase %0d",
          label, value, peak, cycles_reg, sum_low, dut_phase, header[55:48], body[31:0],
          tail[127:96], tail[31:0], tail[76:64]);
    end
    check(
        value[13:0] == 14'(dut_phase) && value[23:16] == header[55:48] &&
          peak == body[31:0] && previous == body[63:32] && next == body[95:64] &&
          second == body[127:96] && sum_low == tail[31:0] && cycles_reg == tail[127:96] &&
          tail[76:64] == 13'(phase),
        {label, ": result registers match the record"});

    // Agree with the NumPy surface
    difference = wrap_phase(real'(dut_phase) - real'(numpy_reported_phase), period);
    if (ratio_runner > 1.1) begin
      check(dut_bin == numpy_bin && difference <= 1.0 && difference >= -1.0, {
            label, ": peak bin and code phase agree with NumPy"});
      if (dut_peak_phase == numpy_phase && !short_code) begin
        check(abs_real(wrap_phase(dut_refined_phase - numpy_refined_phase, period)
              ) <= REFINED_PHASE_TOLERANCE, $sformatf(
              "%s: refined code phase within %.2f sample of NumPy", label, REFINED_PHASE_TOLERANCE
              ));
        // Allow either neighbour
        // Metrics closer than the fixed-point error may pick either side, so only the size of the
        // offset is compared then.
        if (numpy_side_margin < SIDE_MARGIN && dut_bin == numpy_bin) begin
          check(abs_real(
                abs_real(
                    dut_refined_doppler - real'(dut_bin)
                ) - abs_real(
                    numpy_refined_doppler - real'(numpy_bin))
                ) <= REFINED_DOPPLER_TOLERANCE, $sformatf(
                "%s: refined Doppler offset within %.2f bin of NumPy (neighbours tie)",
                label,
                REFINED_DOPPLER_TOLERANCE
                ));
        end else begin
          check(abs_real(dut_refined_doppler - numpy_refined_doppler) <= REFINED_DOPPLER_TOLERANCE,
                $sformatf(
                "%s: refined Doppler within %.2f bin of NumPy", label, REFINED_DOPPLER_TOLERANCE));
        end
      end
    end else begin
      $display("%s: NumPy peak only %.3f above the next bin, location not compared", label,
               ratio_runner);
    end
    if (dut_peak_phase == numpy_phase && !short_code && ratio_runner > 1.1) begin
      real dut_previous;
      real dut_next;
      real dut_second;
      real dut_sum;
      bit  neighbours_close;
      bit  second_close;
      bit  sum_close;
      dut_previous = real'(body[63:32]) / real'(body[31:0]);
      dut_next = real'(body[95:64]) / real'(body[31:0]);
      dut_second = real'(body[127:96]) / real'(body[31:0]);
      dut_sum = real'(tail[47:0]) / real'(body[31:0]);
      $display(
          "%s: ratios to peak design/NumPy: previous %.3f/%.3f next %.3f/%.3f second %.3f/%.3f sum %.1f/%.1f",
          label, dut_previous, ratio_previous, dut_next, ratio_next, dut_second, ratio_second,
          dut_sum, ratio_sum);
      neighbours_close = (abs_real(dut_previous - ratio_previous) <= 0.05) &&
          (abs_real(dut_next - ratio_next) <= 0.05);
      second_close = abs_real(dut_second - ratio_second) <= 0.1 * ratio_second + 0.02;
      sum_close = abs_real(dut_sum - ratio_sum) <= 0.05 * ratio_sum;
      check(neighbours_close && second_close && sum_close, {
            label, ": neighbour, second-peak and sum ratios within tolerance of NumPy"});
    end

    // Judge the search
    difference = wrap_phase(real'(dut_phase) - truth_phase, period);
    hit = (dut_bin == truth_bin) && (difference <= 1.0) && (difference >= -1.0);
    $display("%s: ideal search bin %0d, %0s; without refinement %0s", label, ideal_bin,
             ideal_hit ? "hit" : "miss", ideal_hit_unrefined ? "hit" : "miss");
    if (hit) $display("%s: hit", label);
    else $display("%s: miss", label);
    $fflush();
  endtask

  function automatic int reverse_slot(input int slot);
    int phase;
    phase = 0;
    for (int i = 0; i < 14; i++) phase |= ((slot >> i) & 1) << (13 - i);
    return phase;
  endfunction

  // Check the surface records
  task automatic check_surfaces(input int first_bin, input int bin_count, input string label);
    logic [REC_W-1:0] result_header;
    logic [REC_W-1:0] result_body;
    logic [REC_W-1:0] result_refined;
    logic [REC_W-1:0] header;
    logic [31:0] entry;
    logic [31:0] largest;
    int largest_bin;
    int largest_phase;
    int peak_phase;
    int record_count;
    int result_at;
    int middle;
    int file;
    int count;
    real expected;
    real limit;
    longint exact;
    int mismatches;
    int first_mismatch;
    real worst_used;
    int worst_phase;
    real worst;
    bit headers_right;
    bit neighbours_right;
    logic [31:0] middle_cells[POINTS];
    logic [31:0] before_cell;
    logic [31:0] after_cell;

    result_at = beats.size() - int'(RESULT_BEATS);
    result_header = beats[result_at];
    result_body = beats[result_at+1];
    result_refined = beats[result_at+3];
    peak_phase = int'(result_refined[125:112]);
    record_count = bin_count * int'(SURFACE_RECORDS);
    middle = bin_count / 2;
    check(result_at == record_count * int'(SURFACE_BEATS), $sformatf(
          "%s: %0d surface records of %0d beats before the result record",
          label,
          record_count,
          SURFACE_BEATS
          ));
    if (result_at != record_count * int'(SURFACE_BEATS)) return;

    // Walk the records
    headers_right = 1'b1;
    largest = '0;
    largest_bin = -1;
    largest_phase = -1;
    before_cell = '0;
    after_cell = '0;
    for (int r = 0; r < record_count; r++) begin
      int bin_index;
      int first_slot;
      header = beats[r*SURFACE_BEATS];
      bin_index = r / int'(SURFACE_RECORDS);
      first_slot = (r % int'(SURFACE_RECORDS)) * 32;
      if (header[7:0] != REC_ACQ_SURFACE || header[15:8] != 8'(SURFACE_BEATS) ||
          header[23:16] != 8'(SEARCH_SLOT) || header[45:32] != 14'(first_slot) ||
          header[55:48] != 8'(first_bin + bin_index) || header[63:56] != result_header[63:56] ||
          header[127:64] != result_header[127:64] || header[47:46] != 2'b00) begin
        if (headers_right) $display("%s: surface record %0d header %h", label, r, header);
        headers_right = 1'b0;
      end
      for (int c = 0; c < 32; c++) begin
        int phase;
        entry = beats[r*SURFACE_BEATS+1+c/4][(c%4)*32+:32];
        phase = reverse_slot(first_slot + c);
        if (entry > largest || (entry == largest && largest_bin == bin_index && phase < largest_phase))
            begin
          largest = entry;
          largest_bin = bin_index;
          largest_phase = phase;
        end
        if (bin_index == middle) begin
          middle_cells[phase] = entry;
        end
      end
    end
    check(headers_right, {
          label, ": surface record headers carry type, slot, bin, slot order and exponent"});

    // Check the scan peak
    neighbours_right = 1'b0;
    for (int r = 0; r < record_count; r++) begin
      if (r / int'(SURFACE_RECORDS) == largest_bin) begin
        for (int c = 0; c < 32; c++) begin
          int phase;
          phase = reverse_slot((r % int'(SURFACE_RECORDS)) * 32 + c);
          entry = beats[r*SURFACE_BEATS+1+c/4][(c%4)*32+:32];
          if (phase == (peak_phase + int'(POINTS) - 1) % int'(POINTS)) before_cell = entry;
          if (phase == (peak_phase + 1) % int'(POINTS)) after_cell = entry;
        end
      end
    end
    neighbours_right = (before_cell == result_refined[31:0]) && (after_cell == result_refined[63:32]);
    check(largest == result_body[31:0] && largest_phase == peak_phase && neighbours_right,
          $sformatf(
          "%s: largest surface entry (bin %0d, phase %0d) is the peak and its neighbours are P- and P+",
          label,
          first_bin + largest_bin,
          largest_phase
          ));

    // Compare the middle bin
    file = $fopen({work, "/surface.txt"}, "r");
    if (file == 0) $fatal(1, "%s: no NumPy surface", label);
    worst = 0.0;
    worst_used = 0.0;
    mismatches = 0;
    first_mismatch = -1;
    for (int n = 0; n < int'(POINTS); n++) begin
      real difference;
      count = $fscanf(file, "%f %f %d", expected, limit, exact);
      if (count != 3) $fatal(1, "%s: short NumPy surface at %0d", label, n);
      if (longint'(middle_cells[n]) != exact) begin
        if (mismatches == 0) first_mismatch = n;
        mismatches++;
      end
      difference = abs_real(real'(middle_cells[n]) / real'(largest) - expected);
      if (difference > worst) worst = difference;
      if (difference / limit > worst_used) begin
        worst_used  = difference / limit;
        worst_phase = n;
      end
    end
    $fclose(file);

    // Count shifted blocks
    file = $fopen({work, "/shifts.txt"}, "r");
    if (file == 0) $fatal(1, "%s: no block shifts from the model", label);
    aligned_blocks = 0;
    for (int b = 0; b < 5; b++) begin
      int shift;
      count = $fscanf(file, "%d", shift);
      if (count != 1) $fatal(1, "%s: short block shift list", label);
      if (shift != 0) aligned_blocks++;
    end
    $fclose(file);
    $display("%s: %0d of 5 blocks shifted for alignment", label, aligned_blocks);
    $display("%s: surface of bin %0d against NumPy, worst difference %.4f of the peak", label,
             first_bin + middle, worst);
    if (mismatches != 0) begin
      $display("%s: %0d cells differ from the bit-exact model, first at code phase %0d", label,
               mismatches, first_mismatch);
    end
    check(mismatches == 0, $sformatf(
          "%s: surface of bin %0d equals the bit-exact model in all %0d cells",
          label,
          first_bin + middle,
          POINTS
          ));
    check(worst_used <= 1.0, $sformatf(
          "%s: surface of bin %0d within the accuracy bound, %.2f of it at code phase %0d",
          label,
          first_bin + middle,
          worst_used,
          worst_phase
          ));
    check(worst <= SURFACE_TOLERANCE, $sformatf(
          "%s: surface of bin %0d within %.2f of the NumPy surface",
          label,
          first_bin + middle,
          SURFACE_TOLERANCE
          ));
  endtask

  function automatic real wrap_phase(input real value, input int period);
    real wrapped;
    wrapped = value - real'(period) * $floor(value / real'(period));
    if (wrapped > real'(period) / 2.0) wrapped -= real'(period);
    return wrapped;
  endfunction

  function automatic real abs_real(input real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Registers that must refuse
  task automatic register_errors();
    bit err;
    logic [31:0] data;
    reg_write(OFS_UNMAPPED, 32'd0, err);
    check(err, "write to an unmapped offset answers SLVERR");
    reg_access(1'b0, OFS_UNMAPPED, '0, data, err);
    check(err, "read of an unmapped offset answers SLVERR");
    reg_write(OFS_SEARCH, {9'd0, 7'd0, 8'd0, 2'b01, 6'(SEARCH_SLOT)}, err);
    check(err, "search with zero bins answers SLVERR");
    reg_write(OFS_SEARCH, {9'd0, 7'd82, 8'd0, 2'b01, 6'(SEARCH_SLOT)}, err);
    check(err, "search with 82 bins answers SLVERR");
    reg_write(OFS_CONFIG, 32'h0000_0061, err);
    reg_read(OFS_CONFIG, data);
    check(!err && data == 32'h0000_0061, "configuration reads back");
    reg_write(OFS_CONFIG, 32'h0000_0063, err);
    reg_read(OFS_CONFIG, data);
    check(err && data == 32'h0000_0061, "band beyond NUM_BANDS answers SLVERR and changes nothing");
  endtask

  // Queue behind a running search
  task automatic queue_test();
    bit err;
    bit refused;
    int accepted;
    int level;
    int records_start;
    int irq_start;
    longint began;
    logic [31:0] status;
    records_start = records_seen;
    irq_start = irq_count;
    accepted = 0;
    refused = 1'b0;
    level = 0;
    for (int n = 0; n < 8 && !refused; n++) begin
      reg_write(OFS_SEARCH, {9'd0, 7'd1, 8'(n), 2'b01, 6'(SEARCH_SLOT)}, err);
      if (err) begin
        refused = 1'b1;
        reg_read(OFS_STATUS, status);
        level = int'(status[6:4]);
      end else begin
        accepted++;
      end
    end
    check(refused && accepted == 5 && level == 4, $sformatf(
          "queue holds four searches behind the running one (accepted %0d, level %0d)",
          accepted,
          level
          ));
    reg_write(OFS_CONTROL, 32'd1, err);
    check(err, "capture refused while searching");
    began = cycle;
    while (records_seen < records_start + accepted) begin
      @(posedge clk);
      if (cycle - began > 64'(SEARCH_TIMEOUT)) $fatal(1, "queued searches did not finish");
    end
    repeat (8) @(posedge clk);
    reg_read(OFS_STATUS, status);
    check(status[2] == 1'b0 && status[6:4] == 3'd0 && irq_count == irq_start + accepted,
          "queue drained, engine idle, one interrupt per search");
  endtask

  // Post a register write without waiting for its answer
  task automatic reg_post(input logic [11:0] offset, input logic [31:0] data);
    regs.req <= 1'b1;
    regs.we <= 1'b1;
    regs.addr <= REG_ACQ_BASE | REG_ADDR_W'(offset);
    regs.wdata <= data;
    regs.wstrb <= 4'hF;
    @(posedge clk);
    regs.req <= 1'b0;
  endtask

  // Count register answers
  int   answers;
  logic last_answer_err;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answers <= 0;
      last_answer_err <= 1'b0;
    end else if (regs.ack) begin
      answers <= answers + 1;
      last_answer_err <= regs.err;
    end
  end

  // Capture again with the engine idle and a surface search queued behind the capture
  task automatic capture_again();
    bit err;
    bit held;
    bit hit;
    longint command_index;
    longint start;
    longint search_cycles;
    int phase;
    logic [31:0] status;
    start_capture(SECOND_PREROLL, command_index);
    beats.delete();
    reg_write(OFS_SEARCH, search_request(SURFACE_FIRST_BIN, 3, 1'b0, 1'b1), err);
    reg_read(OFS_STATUS, status);
    check(!err && status[0] && !status[1] && !status[2] && status[6:4] == 3'd1,
          "second capture: running with the old snapshot dropped and a search queued behind it");
    await_snapshot(command_index, "second capture: ", start, phase, held);
    if (!held) begin
      pulse_reset();
      return;
    end
    search_and_check(SURFACE_FIRST_BIN, 3, start, phase, 1'b0, "second capture", hit, search_cycles,
                     1'b1, 1'b1);
    check(hit, "second capture: surface search reports the true bin and code phase");
  endtask

  // Sweep a capture write across the start of a queued search
  task automatic capture_meets_search();
    bit err;
    bit took;
    bit held;
    bit hit;
    int answers_start;
    int records_start;
    int refused;
    int phase;
    longint began;
    longint start;
    longint search_cycles;
    logic [31:0] status;
    refused = 0;
    took = 1'b0;
    for (int gap = 6; gap >= 0 && !took; gap--) begin
      records_start = records_seen;
      @(posedge clk);
      answers_start = answers;
      reg_post(OFS_SEARCH, search_request(0, 1, 1'b0, 1'b0));
      repeat (gap) @(posedge clk);
      reg_post(OFS_CONTROL, 32'd1);
      while (answers < answers_start + 2) @(posedge clk);
      err = last_answer_err;
      repeat (4) @(posedge clk);
      reg_read(OFS_STATUS, status);
      if (err) begin
        refused++;
        check(status[2] && status[1], $sformatf(
              "capture %0d cycles after a search write refused, the search runs on the held snapshot",
              gap
              ));
        began = cycle;
        while (records_seen == records_start) begin
          @(posedge clk);
          if (cycle - began > 64'(SEARCH_TIMEOUT)) $fatal(1, "search after a refused capture");
        end
        repeat (8) @(posedge clk);
      end else begin
        took = 1'b1;
        check(status[0] && !status[1] && !status[2] && status[6:4] == 3'd1, $sformatf(
              "capture %0d cycles after a search write accepted and running, the search waits", gap
              ));

        // Capture a new signal with a surface search queued behind the waiting one
        load_signal(QUICK_SEED, 40.0, "");
        beats.delete();
        reg_write(OFS_SEARCH, search_request(SURFACE_FIRST_BIN, 3, 1'b0, 1'b1), err);
        check(!err, "capture at a search start: a surface search queued behind the capture");
        feed_base = samples_fed;
        feed_index = 0;
        feeding = 1'b1;
        await_snapshot(feed_base, "capture at a search start: ", start, phase, held);
        if (held) begin
          check(records_seen == records_start,
                "capture at a search start: the searches waited for the new snapshot");

          // Check the waiting search ran on the new snapshot
          began = cycle;
          while (records_seen == records_start && cycle - began <= 64'(SEARCH_TIMEOUT)) begin
            @(posedge clk);
          end
          check(
              records_seen > records_start && beats[0][7:0] == REC_ACQ_RESULT &&
                beats[0][127:64] == 64'(start),
              "capture at a search start: the waiting search ran on the new snapshot");
          beats.delete();
          search_and_check(SURFACE_FIRST_BIN, 3, start, phase, 1'b0, "capture at a search start",
                           hit, search_cycles, 1'b1, 1'b1);
          check(hit,
                "capture at a search start: surface search reports the true bin and code phase");
        end
      end
    end
    check(refused > 0 && took, "the sweep crosses from a refused capture to a running one");
    pulse_reset();
  endtask

  // Reset in mid-search
  task automatic reset_during_search();
    bit err;
    int waited;
    logic [31:0] status;
    reg_write(OFS_SEARCH, {9'd0, 7'd81, 8'hD8, 2'b01, 6'(SEARCH_SLOT)}, err);
    repeat (200000) @(posedge clk);
    reg_read(OFS_STATUS, status);
    check(status[2], "search running before the reset");
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    regs.req <= 1'b1;
    regs.we <= 1'b0;
    regs.addr <= REG_ACQ_BASE | REG_ADDR_W'(OFS_STATUS);
    @(posedge clk);
    regs.req <= 1'b0;
    waited = 0;
    while (!regs.ack && waited < REGBUS_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    check(regs.ack && !regs.err && regs.rdata[6:0] == 7'd0,
          "first-cycle access after reset answers idle, no snapshot, empty queue");
    repeat (50000) @(posedge clk);
    check(records_seen == 0 && irq_count == 0, "no record or interrupt after the reset");
  endtask

  int irq_count;
  always_ff @(posedge clk) begin
    if (!rst_n) irq_count <= 0;
    else if (irq_acq_done) irq_count <= irq_count + 1;
  end

  initial begin
    longint start;
    int phase;
    bit hit;
    longint search_cycles;
    int hits;
    int runs;
    int first_seed;
    int seeds;
    string extra;
    logic [31:0] status;

    passed = 0;
    failed = 0;
    hits = 0;
    runs = 0;
    ideal_hits = 0;
    ideal_unrefined_hits = 0;
    feeding = 1'b0;
    feed_base = 0;
    feed_band = 0;
    discontinuity_at = -1;
    regs.req = 1'b0;
    regs.we = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    regs.wstrb = '0;
    void'($urandom(BENCH_SEED));
    if (!$value$plusargs("acq_work=%s", work)) work = $sformatf("build/acq/bench%0d", FFT_PATHS);
    rst_n = 1'b0;

    if (!LONG_RUN && $test$plusargs("acq_overlay_only")) begin
      extra = $sformatf(
          "--overlay 010101 --doppler %.1f --chip0 %.1f",
          OVERLAY_DOPPLER,
          real'(PREROLL) + BLOCK_INPUT_SAMPLES / 2.0
      );
      load_signal(OVERLAY_SEED, 50.0, extra);
      pulse_reset();
      capture(start, phase);
      search_and_check(-8, 17, start, phase, 1'b0, "overlay 010101", hit, search_cycles);
      check(hit, "overlay 010101 at mid-block reports the true bin");
    end else if (!LONG_RUN) begin
      // Nominal search at 40 dB-Hz
      load_signal(QUICK_SEED, 40.0, "");
      pulse_reset();
      capture(start, phase);
      search_and_check(-40, 81, start, phase, 1'b0, $sformatf("seed %0d", QUICK_SEED), hit,
                       search_cycles);
      hits += hit;
      ideal_hits += ideal_hit;
      ideal_unrefined_hits += ideal_hit_unrefined;
      runs++;
      if (FFT_PATHS == 2) begin
        check(search_cycles <= 64'(SEARCH_TARGET_CYCLES), $sformatf(
              "two-path search within %0d cycles (10 ms)", SEARCH_TARGET_CYCLES));
      end else begin
        $display("one-path search time %0d cycles is reported, the 10 ms target is not met",
                 search_cycles);
      end
      check(irq_count == 1, "one done interrupt per search");

      // Surface records around the truth
      search_and_check(SURFACE_FIRST_BIN, 3, start, phase, 1'b0, "surfaces, 3 bins", hit,
                       search_cycles, 1'b1);
      check(hit, "surface search still reports the true bin and code phase");
      $display("surface search over 3 bins took %0d cycles", search_cycles);

      if ($test$plusargs("acq_surface_full")) begin
        search_and_check(-40, 81, start, phase, 1'b0, "surfaces, 81 bins", hit, search_cycles,
                         1'b1);
        $display("surface search over 81 bins took %0d cycles (%.2f ms)", search_cycles,
                 real'(search_cycles) / 368280.0);
      end

      // Second capture with the engine idle
      capture_again();

      // Gain step in the snapshot
      load_signal(QUICK_SEED, 40.0, {"--gain-step ", GAIN_STEP});
      pulse_reset();
      capture(start, phase);
      search_and_check(SURFACE_FIRST_BIN, 3, start, phase, 1'b0, "gain step", hit, search_cycles,
                       1'b1);
      check(hit, "gain step search reports the true bin and code phase");
      check(aligned_blocks >= 2, "gain step shifts at least two blocks for alignment");

      if (FFT_PATHS == 2) begin
        register_errors();
        queue_test();
        reset_during_search();

        // Overlay edges at mid-block
        extra = $sformatf(
            "--overlay 010101 --doppler %.1f --chip0 %.1f",
            OVERLAY_DOPPLER,
            real'(PREROLL) + BLOCK_INPUT_SAMPLES / 2.0
        );
        load_signal(OVERLAY_SEED, 50.0, extra);
        pulse_reset();
        capture(start, phase);
        search_and_check(-8, 17, start, phase, 1'b0, "overlay 010101", hit, search_cycles);
        check(hit, "overlay 010101 at mid-block reports the true bin");
        capture_meets_search();

        // Break in a short BPSK code
        load_signal(SHORT_SEED, 45.0, $sformatf("--short --doppler %.1f", SHORT_DOPPLER));
        pulse_reset();
        feed_band = 1;
        discontinuity_at = DISCONTINUITY_INDEX;
        capture(start, phase);
        reg_read(OFS_STATUS, status);
        check(status[7], "discontinuity inside the snapshot shows in STATUS");
        search_and_check(-4, 9, start, phase, 1'b1, "short code", hit, search_cycles);
        check(beats[0][25], "discontinuity flag set in the result record");
        check(hit, "short code found on band 1");
        feed_band = 0;
        discontinuity_at = -1;
      end
    end else begin
      if (!$value$plusargs("acq_first_seed=%d", first_seed)) first_seed = FIRST_LONG_SEED;
      if (!$value$plusargs("acq_seeds=%d", seeds)) seeds = LONG_SEEDS;
      for (int s = first_seed; s < first_seed + seeds; s++) begin
        load_signal(s, 40.0, "");
        pulse_reset();
        capture(start, phase);
        search_and_check(-40, 81, start, phase, 1'b0, $sformatf("seed %0d", s), hit, search_cycles);
        hits += hit;
        ideal_hits += ideal_hit;
        ideal_unrefined_hits += ideal_hit_unrefined;
        runs++;
        $display("running hit count %0d of %0d, ideal search %0d", hits, runs, ideal_hits);
        $fflush();
      end
      if (seeds == LONG_SEEDS) begin
        check(hits >= HIT_TARGET, $sformatf(
              "%0d of %0d seeds right at 40 dB-Hz (target %0d)", hits, runs, HIT_TARGET));
      end
    end
    $display("ideal hits %0d of %0d at 40 dB-Hz (without refinement %0d)", ideal_hits, runs,
             ideal_unrefined_hits);
    $display("hits %0d of %0d at 40 dB-Hz", hits, runs);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "acquisition bench failed");
    $finish;
  end

endmodule
