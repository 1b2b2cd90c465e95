// Host unit testbench

// Waive lint for the models
// They keep state in blocking assignments inside clocked processes, start from declared initial
// values, mix 32- and 64-bit arithmetic and ignore unused interface lanes.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */

module tb_host;
  import bbp_pkg::*;

  parameter logic [63:0] SEED = 64'h2B7E_1516_28AE_D2A6;
  localparam int unsigned NUM_BANDS = 2;
  localparam int unsigned NUM_SLICES = 4;
  localparam int unsigned FFT_PATHS = 1;
  localparam int unsigned NUM_CHANNELS = NUM_SLICES * CH_PER_SLICE;
  localparam int unsigned NUM_PROD = 3;
  localparam int unsigned NUM_BUS = 7;
  localparam longint unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned FIFO_BEATS = 512;

  // Expected register space
  localparam logic [19:0] A_ID = 20'h0_0000;
  localparam logic [19:0] A_VERSION = 20'h0_0004;
  localparam logic [19:0] A_BUILD = 20'h0_0008;
  localparam logic [19:0] A_SCRATCH = 20'h0_000C;
  localparam logic [19:0] A_DMA_CTRL = 20'h0_6000;
  localparam logic [19:0] A_DMA_STATUS = 20'h0_6004;
  localparam logic [19:0] A_DMA_BASE_LO = 20'h0_6008;
  localparam logic [19:0] A_DMA_BASE_HI = 20'h0_600C;
  localparam logic [19:0] A_DMA_SIZE = 20'h0_6010;
  localparam logic [19:0] A_DMA_RD_INDEX = 20'h0_6014;
  localparam logic [19:0] A_DMA_WR_INDEX = 20'h0_6018;
  localparam logic [19:0] A_FIFO_LEVEL = 20'h0_601C;
  localparam logic [19:0] A_RECORDS = 20'h0_6020;
  localparam logic [19:0] A_DROP_FIFO = 20'h0_6040;
  localparam logic [19:0] A_DROP_BUFFER = 20'h0_6060;
  localparam logic [19:0] A_IRQ_STATUS = 20'h0_6080;
  localparam logic [19:0] A_IRQ_ENABLE = 20'h0_6084;
  localparam logic [19:0] A_IRQ_COAL_COUNT = 20'h0_6088;
  localparam logic [19:0] A_IRQ_COAL_TIMEOUT = 20'h0_608C;

  localparam int BUS_NONE = -1;
  localparam int BUS_GLOBAL = -2;
  localparam int BUS_DMA = -3;

  // Random numbers from a fixed seed
  logic [63:0] rng_state = SEED;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int unsigned rnd_range(int unsigned low, int unsigned high);
    return low + (rnd() % (high - low + 1));
  endfunction

  // Clock, reset and results
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("[%0d] FAIL: %s", cycle, message);
    end
  endfunction

  // AXI4-Lite port
  logic [          19:0] s_axil_awaddr = '0;
  logic                  s_axil_awvalid = 1'b0;
  logic                  s_axil_awready;
  logic [          31:0] s_axil_wdata = '0;
  logic [           3:0] s_axil_wstrb = '0;
  logic                  s_axil_wvalid = 1'b0;
  logic                  s_axil_wready;
  logic [           1:0] s_axil_bresp;
  logic                  s_axil_bvalid;
  logic                  s_axil_bready = 1'b0;
  logic [          19:0] s_axil_araddr = '0;
  logic                  s_axil_arvalid = 1'b0;
  logic                  s_axil_arready;
  logic [          31:0] s_axil_rdata;
  logic [           1:0] s_axil_rresp;
  logic                  s_axil_rvalid;
  logic                  s_axil_rready = 1'b0;

  // AXI4 write master
  logic [          39:0] m_axi_awaddr;
  logic [           7:0] m_axi_awlen;
  logic [           2:0] m_axi_awsize;
  logic [           1:0] m_axi_awburst;
  logic [           3:0] m_axi_awcache;
  logic [           2:0] m_axi_awprot;
  logic                  m_axi_awvalid;
  logic                  m_axi_awready = 1'b0;
  logic [         127:0] m_axi_wdata;
  logic [          15:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_wvalid;
  logic                  m_axi_wready = 1'b0;
  logic [           1:0] m_axi_bresp = 2'b00;
  logic                  m_axi_bvalid = 1'b0;
  logic                  m_axi_bready;

  logic [IRQ_CAUSES-1:0] irq_event = '0;
  logic                  irq;

  bbp_regbus_if rb[NUM_BUS] ();
  bbp_record_if #(.NUM_PROD(NUM_PROD)) rec ();

  bbp_host #(
      .NUM_PROD  (NUM_PROD),
      .NUM_BANDS (NUM_BANDS),
      .NUM_SLICES(NUM_SLICES),
      .FFT_PATHS (FFT_PATHS),
      .HAS_ACQ   (1'b1)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'b000),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .rb_fe         (rb[0]),
      .rb_time       (rb[1]),
      .rb_sched      (rb[2]),
      .rb_loop       (rb[3]),
      .rb_lock       (rb[4]),
      .rb_code       (rb[5]),
      .rb_acq        (rb[6]),
      .records       (rec),
      .irq_event     (irq_event),
      .irq           (irq)
  );

  // Second instance built without acquisition
  logic [ 19:0] na_araddr = '0;
  logic         na_arvalid = 1'b0;
  logic         na_arready;
  logic [ 31:0] na_rdata;
  logic [  1:0] na_rresp;
  logic         na_rvalid;
  logic         na_rready = 1'b0;
  logic         na_awready;
  logic         na_wready;
  logic [  1:0] na_bresp;
  logic         na_bvalid;
  logic [ 39:0] na_awaddr;
  logic [  7:0] na_awlen;
  logic [  2:0] na_awsize;
  logic [  1:0] na_awburst;
  logic [  3:0] na_awcache;
  logic [  2:0] na_awprot;
  logic         na_awvalid;
  logic [127:0] na_wdata;
  logic [ 15:0] na_wstrb;
  logic         na_wlast;
  logic         na_wvalid;
  logic         na_bready;
  logic         na_irq;
  bit           na_acq_req_seen = 1'b0;

  bbp_regbus_if rb_na[NUM_BUS] ();
  bbp_record_if #(.NUM_PROD(NUM_PROD)) rec_na ();

  assign rec_na.valid = '0;
  assign rec_na.data  = '0;
  assign rec_na.last  = '0;

  bbp_host #(
      .NUM_PROD  (NUM_PROD),
      .NUM_BANDS (NUM_BANDS),
      .NUM_SLICES(NUM_SLICES),
      .FFT_PATHS (FFT_PATHS),
      .HAS_ACQ   (1'b0)
  ) dut_no_acq (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr ('0),
      .s_axil_awprot (3'b000),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(na_awready),
      .s_axil_wdata  ('0),
      .s_axil_wstrb  ('0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (na_wready),
      .s_axil_bresp  (na_bresp),
      .s_axil_bvalid (na_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_araddr (na_araddr),
      .s_axil_arprot (3'b000),
      .s_axil_arvalid(na_arvalid),
      .s_axil_arready(na_arready),
      .s_axil_rdata  (na_rdata),
      .s_axil_rresp  (na_rresp),
      .s_axil_rvalid (na_rvalid),
      .s_axil_rready (na_rready),
      .m_axi_awaddr  (na_awaddr),
      .m_axi_awlen   (na_awlen),
      .m_axi_awsize  (na_awsize),
      .m_axi_awburst (na_awburst),
      .m_axi_awcache (na_awcache),
      .m_axi_awprot  (na_awprot),
      .m_axi_awvalid (na_awvalid),
      .m_axi_awready (1'b1),
      .m_axi_wdata   (na_wdata),
      .m_axi_wstrb   (na_wstrb),
      .m_axi_wlast   (na_wlast),
      .m_axi_wvalid  (na_wvalid),
      .m_axi_wready  (1'b1),
      .m_axi_bresp   (2'b00),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (na_bready),
      .rb_fe         (rb_na[0]),
      .rb_time       (rb_na[1]),
      .rb_sched      (rb_na[2]),
      .rb_loop       (rb_na[3]),
      .rb_lock       (rb_na[4]),
      .rb_code       (rb_na[5]),
      .rb_acq        (rb_na[6]),
      .records       (rec_na),
      .irq_event     ('0),
      .irq           (na_irq)
  );

  // Answer the second instance's buses
  for (genvar u = 0; u < NUM_BUS; u++) begin : g_na_unit
    always_ff @(posedge clk) begin
      rb_na[u].ack   <= rst_n && rb_na[u].req;
      rb_na[u].err   <= 1'b0;
      rb_na[u].rdata <= 32'h1234_0000 + 32'(u);
    end
  end

  always @(posedge clk) begin
    if (rb_na[6].req) na_acq_req_seen = 1'b1;
  end

  // Behavioural register units
  typedef struct {
    bit              we;
    logic [19:0]     addr;
    logic [31:0]     wdata;
    logic [3:0]      wstrb;
    longint unsigned cycle;
  } bus_access_t;

  bus_access_t unit_log[NUM_BUS][$];
  logic [31:0] unit_mem[logic [22:0]];
  int unsigned unit_delay_max = 4;
  int unsigned unit_fixed_delay[NUM_BUS];
  bit unit_silent[NUM_BUS];

  function automatic logic [31:0] unit_value(int u, logic [19:0] addr);
    logic [22:0] key;
    key = {3'(u), addr};
    if (unit_mem.exists(key)) return unit_mem[key];
    return {12'hA5A, addr} ^ {29'd0, 3'(u)};
  endfunction

  for (genvar u = 0; u < NUM_BUS; u++) begin : g_unit
    initial begin
      rb[u].ack   = 1'b0;
      rb[u].err   = 1'b0;
      rb[u].rdata = '0;
    end

    always begin
      bus_access_t access;
      int unsigned delay;
      bit aborted;
      bit refuse;
      logic [31:0] value;
      @(posedge clk);
      if (rst_n && rb[u].req) begin
        access.we = rb[u].we;
        access.addr = rb[u].addr;
        access.wdata = rb[u].wdata;
        access.wstrb = rb[u].wstrb;
        access.cycle = cycle;
        unit_log[u].push_back(access);
        refuse = (access.addr[11:0] == 12'hEE0);
        if (!unit_silent[u]) begin
          delay   = (unit_fixed_delay[u] != 0) ? unit_fixed_delay[u] : rnd_range(1, unit_delay_max);
          aborted = 1'b0;
          for (int k = 1; k < int'(delay); k++) begin
            @(posedge clk);
            if (!rst_n) aborted = 1'b1;
          end
          if (!aborted) begin
            value = unit_value(u, access.addr);
            if (access.we && !refuse) begin
              for (int b = 0; b < 4; b++) begin
                if (access.wstrb[b]) value[8*b+:8] = access.wdata[8*b+:8];
              end
              unit_mem[{3'(u), access.addr}] = value;
            end
            rb[u].ack   <= 1'b1;
            rb[u].err   <= refuse;
            rb[u].rdata <= (access.we || refuse) ? '0 : value;
            @(posedge clk);
            rb[u].ack   <= 1'b0;
            rb[u].err   <= 1'b0;
            rb[u].rdata <= '0;
          end
        end
      end
    end
  end

  // Region map
  function automatic int expected_bus(logic [19:0] addr);
    int unsigned channel;
    if (addr >= 20'h8_0000) return 5;
    if (addr >= 20'h1_0000 && addr < 20'h2_0000) begin
      channel = int'(addr[15:9]);
      if (channel >= NUM_CHANNELS) return BUS_NONE;
      if (addr[8:0] < 9'h100) return 2;
      if (addr[8:0] < 9'h180) return 3;
      return 4;
    end
    case (addr[19:12])
      8'h00:   return BUS_GLOBAL;
      8'h01:   return 0;
      8'h02:   return 1;
      8'h03:   return 2;
      8'h04:   return 3;
      8'h05:   return 6;
      8'h06:   return BUS_DMA;
      8'h07:   return 5;
      default: return BUS_NONE;
    endcase
  endfunction

  // Register port tasks
  longint unsigned last_write_take_cycle;
  longint unsigned last_read_take_cycle;
  longint unsigned last_read_resp_cycle;
  longint unsigned last_write_resp_cycle;

  // Log responses
  // The last kind is tracked for the port's choice rule.
  typedef struct {
    bit              write;
    longint unsigned cycle;
    logic [31:0]     rdata;
    logic [1:0]      resp;
  } port_event_t;

  port_event_t port_log[$];
  bit port_logging = 1'b0;
  bit write_went_last = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_went_last = 1'b0;
    end else if (s_axil_bvalid && s_axil_bready) begin
      write_went_last = 1'b1;
      if (port_logging) port_log.push_back('{1'b1, cycle, 32'h0, s_axil_bresp});
    end else if (s_axil_rvalid && s_axil_rready) begin
      write_went_last = 1'b0;
      if (port_logging) port_log.push_back('{1'b0, cycle, s_axil_rdata, s_axil_rresp});
    end
  end

  // Write one register
  // With skew, either the address or the data is offered up to two cycles after the other.
  task automatic axil_write(input logic [19:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp, input bit skew = 1'b1);
    int unsigned aw_lag;
    int unsigned w_lag;
    int unsigned waited;
    bit aw_done;
    bit w_done;
    bit done;

    // Draw the skew
    aw_lag = 0;
    w_lag  = 0;
    if (skew) begin
      if (rnd_range(0, 1) == 0) w_lag = rnd_range(0, 2);
      else aw_lag = rnd_range(0, 2);
    end

    // Offer address and data
    s_axil_awaddr  <= addr;
    s_axil_awvalid <= (aw_lag == 0);
    s_axil_wdata   <= data;
    s_axil_wstrb   <= strb;
    s_axil_wvalid  <= (w_lag == 0);
    waited  = 0;
    aw_done = 1'b0;
    w_done  = 1'b0;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) begin
        s_axil_awvalid <= 1'b0;
        aw_done = 1'b1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        s_axil_wvalid <= 1'b0;
        w_done = 1'b1;
      end
      if (aw_done && w_done) begin
        last_write_take_cycle = cycle;
      end else begin
        waited++;
        if (!aw_done && waited >= aw_lag) s_axil_awvalid <= 1'b1;
        if (!w_done && waited >= w_lag) s_axil_wvalid <= 1'b1;
        if (waited > 2000) begin
          check(1'b0, $sformatf("write 0x%05h not accepted", addr));
          s_axil_awvalid <= 1'b0;
          s_axil_wvalid  <= 1'b0;
          resp = 2'bxx;
          return;
        end
      end
    end

    // Take the response
    repeat (rnd_range(0, 2)) @(posedge clk);
    s_axil_bready <= 1'b1;
    waited = 0;
    done   = 1'b0;
    while (!done) begin
      @(posedge clk);
      if (s_axil_bvalid && s_axil_bready) begin
        resp = s_axil_bresp;
        last_write_resp_cycle = cycle;
        done = 1'b1;
      end
      waited++;
      if (waited > 2000) begin
        check(1'b0, $sformatf("write 0x%05h has no response", addr));
        resp = 2'bxx;
        done = 1'b1;
      end
    end
    s_axil_bready <= 1'b0;
  endtask

  task automatic axil_read(input logic [19:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    int unsigned waited;
    bit done;
    s_axil_araddr  <= addr;
    s_axil_arvalid <= 1'b1;
    waited = 0;
    done   = 1'b0;
    while (!done) begin
      @(posedge clk);
      if (s_axil_arvalid && s_axil_arready) begin
        s_axil_arvalid <= 1'b0;
        last_read_take_cycle = cycle;
        done = 1'b1;
      end
      waited++;
      if (!done && waited > 2000) begin
        check(1'b0, $sformatf("read 0x%05h not accepted", addr));
        s_axil_arvalid <= 1'b0;
        data = 'x;
        resp = 2'bxx;
        return;
      end
    end
    repeat (rnd_range(0, 2)) @(posedge clk);
    s_axil_rready <= 1'b1;
    waited = 0;
    done   = 1'b0;
    while (!done) begin
      @(posedge clk);
      if (s_axil_rvalid && s_axil_rready) begin
        data = s_axil_rdata;
        resp = s_axil_rresp;
        last_read_resp_cycle = cycle;
        done = 1'b1;
      end
      waited++;
      if (waited > 2000) begin
        check(1'b0, $sformatf("read 0x%05h has no response", addr));
        data = 'x;
        resp = 2'bxx;
        done = 1'b1;
      end
    end
    s_axil_rready <= 1'b0;
  endtask

  task automatic reg_write(input logic [19:0] addr, input logic [31:0] data,
                           input logic [1:0] expect_resp = AXI_RESP_OKAY);
    logic [1:0] resp;
    axil_write(addr, data, 4'hF, resp);
    check(resp === expect_resp, $sformatf(
          "write 0x%05h: response %0d, expected %0d", addr, resp, expect_resp));
  endtask

  task automatic reg_read(input logic [19:0] addr, output logic [31:0] data,
                          input logic [1:0] expect_resp = AXI_RESP_OKAY);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    check(resp === expect_resp, $sformatf(
          "read 0x%05h: response %0d, expected %0d", addr, resp, expect_resp));
  endtask

  task automatic reg_expect(input logic [19:0] addr, input logic [31:0] expected, string what);
    logic [31:0] data;
    reg_read(addr, data);
    check(data === expected, $sformatf(
          "%s (0x%05h) = 0x%08h, expected 0x%08h", what, addr, data, expected));
  endtask

  // Behavioural producers
  class record_item;
    int unsigned producer;
    int unsigned serial;
    logic [127:0] beats[$];
    bit admitted;
    bit found;
  endclass

  int unsigned next_serial = 1;
  record_item offer_q[NUM_PROD][$];
  record_item taken_list[$];
  record_item taken_by_serial[int unsigned];
  int unsigned taken_index[int unsigned];

  // Exact FIFO model
  // It holds while nothing leaves the FIFO.
  bit model_exact = 1'b0;
  int model_free = FIFO_BEATS;
  localparam int SURFACE_RESERVE = 448;
  int unsigned model_drops[REC_TYPES];
  int unsigned acq_wait_cycles = 0;

  function automatic record_item make_record(int unsigned producer, logic [7:0] rec_type,
                                             int unsigned length);
    record_item item;
    logic [127:0] beat;
    item = new();
    item.producer = producer;
    item.serial = next_serial++;
    for (int b = 0; b < int'(length); b++) begin
      beat = {rnd(), rnd(), rnd(), rnd()};
      if (b == 0) begin
        beat[7:0]   = rec_type;
        beat[15:8]  = 8'(length);
        beat[23:16] = 8'(rnd_range(0, NUM_CHANNELS - 1));
        beat[63:32] = item.serial;
      end
      item.beats.push_back(beat);
    end
    return item;
  endfunction

  function automatic record_item random_record(int unsigned producer);
    case (producer)
      0: return make_record(0, REC_CORR, 5);
      1: begin
        if (rnd_range(0, 3) == 0) return make_record(1, REC_MEAS_HEADER, 1);
        return make_record(1, REC_MEAS_CHANNEL, 3);
      end
      default: begin
        if (rnd_range(0, 1) == 0) return make_record(2, REC_ACQ_RESULT, rnd_range(1, 6));
        return make_record(2, REC_ACQ_SURFACE, 16);
      end
    endcase
  endfunction

  function automatic void offer(record_item item);
    offer_q[item.producer].push_back(item);
  endfunction

  // Drive producers
  record_item prod_cur[NUM_PROD];
  int unsigned prod_beat[NUM_PROD];
  bit prod_busy[NUM_PROD];
  int unsigned prod_gap_max = 3;
  int unsigned prod_gap[NUM_PROD];
  logic [NUM_PROD-1:0] prod_valid = '0;
  logic [NUM_PROD-1:0][127:0] prod_data = '0;
  logic [NUM_PROD-1:0] prod_last = '0;

  assign rec.valid = prod_valid;
  assign rec.data  = prod_data;
  assign rec.last  = prod_last;

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PROD; p++) begin
      if (!rst_n) begin
        prod_busy[p] = 1'b0;
        prod_gap[p]  = 0;
      end else begin
        if (prod_busy[p] && prod_valid[p] && rec.ready[p]) begin
          prod_beat[p]++;
          if (prod_beat[p] == prod_cur[p].beats.size()) begin
            prod_busy[p] = 1'b0;
            prod_gap[p]  = rnd_range(0, prod_gap_max);
          end
        end
        if (!prod_busy[p]) begin
          if (prod_gap[p] != 0) begin
            prod_gap[p]--;
          end else if (offer_q[p].size() != 0) begin
            prod_cur[p]  = offer_q[p].pop_front();
            prod_beat[p] = 0;
            prod_busy[p] = 1'b1;
          end
        end
      end
      prod_valid[p] <= prod_busy[p];
      prod_data[p]  <= prod_busy[p] ? prod_cur[p].beats[prod_beat[p]] : '0;
      prod_last[p]  <= prod_busy[p] && (prod_beat[p] + 1 == prod_cur[p].beats.size());
    end
  end

  // Monitor records as the host takes them
  // A header can be taken before its record is admitted. It then waits in the host, and the
  // producer stalls on its second beat until the admission. Records enter memory in admission
  // order, which the monitor takes from the record FIFO's admission strobe.
  bit mon_in_record[NUM_PROD];
  logic [127:0] mon_beats[NUM_PROD][$];
  bit mon_pending[NUM_PROD];
  bit mon_admitted[NUM_PROD];
  int unsigned mon_order[NUM_PROD];
  int unsigned admit_count = 0;
  int unsigned held_headers = 0;

  // Apply the exact model at an admission
  function automatic void model_admit(int unsigned p, logic [127:0] header);
    int length = int'(header[15:8]);
    if (!model_exact) return;
    if (p == 2 && header[7:0] == REC_ACQ_SURFACE) begin
      check(length + SURFACE_RESERVE <= model_free,
            "surface record taken without leaving the tracking share free");
      model_free -= length;
    end else if (p == 2) begin
      check(length <= model_free, "acquisition record taken without room");
      model_free -= length;
    end else if (length <= model_free) begin
      model_free -= length;
    end else begin
      model_drops[header[7:0]-1]++;
    end
  endfunction

  always @(posedge clk) begin
    record_item item;
    int unsigned serial;
    int unsigned admitted;
    admitted = NUM_PROD;
    if (rst_n && dut.u_recfifo.header_take) admitted = int'(dut.u_recfifo.pick);
    for (int p = 0; p < NUM_PROD; p++) begin
      if (!rst_n) begin
        mon_in_record[p] = 1'b0;
        mon_pending[p]   = 1'b0;
        mon_admitted[p]  = 1'b0;
        mon_beats[p].delete();
      end else begin
        if (mon_in_record[p] && mon_beats[p].size() > 1 && rec.valid[p] && !rec.ready[p]) begin
          check(1'b0, $sformatf("producer %0d stalled inside a record", p));
        end
        if (mon_in_record[p] && mon_admitted[p] && rec.valid[p] && !rec.ready[p]) begin
          check(1'b0, $sformatf("producer %0d stalled after its admission", p));
        end
        if (model_exact && p == 2 && rec.valid[p] && !rec.ready[p] && !mon_admitted[p] &&
            (!mon_in_record[p] || mon_pending[p])) begin
          acq_wait_cycles++;
        end

        // Admit a held header
        if (admitted == p && mon_pending[p]) begin
          mon_pending[p]  = 1'b0;
          mon_admitted[p] = mon_in_record[p];
          mon_order[p]    = admit_count++;
          model_admit(p, mon_beats[p][0]);
          if (!mon_in_record[p]) begin
            serial = mon_beats[p][0][63:32];
            taken_index[serial] = mon_order[p];
          end
        end else if (admitted == p) begin
          check(rec.valid[p] && rec.ready[p] && !mon_in_record[p], $sformatf(
                "producer %0d admitted without an offered header", p));
        end

        if (rec.valid[p] && rec.ready[p]) begin
          if (!mon_in_record[p]) begin
            check(!mon_pending[p], $sformatf("producer %0d offered past a held header", p));
            mon_beats[p].delete();
            if (admitted == p) begin
              mon_admitted[p] = 1'b1;
              mon_order[p]    = admit_count++;
              model_admit(p, rec.data[p]);
            end else begin
              mon_pending[p]  = 1'b1;
              mon_admitted[p] = 1'b0;
              held_headers++;
            end
          end else begin
            check(mon_admitted[p], $sformatf("producer %0d beat taken before admission", p));
          end
          mon_beats[p].push_back(rec.data[p]);
          mon_in_record[p] = !rec.last[p];
          if (rec.last[p]) begin
            serial = mon_beats[p][0][63:32];
            if (taken_by_serial.exists(serial)) begin
              check(1'b0, $sformatf("record %0d taken twice", serial));
            end
            item = new();
            item.producer = p;
            item.serial = serial;
            item.beats = mon_beats[p];
            if (!mon_pending[p]) taken_index[serial] = mon_order[p];
            taken_list.push_back(item);
            taken_by_serial[serial] = item;
            mon_admitted[p] = 1'b0;
          end
        end
      end
    end
  end

  // Tracking producers wait one record
  // The wait runs from the header's first offer to its admission, also while the header is held.
  int unsigned header_wait [NUM_PROD];
  int unsigned longest_wait[NUM_PROD];

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PROD; p++) begin
      if (!rst_n || !rec.valid[p] || rec.ready[p] || (mon_in_record[p] && !mon_pending[p])) begin
        header_wait[p] = 0;
      end else begin
        header_wait[p]++;
        if (header_wait[p] > longest_wait[p]) longest_wait[p] = header_wait[p];
        if (p != 2 && header_wait[p] > 16 + 3 + 5 + 2) begin
          check(1'b0, $sformatf("producer %0d waited %0d cycles for its header", p, header_wait[p]
                ));
        end
      end
    end
  end

  // Memory model
  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
  } burst_t;

  typedef struct {
    longint unsigned due;
    logic [1:0]      resp;
    longint unsigned addr;
    int unsigned     beats;
  } response_t;

  burst_t aw_fifo[$];
  logic [127:0] w_data_fifo[$];
  bit w_last_fifo[$];
  response_t b_fifo[$];
  logic [127:0] mem[longint unsigned];
  longint unsigned mem_ok_cycle[longint unsigned];
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned b_delay_max = 0;
  int unsigned burst_count = 0;
  int error_burst = -1;
  int unsigned error_hold = 0;
  longint unsigned error_addr = 0;
  longint unsigned last_b_cycle = 0;
  longint unsigned buffer_base = 0;
  longint unsigned buffer_size = 0;
  logic [3:0] expect_awcache = 4'h3;
  logic [2:0] expect_awprot = 3'h0;

  always @(posedge clk) begin
    burst_t burst;
    response_t response;
    longint unsigned unit;
    if (!rst_n) begin
      aw_fifo.delete();
      w_data_fifo.delete();
      w_last_fifo.delete();
      b_fifo.delete();
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        burst.addr  = m_axi_awaddr;
        burst.beats = int'(m_axi_awlen) + 1;
        check(m_axi_awsize == 3'd4, "AWSIZE is not 16 bytes");
        check(m_axi_awburst == AXI_BURST_INCR, "AWBURST is not INCR");
        check(m_axi_awaddr[3:0] == 4'h0, "burst not 16-byte aligned");
        check(burst.beats <= 16, "burst longer than 16 beats");
        check((m_axi_awaddr[11:0] + 16 * burst.beats) <= 4096, $sformatf(
              "burst at 0x%010h of %0d beats crosses 4 KB", m_axi_awaddr, burst.beats));
        check(
            m_axi_awaddr >= buffer_base &&
              m_axi_awaddr + 16 * burst.beats <= buffer_base + buffer_size,
            $sformatf("burst at 0x%010h of %0d beats outside the buffer", m_axi_awaddr, burst.beats
            ));
        check(m_axi_awcache == expect_awcache && m_axi_awprot == expect_awprot,
              "AWCACHE or AWPROT differs from DMA_CTRL");
        aw_fifo.push_back(burst);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        check(m_axi_wstrb == '1, "WSTRB not all ones");
        w_data_fifo.push_back(m_axi_wdata);
        w_last_fifo.push_back(m_axi_wlast);
      end
      if (m_axi_bvalid && m_axi_bready) begin
        response = b_fifo.pop_front();
        last_b_cycle = cycle;
        for (int b = 0; b < int'(response.beats); b++) begin
          unit = (response.addr >> 4) + b;
          if (response.resp == AXI_RESP_OKAY) mem_ok_cycle[unit] = cycle;
        end
      end

      // Complete bursts whose beats are all in
      while (aw_fifo.size() != 0 && w_data_fifo.size() >= aw_fifo[0].beats) begin
        burst = aw_fifo.pop_front();
        response.resp = (int'(burst_count) == error_burst) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        if (response.resp != AXI_RESP_OKAY) error_addr = burst.addr;
        for (int b = 0; b < int'(burst.beats); b++) begin
          check(w_last_fifo[0] == (b == int'(burst.beats) - 1), "WLAST misplaced");
          if (response.resp == AXI_RESP_OKAY) mem[(burst.addr>>4)+b] = w_data_fifo[0];
          void'(w_data_fifo.pop_front());
          void'(w_last_fifo.pop_front());
        end
        response.due = cycle + rnd_range(0, b_delay_max);
        if (error_burst >= 0 && int'(burst_count) > error_burst) response.due += error_hold;
        response.addr  = burst.addr;
        response.beats = burst.beats;
        b_fifo.push_back(response);
        burst_count++;
      end

      m_axi_awready <= rnd_range(0, 99) < aw_ready_pct;
      m_axi_wready  <= rnd_range(0, 99) < w_ready_pct;
      if (b_fifo.size() != 0 && b_fifo[0].due <= cycle) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bresp  <= b_fifo[0].resp;
      end else begin
        m_axi_bvalid <= 1'b0;
      end
    end
  end

  // Firmware buffer view
  longint unsigned fw_read = 0;
  int last_found_index = -1;
  int unsigned records_found = 0;
  int unsigned type_found[REC_TYPES];
  int unsigned type_taken[REC_TYPES];

  task automatic program_buffer(longint unsigned base, longint unsigned size);
    buffer_base = base;
    buffer_size = size;
    reg_write(A_DMA_BASE_LO, 32'(base));
    reg_write(A_DMA_BASE_HI, 32'(base >> 32));
    reg_write(A_DMA_SIZE, 32'(size));
    reg_write(A_DMA_RD_INDEX, 32'd0);
    reg_write(A_DMA_WR_INDEX, 32'd0);
    fw_read = 0;
  endtask

  task automatic consume(input bit advance_read = 1'b1);
    logic [31:0] write_index;
    logic [127:0] header;
    longint unsigned unit;
    int length;
    int unsigned serial;
    record_item item;
    reg_read(A_DMA_WR_INDEX, write_index);
    while (fw_read != longint'(write_index)) begin
      unit = (buffer_base + fw_read) >> 4;
      if (!mem_ok_cycle.exists(unit)) begin
        check(1'b0, $sformatf(
              "write index 0x%0h covers offset 0x%0h without an OKAY response", write_index, fw_read
              ));
        fw_read = write_index;
        break;
      end
      header = mem[unit];
      length = int'(header[15:8]);
      serial = header[63:32];
      if (!taken_by_serial.exists(serial)) begin
        check(1'b0, $sformatf("record %0d at offset 0x%0h was never offered", serial, fw_read));
        fw_read = write_index;
        break;
      end
      item = taken_by_serial[serial];
      check(!item.found, $sformatf("record %0d written twice", serial));
      check(int'(taken_index[serial]) > last_found_index, $sformatf(
            "record %0d out of order", serial));
      last_found_index = taken_index[serial];
      check(length == item.beats.size(), $sformatf("record %0d length differs", serial));
      for (int b = 0; b < length; b++) begin
        unit = (buffer_base + ((fw_read + 16 * b) % buffer_size)) >> 4;
        check(mem_ok_cycle.exists(unit) && mem_ok_cycle[unit] <= last_read_resp_cycle, $sformatf(
              "record %0d beat %0d published before its OKAY", serial, b));
        check(mem.exists(unit) && mem[unit] === item.beats[b], $sformatf(
              "record %0d beat %0d differs", serial, b));
        mem_ok_cycle.delete(unit);
      end
      item.found = 1'b1;
      records_found++;
      type_found[item.beats[0][7:0]-1]++;
      fw_read = (fw_read + 16 * length) % buffer_size;
    end
    if (advance_read) reg_write(A_DMA_RD_INDEX, 32'(fw_read));
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_dma_idle(int unsigned limit = 20000);
    logic [31:0] level;
    logic [31:0] status;
    int unsigned tries;
    tries = 0;
    do begin
      wait_cycles(20);
      reg_read(A_FIFO_LEVEL, level);
      reg_read(A_DMA_STATUS, status);
      tries++;
    end while ((level != 0 || status[2]) && tries < limit / 20);
    check(level == 0 && !status[2], "DMA did not drain the FIFO");
  endtask

  task automatic wait_offers_done();
    int unsigned tries;
    tries = 0;
    while ((offer_q[0].size() + offer_q[1].size() + offer_q[2].size() != 0 || prod_busy[0] ||
            prod_busy[1] || prod_busy[2]) && tries < 200000) begin
      @(posedge clk);
      tries++;
    end
    check(tries < 200000, "producers did not finish");
  endtask

  task automatic reset_books();
    taken_list.delete();
    taken_by_serial.delete();
    taken_index.delete();
    last_found_index = -1;
    records_found = 0;
    for (int t = 0; t < REC_TYPES; t++) begin
      type_found[t]  = 0;
      type_taken[t]  = 0;
      model_drops[t] = 0;
    end
    mem.delete();
    mem_ok_cycle.delete();
  endtask

  // Account for every record
  int unsigned total_fifo_drops;
  int unsigned total_buffer_drops;

  task automatic check_accounting(string what);
    logic [31:0] fifo_drops;
    logic [31:0] buffer_drops;
    total_fifo_drops   = 0;
    total_buffer_drops = 0;
    for (int t = 0; t < REC_TYPES; t++) type_taken[t] = 0;
    foreach (taken_list[i]) type_taken[taken_list[i].beats[0][7:0]-1]++;
    for (int t = 0; t < REC_TYPES; t++) begin
      reg_read(A_DROP_FIFO + 20'(4 * t), fifo_drops);
      reg_read(A_DROP_BUFFER + 20'(4 * t), buffer_drops);
      total_fifo_drops += fifo_drops;
      total_buffer_drops += buffer_drops;
      check(type_found[t] + fifo_drops + buffer_drops == type_taken[t], $sformatf(
            "%s: type %0d taken %0d, written %0d, dropped %0d + %0d",
            what,
            t + 1,
            type_taken[t],
            type_found[t],
            fifo_drops,
            buffer_drops
            ));
    end
  endtask

  task automatic clear_drop_counters();
    for (int t = 0; t < REC_TYPES; t++) begin
      reg_write(A_DROP_FIFO + 20'(4 * t), 32'd0);
      reg_write(A_DROP_BUFFER + 20'(4 * t), 32'd0);
    end
  endtask

  // Check readies in reset
  int unsigned reset_edges = 0;

  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    if (!rst_n && reset_edges != 0) begin
      if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid) begin
        check(1'b0, "AXI-Lite ready or valid high in reset");
      end
      if (m_axi_awvalid || m_axi_wvalid) check(1'b0, "AXI master valid high in reset");
      if (rec.ready != '0) check(1'b0, "record ready high in reset");
    end
  end

  // Tests
  task automatic test_global_registers();
    logic [31:0] data;
    logic [ 1:0] resp;
    $display("[%0d] global registers", cycle);

    // Check the identity registers
    reg_expect(A_ID, 32'h424F_4252, "ID");
    reg_expect(A_VERSION, 32'h0001_0000, "VERSION");
    reg_expect(A_BUILD, {8'(NUM_CHANNELS), 8'(FFT_PATHS), 8'(NUM_SLICES), 8'(NUM_BANDS)}, "BUILD");

    // Write SCRATCH with strobes
    reg_expect(A_SCRATCH, 32'h0, "SCRATCH after reset");
    reg_write(A_SCRATCH, 32'hDEAD_BEEF);
    reg_expect(A_SCRATCH, 32'hDEAD_BEEF, "SCRATCH");
    axil_write(A_SCRATCH, 32'h1122_3344, 4'b0101, resp);
    check(resp == AXI_RESP_OKAY, "SCRATCH strobe write");
    reg_expect(A_SCRATCH, 32'hDE22_BE44, "SCRATCH after strobed write");

    // Refuse a write to ID
    reg_write(A_ID, 32'h0, AXI_RESP_SLVERR);
    reg_expect(A_ID, 32'h424F_4252, "ID after refused write");

    // Check the DMA reset values
    reg_expect(A_DMA_CTRL, 32'h0000_0030, "DMA_CTRL reset");
    reg_expect(A_DMA_STATUS, 32'h0, "DMA_STATUS reset");
    reg_expect(A_IRQ_COAL_COUNT, 32'd1, "IRQ_COAL_COUNT reset");
    reg_expect(A_IRQ_COAL_TIMEOUT, 32'd0, "IRQ_COAL_TIMEOUT reset");

    // Check the base register widths
    reg_write(A_DMA_BASE_LO, 32'h1234_567F);
    reg_expect(A_DMA_BASE_LO, 32'h1234_5670, "DMA_BASE_LO low bits");
    reg_write(A_DMA_BASE_HI, 32'hFFFF_FFAB);
    reg_expect(A_DMA_BASE_HI, 32'h0000_00AB, "DMA_BASE_HI width");
    reg_read(A_DMA_STATUS, data);
  endtask

  task automatic test_routing();
    logic [19:0] addresses[$];
    logic [31:0] data;
    logic [31:0] value;
    logic [1:0] resp;
    int bus;
    $display("[%0d] register routing", cycle);

    // Pick addresses at region edges
    addresses = '{
        20'h0_1000,
        20'h0_1FFC,
        20'h0_2000,
        20'h0_2ABC,
        20'h0_3000,
        20'h0_3FFC,
        20'h0_4000,
        20'h0_4FFC,
        20'h0_5000,
        20'h0_5FFC,
        20'h0_7000,
        20'h0_7FFC,
        20'h1_0000,
        20'h1_00FC,
        20'h1_0100,
        20'h1_017C,
        20'h1_0180,
        20'h1_01FC,
        20'h1_3E00,
        20'h1_3FFC,
        20'h1_2A84,
        20'h8_0000,
        20'hA_BCD0,
        20'hF_FFFC
    };

    // Route each address
    foreach (addresses[i]) begin
      bus = expected_bus(addresses[i]);
      for (int u = 0; u < NUM_BUS; u++) unit_log[u].delete();
      value = rnd();
      reg_write(addresses[i], value);
      reg_read(addresses[i], data);
      check(data == value, $sformatf(
            "0x%05h reads 0x%08h after writing 0x%08h", addresses[i], data, value));
      for (int u = 0; u < NUM_BUS; u++) begin
        check(unit_log[u].size() == ((u == bus) ? 2 : 0), $sformatf(
              "0x%05h reached bus %0d %0d times (expected bus %0d)",
              addresses[i],
              u,
              unit_log[u].size(),
              bus
              ));
      end
      if (bus >= 0 && unit_log[bus].size() == 2) begin
        check(
            unit_log[bus][0].we && unit_log[bus][0].addr == addresses[i] &&
              unit_log[bus][0].wdata == value && unit_log[bus][0].wstrb == 4'hF,
            $sformatf("0x%05h write forwarded wrongly", addresses[i]));
        check(!unit_log[bus][1].we && unit_log[bus][1].addr == addresses[i], $sformatf(
              "0x%05h read forwarded wrongly", addresses[i]));
      end
    end

    // Check byte lanes
    axil_write(20'h0_3013, 32'hAABB_CCDD, 4'b0010, resp);
    check(resp == AXI_RESP_OKAY, "strobed unit write");
    check(
        unit_log[2].size() != 0 && unit_log[2][$].addr == 20'h0_3010 &&
          unit_log[2][$].wstrb == 4'b0010,
        "unit write strobes or alignment");

    // Unit refusals
    reg_write(20'h0_4EE0, 32'h1, AXI_RESP_SLVERR);
    reg_read(20'h0_4EE0, data, AXI_RESP_SLVERR);
    check(data == 0, "refused read returns zero");

    // Slowest legal acknowledge
    unit_fixed_delay[1] = REGBUS_TIMEOUT - 1;
    reg_write(20'h0_2040, 32'h5555_AAAA);
    reg_expect(20'h0_2040, 32'h5555_AAAA, "unit with the slowest acknowledge");
    unit_fixed_delay[1] = 0;
  endtask

  task automatic test_timeout();
    logic [31:0] data;
    longint unsigned request_cycle;
    $display("[%0d] register bus timeout", cycle);
    $assertoff;
    unit_silent[4] = 1'b1;
    unit_log[4].delete();
    reg_read(20'h1_0184, data, AXI_RESP_SLVERR);
    check(unit_log[4].size() == 1, "timed out request reached the lock bus once");
    if (unit_log[4].size() == 1) begin
      request_cycle = unit_log[4][0].cycle;
      check(last_read_resp_cycle >= request_cycle + REGBUS_TIMEOUT, $sformatf(
            "SLVERR after %0d cycles, expected %0d",
            last_read_resp_cycle - request_cycle,
            REGBUS_TIMEOUT
            ));
    end
    unit_silent[4] = 1'b0;
    wait_cycles(4);
    $asserton;
    reg_write(20'h1_0188, 32'h77);
    reg_expect(20'h1_0188, 32'h77, "lock bus after a timeout");
  endtask

  task automatic test_unmapped();
    logic [19:0] addresses[$];
    logic [31:0] data;
    $display("[%0d] unmapped addresses", cycle);
    addresses = '{
        20'h0_0010,
        20'h0_0FFC,
        20'h0_6024,
        20'h0_603C,
        20'h0_6054,
        20'h0_6090,
        20'h0_6FFC,
        20'h0_8000,
        20'h0_FFFC,
        20'h1_4000,
        20'h1_FFFC,
        20'h2_0000,
        20'h7_FFFC
    };
    foreach (addresses[i]) begin
      for (int u = 0; u < NUM_BUS; u++) unit_log[u].delete();
      reg_read(addresses[i], data, AXI_RESP_SLVERR);
      check(data == 0, $sformatf("unmapped 0x%05h reads 0x%08h", addresses[i], data));
      reg_write(addresses[i], 32'hFFFF_FFFF, AXI_RESP_SLVERR);
      for (int u = 0; u < NUM_BUS; u++) begin
        check(unit_log[u].size() == 0, $sformatf("unmapped 0x%05h reached bus %0d", addresses[i], u
              ));
      end
    end
    reg_write(A_FIFO_LEVEL, 32'h1, AXI_RESP_SLVERR);
    reg_write(A_RECORDS, 32'h1, AXI_RESP_SLVERR);
  endtask

  task automatic test_no_acquisition();
    int unsigned waited;
    $display("[%0d] build without acquisition", cycle);
    na_araddr  <= 20'h0_5010;
    na_arvalid <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(na_arvalid && na_arready) && waited < 100);
    na_arvalid <= 1'b0;
    na_rready  <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(na_rvalid && na_rready) && waited < 100);
    check(na_rvalid && na_rresp == AXI_RESP_SLVERR, "acquisition region without acquisition");
    na_rready  <= 1'b0;
    na_araddr  <= A_BUILD;
    na_arvalid <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(na_arvalid && na_arready) && waited < 100);
    na_arvalid <= 1'b0;
    na_rready  <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!(na_rvalid && na_rready) && waited < 200);
    check(
        na_rresp == AXI_RESP_OKAY &&
          na_rdata == {8'(NUM_CHANNELS), 8'd0, 8'(NUM_SLICES), 8'(NUM_BANDS)},
        $sformatf("BUILD without acquisition reads 0x%08h", na_rdata));
    na_rready <= 1'b0;
    check(!na_acq_req_seen, "acquisition bus requested in a build without it");
  endtask

  task automatic test_same_cycle();
    logic [1:0] write_resp;
    logic [1:0] read_resp;
    logic [31:0] read_data;
    logic [19:0] pairs[$];
    int unsigned writes_first;
    int unsigned reads_first;
    $display("[%0d] same-cycle read and write", cycle);
    writes_first = 0;
    reads_first = 0;
    pairs = '{
        A_SCRATCH,
        A_SCRATCH,
        20'h0_3044,
        20'h0_3044,
        A_SCRATCH,
        20'h0_1200,
        20'h1_0110,
        A_IRQ_ENABLE,
        A_SCRATCH,
        A_SCRATCH,
        20'h0_3044,
        20'h0_3044
    };
    for (int i = 0; i < pairs.size(); i += 2) begin
      logic [31:0] mask;
      logic [31:0] value;
      logic [31:0] old_value;
      bit write_first;

      // Set the last kind
      mask = (pairs[i] == A_IRQ_ENABLE) ? 32'hFFF : 32'hFFFF_FFFF;
      if (rnd_range(0, 1) == 0) begin
        old_value = rnd() & mask;
        reg_write(pairs[i], old_value);
      end else begin
        reg_read(pairs[i+1], old_value);
      end
      value = rnd() & mask;
      @(posedge clk);
      write_first = !write_went_last;
      if (write_first) writes_first++;
      else reads_first++;
      fork
        axil_write(pairs[i], value, 4'hF, write_resp, 1'b0);
        axil_read(pairs[i+1], read_data, read_resp);
      join
      check(write_resp == AXI_RESP_OKAY && read_resp == AXI_RESP_OKAY, "same-cycle responses");
      if (write_first) begin
        check(last_write_resp_cycle < last_read_resp_cycle,
              "write not served first after a read went last");
      end else begin
        check(last_read_resp_cycle < last_write_resp_cycle,
              "read not served first after a write went last");
      end
      if (pairs[i] == pairs[i+1]) begin
        check(read_data == (write_first ? value : old_value), $sformatf(
              "same-cycle read of 0x%05h returns 0x%08h, expected 0x%08h",
              pairs[i],
              read_data,
              write_first ? value : old_value
              ));
      end
    end
    check(writes_first > 0 && reads_first > 0, $sformatf(
          "same-cycle pairs won %0d times by the write and %0d by the read, expected both",
          writes_first,
          reads_first
          ));
  endtask

  task automatic test_fifo_full();
    logic [31:0] data;
    record_item acq;
    int unsigned expected_records;
    $display("[%0d] record FIFO full, DMA disabled", cycle);
    reset_books();
    program_buffer(40'h10_0000_0000, 40'h4000);
    model_free = FIFO_BEATS;
    model_exact = 1'b1;
    acq_wait_cycles = 0;

    // Fill to two free beats, then fit exactly
    for (int i = 0; i < 102; i++) offer(make_record(0, REC_CORR, 5));
    wait_offers_done();
    wait_cycles(10);
    check(model_free == 2, $sformatf("model shows %0d free beats", model_free));
    offer(make_record(1, REC_MEAS_CHANNEL, 3));
    offer(make_record(1, REC_MEAS_HEADER, 1));
    offer(make_record(1, REC_MEAS_CHANNEL, 3));
    offer(make_record(1, REC_MEAS_HEADER, 1));
    offer(make_record(1, REC_MEAS_HEADER, 1));
    wait_offers_done();
    wait_cycles(10);
    check(model_free == 0 && model_drops[2] == 2 && model_drops[1] == 1, $sformatf(
          "model shows %0d free beats", model_free));

    // Keep offering into a full FIFO
    for (int i = 0; i < 20; i++) offer(make_record(0, REC_CORR, 5));
    for (int i = 0; i < 20; i++) offer(make_record(1, REC_MEAS_CHANNEL, 3));
    wait_offers_done();

    // Acquisition waits rather than drops
    acq = make_record(2, REC_ACQ_SURFACE, 16);
    offer(acq);
    wait_cycles(200);
    check(acq_wait_cycles >= 150, "acquisition record not held back while the FIFO is full");
    check(!taken_by_serial.exists(acq.serial), "acquisition record taken without room");
    offer(make_record(0, REC_CORR, 5));
    wait_cycles(40);
    model_exact = 1'b0;

    reg_read(A_DROP_FIFO, data);
    check(data == model_drops[0], $sformatf("DROP_FIFO[1] %0d, model %0d", data, model_drops[0]));
    reg_read(A_DROP_FIFO + 20'h4, data);
    check(data == model_drops[1], $sformatf("DROP_FIFO[2] %0d, model %0d", data, model_drops[1]));
    reg_read(A_DROP_FIFO + 20'h8, data);
    check(data == model_drops[2], $sformatf("DROP_FIFO[3] %0d, model %0d", data, model_drops[2]));
    reg_read(A_FIFO_LEVEL, data);
    check(data == FIFO_BEATS - model_free, $sformatf(
          "FIFO_LEVEL %0d, model %0d", data, FIFO_BEATS - model_free));

    // Drain and check content and order
    reg_write(A_DMA_CTRL, 32'h31);
    wait_offers_done();
    wait_dma_idle();
    consume();
    check(taken_by_serial.exists(acq.serial) && taken_by_serial[acq.serial].found,
          "acquisition record written after the FIFO drained");
    check_accounting("FIFO full");
    expected_records = 0;
    foreach (taken_list[i]) if (taken_list[i].found) expected_records++;
    reg_read(A_RECORDS, data);
    check(data == expected_records, $sformatf("RECORDS %0d, expected %0d", data, expected_records));
    reg_write(A_DMA_CTRL, 32'h30);
    clear_drop_counters();
  endtask

  // Hold surfaces for the tracking share
  task automatic test_surface_share();
    record_item surface;
    record_item fitting;
    record_item channel;
    $display("[%0d] surface share of the record FIFO, DMA disabled", cycle);
    reset_books();
    program_buffer(40'h10_0000_0000, 40'h4000);
    model_free  = FIFO_BEATS;
    model_exact = 1'b1;

    // Leave 452 free beats
    // This is four short of a surface record and its share.
    for (int i = 0; i < 12; i++) offer(make_record(0, REC_CORR, 5));
    wait_offers_done();
    wait_cycles(10);
    surface = make_record(2, REC_ACQ_SURFACE, 9);
    offer(surface);
    wait_cycles(100);
    check(!taken_by_serial.exists(surface.serial),
          "surface record held while fewer than 457 beats are free");
    channel = make_record(1, REC_MEAS_CHANNEL, 3);
    offer(channel);
    for (int i = 0; i < 200 && (offer_q[1].size() != 0 || prod_busy[1]); i++) @(posedge clk);
    wait_cycles(10);
    check(taken_by_serial.exists(channel.serial) && model_drops[2] == 0,
          "tracking record taken while a surface record waits");
    check(!taken_by_serial.exists(surface.serial), "surface record still held");

    // Start with 457 free beats
    model_exact = 1'b0;
    reg_write(A_DMA_CTRL, 32'h31);
    wait_offers_done();
    wait_dma_idle();
    consume();
    check(taken_by_serial.exists(surface.serial), "held surface record written once room returns");
    reg_write(A_DMA_CTRL, 32'h30);
    wait_dma_idle();
    check_accounting("surface share");
    reset_books();
    model_free  = FIFO_BEATS;
    model_exact = 1'b1;
    for (int i = 0; i < 11; i++) offer(make_record(0, REC_CORR, 5));
    wait_offers_done();
    wait_cycles(10);
    fitting = make_record(2, REC_ACQ_SURFACE, 9);
    offer(fitting);
    wait_cycles(40);
    check(taken_by_serial.exists(fitting.serial) && model_free == 448,
          "surface record taken when exactly its share plus 448 beats are free");
    model_exact = 1'b0;
    reg_write(A_DMA_CTRL, 32'h31);
    wait_offers_done();
    wait_dma_idle();
    consume();
    check_accounting("surface share, fitting");
    reg_write(A_DMA_CTRL, 32'h30);
    clear_drop_counters();
  endtask

  task automatic test_buffer_full();
    logic [31:0] data;
    int unsigned model_position;
    int unsigned model_written;
    int unsigned model_dropped;
    int free;
    $display("[%0d] memory buffer full", cycle);
    reset_books();
    program_buffer(40'h00_0000_1000, 40'h200);
    reg_write(A_DMA_CTRL, 32'h31);
    for (int i = 0; i < 12; i++) offer(make_record(0, REC_CORR, 5));
    wait_offers_done();
    wait_dma_idle();

    // Fill the buffer once
    model_position = 0;
    model_written  = 0;
    model_dropped  = 0;
    for (int i = 0; i < 12; i++) begin
      free = (0 - int'(model_position) - 16 + 512) % 512;
      if (80 <= free) begin
        model_position = (model_position + 80) % 512;
        model_written++;
      end else begin
        model_dropped++;
      end
    end
    reg_read(A_DROP_BUFFER, data);
    check(data == model_dropped, $sformatf("DROP_BUFFER[1] %0d, model %0d", data, model_dropped));
    reg_read(A_DMA_WR_INDEX, data);
    check(data == model_position, $sformatf("DMA_WR_INDEX 0x%0h, model 0x%0h", data, model_position
          ));
    consume();
    check(records_found == model_written, $sformatf(
          "%0d records written, model %0d", records_found, model_written));

    // Check room after a read
    for (int i = 0; i < 4; i++) offer(make_record(1, REC_MEAS_CHANNEL, 3));
    wait_offers_done();
    wait_dma_idle();
    consume();
    check_accounting("buffer full");
    reg_read(A_IRQ_STATUS, data);
    check(data[IRQ_DMA_DROP], "IRQ_DMA_DROP not raised by buffer drops");
    reg_write(A_IRQ_STATUS, 32'hFFF);
    reg_write(A_DMA_CTRL, 32'h30);
    clear_drop_counters();
  endtask

  task automatic test_random_traffic(int unsigned records, int unsigned pressure);
    logic [31:0] data;
    int unsigned offered;
    $display("[%0d] random traffic, %0d records, memory ready %0d%%", cycle, records, pressure);
    reset_books();
    program_buffer(40'h00_8765_4F00, 40'h900);
    expect_awcache = 4'hB;
    expect_awprot  = 3'h2;
    reg_write(A_DMA_CTRL, 32'h0000_02B1);
    aw_ready_pct = pressure;
    w_ready_pct = pressure;
    b_delay_max = (pressure < 50) ? 40 : 6;
    prod_gap_max = 4;
    offered = 0;
    while (offered < records) begin
      for (int p = 0; p < NUM_PROD; p++) begin
        if (offer_q[p].size() < 2 && offered < records && rnd_range(0, 3) != 0) begin
          offer(random_record(p));
          offered++;
        end
      end
      wait_cycles(rnd_range(1, 12));
      if (rnd_range(0, (pressure > 50) ? 3 : 15) == 0) consume();
    end
    wait_offers_done();
    aw_ready_pct = 100;
    w_ready_pct  = 100;
    b_delay_max  = 2;
    wait_dma_idle();
    consume();
    check(records_found > 0, "no record reached memory");
    check_accounting("random traffic");
    $display("[%0d] %0d of %0d records written, %0d dropped at admission, %0d for a full buffer",
             cycle, records_found, taken_list.size(), total_fifo_drops, total_buffer_drops);
    check(total_fifo_drops != 0 || pressure > 50, "no admission drop under heavy backpressure");
    reg_read(A_DMA_STATUS, data);
    check(data[0] == 1'b0, "DMA error without an error response");
    reg_write(A_DMA_CTRL, 32'h30);
    expect_awcache = 4'h3;
    expect_awprot  = 3'h0;
    clear_drop_counters();
    prod_gap_max = 3;
  endtask

  bit early_restart_tried = 1'b0;

  task automatic test_error_stop();
    logic [31:0] data;
    logic [31:0] write_index;
    int unsigned tries;
    $display("[%0d] write error response and restart", cycle);
    reset_books();
    program_buffer(40'h03_0000_0000, 40'h4000);
    reg_write(A_IRQ_ENABLE, 32'h1 << IRQ_DMA_ERROR);
    aw_ready_pct = 70;
    w_ready_pct  = 70;
    b_delay_max  = 10;
    error_burst  = int'(burst_count) + 7;
    error_hold   = 300;
    reg_write(A_DMA_CTRL, 32'h31);
    for (int i = 0; i < 30; i++) offer(random_record(rnd_range(0, 1)));
    tries = 0;
    do begin
      wait_cycles(10);
      tries++;
    end while (!irq && tries < 2000);
    check(irq, "irq not raised by a write error");
    reg_read(A_IRQ_STATUS, data);
    check(data[IRQ_DMA_ERROR], "IRQ_DMA_ERROR not set");

    // Ignore an early restart
    reg_read(A_DMA_STATUS, data);
    if (!data[1]) begin
      reg_write(A_DMA_STATUS, 32'h1);
      reg_read(A_DMA_STATUS, data);
      check(data[0], "error cleared before the DMA stopped");
      early_restart_tried = 1'b1;
    end
    tries = 0;
    do begin
      reg_read(A_DMA_STATUS, data);
      tries++;
    end while (!data[1] && tries < 200);
    check(data[0] && data[1] && data[5:4] == AXI_RESP_SLVERR, $sformatf(
          "DMA_STATUS 0x%08h after the error", data));

    // The failed record stays unpublished
    consume(1'b0);
    reg_read(A_DMA_WR_INDEX, write_index);
    check(error_addr >= buffer_base + write_index && error_addr < buffer_base + write_index + 256,
          $sformatf(
          "write index 0x%0h does not stop at the failed burst 0x%0h", write_index, error_addr));
    wait_cycles(100);
    reg_expect(A_DMA_WR_INDEX, write_index, "write index while stopped");

    // Restart from the failed record
    reg_write(A_IRQ_STATUS, 32'h1 << IRQ_DMA_ERROR);
    check(!irq, "irq still high after clearing its status");
    reg_write(A_DMA_STATUS, 32'h1);
    wait_offers_done();
    wait_dma_idle();
    consume();
    reg_read(A_DMA_STATUS, data);
    check(data[0] == 1'b0, "DMA error not cleared");
    foreach (taken_list[i]) begin
      check(taken_list[i].found, $sformatf("record %0d lost after restart", taken_list[i].serial));
    end
    check_accounting("error restart");
    error_burst = -1;
    error_hold  = 0;
    check(early_restart_tried, "no early restart was tried");
    aw_ready_pct = 100;
    w_ready_pct  = 100;
    reg_write(A_DMA_CTRL, 32'h30);
    reg_write(A_IRQ_ENABLE, 32'h0);
    clear_drop_counters();
  endtask

  task automatic test_interrupts();
    logic [31:0] data;
    logic [31:0] published;
    longint unsigned b_cycle;
    longint unsigned rise_cycle;
    int unsigned timeout;
    int unsigned tries;
    $display("[%0d] interrupts and coalescing", cycle);
    reset_books();
    program_buffer(40'h00_2000_0000, 40'h4000);
    reg_write(A_IRQ_STATUS, 32'hFFF);
    reg_write(A_IRQ_ENABLE, 32'h0);
    b_delay_max = 3;

    // Events from the units
    for (int c = 3; c < IRQ_CAUSES; c++) begin
      @(posedge clk);
      irq_event[c] <= 1'b1;
      @(posedge clk);
      irq_event[c] <= 1'b0;
    end
    wait_cycles(2);
    check(!irq, "irq high with every cause disabled");
    reg_expect(A_IRQ_STATUS, 32'hFF8, "IRQ_STATUS after unit events");
    reg_write(A_IRQ_ENABLE, 32'h1 << IRQ_PPS);
    wait_cycles(1);
    check(irq, "irq low with an enabled cause set");
    reg_write(A_IRQ_STATUS, 32'h1 << IRQ_PPS);
    wait_cycles(1);
    check(!irq, "irq high after clearing the enabled cause");
    reg_expect(A_IRQ_STATUS, 32'hEF8, "IRQ_STATUS after a clear");

    // Let an event beat its clear
    fork
      reg_write(A_IRQ_STATUS, 32'h1 << IRQ_CMD_DONE);
      begin
        bit aw_seen;
        bit w_seen;
        aw_seen = 1'b0;
        w_seen  = 1'b0;
        while (!(aw_seen && w_seen)) begin
          @(posedge clk);
          if (s_axil_awvalid && s_axil_awready) aw_seen = 1'b1;
          if (s_axil_wvalid && s_axil_wready) w_seen = 1'b1;
        end
        irq_event[IRQ_CMD_DONE] <= 1'b1;
        @(posedge clk);
        irq_event[IRQ_CMD_DONE] <= 1'b0;
      end
    join
    reg_read(A_IRQ_STATUS, data);
    check(data[IRQ_CMD_DONE], "event in the clearing cycle was lost");
    reg_write(A_IRQ_STATUS, 32'hFFF);
    reg_expect(A_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing all");

    // Coalesce by count
    reg_write(A_IRQ_COAL_COUNT, 32'd3);
    reg_write(A_IRQ_ENABLE, 32'h1 << IRQ_RECORDS);
    reg_write(A_DMA_CTRL, 32'h31);
    for (int i = 1; i <= 7; i++) begin
      offer(make_record(1, REC_MEAS_HEADER, 1));
      tries = 0;
      do begin
        reg_read(A_RECORDS, published);
        tries++;
      end while (published != i && tries < 100);
      wait_cycles(2);
      check(irq == (i % 3 == 0), $sformatf("irq %0b after %0d records with a count of 3", irq, i));
      if (irq) reg_write(A_IRQ_STATUS, 32'h1 << IRQ_RECORDS);
    end

    // Leave no record pending
    for (int i = 8; i <= 9; i++) begin
      offer(make_record(1, REC_MEAS_HEADER, 1));
      tries = 0;
      do begin
        reg_read(A_RECORDS, published);
        tries++;
      end while (published != i && tries < 100);
    end
    wait_cycles(2);
    check(irq, "irq not raised by the ninth record");

    // Coalesce by timeout
    reg_write(A_IRQ_STATUS, 32'h1 << IRQ_RECORDS);
    reg_write(A_IRQ_COAL_COUNT, 32'd1000);
    wait_cycles(5);
    reg_write(A_IRQ_STATUS, 32'h1 << IRQ_RECORDS);
    timeout = 150;
    reg_write(A_IRQ_COAL_TIMEOUT, 32'(timeout));
    wait_cycles(10);
    check(!irq, "irq before the timeout record");
    offer(make_record(0, REC_CORR, 5));
    tries = 0;
    while (!irq && tries < 2000) begin
      @(posedge clk);
      tries++;
    end
    rise_cycle = cycle;
    b_cycle = last_b_cycle;
    check(rise_cycle == b_cycle + timeout + 2, $sformatf(
          "timeout interrupt %0d cycles after the last response, expected %0d",
          rise_cycle - b_cycle,
          timeout + 2
          ));
    reg_write(A_IRQ_COAL_TIMEOUT, 32'd0);
    reg_write(A_IRQ_COAL_COUNT, 32'd1);
    reg_write(A_IRQ_STATUS, 32'hFFF);
    reg_write(A_IRQ_ENABLE, 32'h0);
    wait_dma_idle();
    consume();
    reg_write(A_DMA_CTRL, 32'h30);
  endtask

  task automatic test_disable_hold();
    logic [31:0] level;
    $display("[%0d] records held while the DMA is disabled", cycle);
    reset_books();
    program_buffer(40'h00_0400_0000, 40'h4000);
    reg_write(A_DMA_CTRL, 32'h31);
    for (int i = 0; i < 40; i++) offer(random_record(rnd_range(0, 1)));
    wait_cycles(rnd_range(20, 60));
    reg_write(A_DMA_CTRL, 32'h30);
    wait_offers_done();
    wait_cycles(100);
    consume();
    reg_read(A_FIFO_LEVEL, level);
    check(level != 0, "no record left in the FIFO while disabled");
    wait_cycles(200);
    reg_expect(A_FIFO_LEVEL, level, "FIFO_LEVEL while disabled");
    reg_write(A_DMA_CTRL, 32'h31);
    wait_dma_idle();
    consume();
    check(records_found == 40, $sformatf("%0d of 40 records after re-enabling", records_found));
    check_accounting("disable and enable");
    reg_write(A_DMA_CTRL, 32'h30);
  endtask

  task automatic test_bad_buffer();
    int unsigned bursts_before;
    logic [31:0] drops;
    $display("[%0d] buffer of size 0 and indices outside the buffer", cycle);
    for (int setup = 0; setup < 3; setup++) begin
      reset_books();
      program_buffer(40'h00_0500_0000, (setup == 0) ? 0 : 40'h400);
      if (setup == 1) reg_write(A_DMA_RD_INDEX, 32'h400);
      if (setup == 2) reg_write(A_DMA_WR_INDEX, 32'h7F0);
      bursts_before = burst_count;
      reg_write(A_DMA_CTRL, 32'h31);
      for (int i = 0; i < 6; i++) offer(random_record(rnd_range(0, 1)));
      wait_offers_done();
      wait_dma_idle();
      check(burst_count == bursts_before, $sformatf("setup %0d wrote to memory", setup));
      drops = 0;
      for (int t = 0; t < REC_TYPES; t++) begin
        logic [31:0] count;
        reg_read(A_DROP_BUFFER + 20'(4 * t), count);
        drops += count;
      end
      check(drops == 6, $sformatf("setup %0d dropped %0d of 6 records", setup, drops));
      reg_write(A_DMA_CTRL, 32'h30);
      clear_drop_counters();
    end
    reg_write(A_DMA_WR_INDEX, 32'h0);
  endtask

  // Hold requests and alternate
  task automatic test_held_requests();
    longint unsigned write_take[3];
    longint unsigned read_take;
    longint unsigned b_cycle[3];
    longint unsigned r_cycle;
    logic [31:0] r_data;
    logic [1:0] b_resp[3];
    logic [1:0] r_resp;
    bit first_taken;
    $display("[%0d] requests held while the port is busy", cycle);
    wait_cycles(2);
    check(s_axil_awready && s_axil_wready && s_axil_arready, "ready low on an idle port");
    first_taken = 1'b0;
    read_take   = 0;
    fork
      // Write SCRATCH three times
      begin
        s_axil_awaddr  <= A_SCRATCH;
        s_axil_awvalid <= 1'b1;
        s_axil_wstrb   <= 4'hF;
        s_axil_wvalid  <= 1'b1;
        for (int i = 0; i < 3; i++) begin
          int unsigned waited;
          s_axil_wdata <= 32'h1111_1111 * (i + 1);
          waited = 0;
          do begin
            @(posedge clk);
            waited++;
          end while (!(s_axil_awready && s_axil_wready) && waited < 200);
          write_take[i] = cycle;
          first_taken   = 1'b1;
          check(waited < 200, $sformatf("write %0d of 3 not taken", i + 1));
          check(i != 0 || waited == 1, "first write not taken in the cycle it was offered");
        end
        s_axil_awvalid <= 1'b0;
        s_axil_wvalid  <= 1'b0;
      end

      // Read after the first write
      begin
        int unsigned waited;
        wait (first_taken);
        s_axil_araddr  <= A_SCRATCH;
        s_axil_arvalid <= 1'b1;
        waited = 0;
        do begin
          @(posedge clk);
          waited++;
        end while (!s_axil_arready && waited < 200);
        read_take = cycle;
        s_axil_arvalid <= 1'b0;
      end

      // Hold the responses off
      begin
        int unsigned b_count;
        bit r_seen;
        wait (first_taken);
        wait_cycles(8);
        s_axil_bready <= 1'b1;
        s_axil_rready <= 1'b1;
        b_count = 0;
        r_seen  = 1'b0;
        for (int waited = 0; waited < 400 && !(b_count == 3 && r_seen); waited++) begin
          @(posedge clk);
          if (s_axil_bvalid && s_axil_bready && b_count < 3) begin
            b_cycle[b_count] = cycle;
            b_resp[b_count]  = s_axil_bresp;
            b_count++;
          end
          if (s_axil_rvalid && s_axil_rready) begin
            r_cycle = cycle;
            r_data  = s_axil_rdata;
            r_resp  = s_axil_rresp;
            r_seen  = 1'b1;
          end
        end
        s_axil_bready <= 1'b0;
        s_axil_rready <= 1'b0;
        check(b_count == 3 && r_seen, $sformatf(
              "%0d write and %0d read responses of 3 and 1", b_count, r_seen));
      end
    join
    check(write_take[1] < b_cycle[0], "second write not held while the first was served");
    check(write_take[2] > b_cycle[0], "third write taken while the holding registers were full");
    check(read_take < b_cycle[0], "read not held while the first write was served");
    check(b_cycle[0] < r_cycle && r_cycle < b_cycle[1] && b_cycle[1] < b_cycle[2],
          "held read not served between the first and the second write");
    check(
        b_resp[0] == AXI_RESP_OKAY && b_resp[1] == AXI_RESP_OKAY && b_resp[2] == AXI_RESP_OKAY &&
          r_resp == AXI_RESP_OKAY,
        "responses of the held requests");
    check(r_data == 32'h1111_1111, $sformatf("held read returns 0x%08h, expected 0x11111111", r_data
          ));
    reg_expect(A_SCRATCH, 32'h3333_3333, "SCRATCH after the held writes");
  endtask

  // Streams with a waiting request
  localparam int unsigned STREAM_LENGTH = 24;
  localparam int unsigned ACCESS_CYCLES = 3;
  localparam int unsigned FAIR_WAIT_CYCLES = 7;

  int unsigned writes_taken;
  int unsigned reads_taken;
  longint unsigned write_take_cycle[$];
  longint unsigned read_take_cycle[$];

  // Start a clean log
  // It starts one edge after the last response, which the log process may still see.
  task automatic reset_streams();
    @(posedge clk);
    port_log.delete();
    write_take_cycle.delete();
    read_take_cycle.delete();
    writes_taken = 0;
    reads_taken  = 0;
  endtask

  // Write SCRATCH back to back
  task automatic stream_writes(int unsigned count, logic [31:0] first_data);
    for (int i = 0; i < count; i++) begin
      bit aw_done;
      bit w_done;
      int unsigned waited;
      s_axil_awaddr  <= A_SCRATCH;
      s_axil_awvalid <= 1'b1;
      s_axil_wdata   <= first_data + 32'(i);
      s_axil_wstrb   <= 4'hF;
      s_axil_wvalid  <= 1'b1;
      aw_done = 1'b0;
      w_done  = 1'b0;
      waited  = 0;
      while (!(aw_done && w_done) && waited < 400) begin
        @(posedge clk);
        waited++;
        if (s_axil_awvalid && s_axil_awready) aw_done = 1'b1;
        if (s_axil_wvalid && s_axil_wready) w_done = 1'b1;

        // Hold back the taken channel
        if (aw_done && !w_done) s_axil_awvalid <= 1'b0;
        if (w_done && !aw_done) s_axil_wvalid <= 1'b0;
      end
      if (!(aw_done && w_done)) begin
        check(1'b0, $sformatf("streamed write %0d of %0d not taken", i + 1, count));
        s_axil_awvalid <= 1'b0;
        s_axil_wvalid  <= 1'b0;
        return;
      end
      write_take_cycle.push_back(cycle);
      writes_taken++;
    end
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
  endtask

  // Read SCRATCH back to back
  task automatic stream_reads(int unsigned count);
    for (int i = 0; i < count; i++) begin
      int unsigned waited;
      s_axil_araddr  <= A_SCRATCH;
      s_axil_arvalid <= 1'b1;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!s_axil_arready && waited < 400);
      if (!s_axil_arready) begin
        check(1'b0, $sformatf("streamed read %0d of %0d not taken", i + 1, count));
        s_axil_arvalid <= 1'b0;
        return;
      end
      read_take_cycle.push_back(cycle);
      reads_taken++;
    end
    s_axil_arvalid <= 1'b0;
  endtask

  // Check the logged accesses
  function automatic void check_port_log(logic [31:0] start_value, logic [31:0] first_data,
                                         int unsigned writes, int unsigned reads, string what);
    logic [31:0] scratch;
    int unsigned write_count;
    int unsigned read_count;
    scratch     = start_value;
    write_count = 0;
    read_count  = 0;
    for (int j = 0; j < port_log.size(); j++) begin
      check(port_log[j].resp == AXI_RESP_OKAY, $sformatf("%s: response %0d not OKAY", what, j));
      if (port_log[j].write) begin
        scratch = first_data + 32'(write_count);
        write_count++;
      end else begin
        check(port_log[j].rdata == scratch, $sformatf(
              "%s: read returns 0x%08h, expected 0x%08h", what, port_log[j].rdata, scratch));
        read_count++;
      end
      if (j > 0) begin
        check(port_log[j].cycle - port_log[j-1].cycle == ACCESS_CYCLES, $sformatf(
              "%s: responses %0d and %0d are %0d cycles apart, expected %0d",
              what,
              j - 1,
              j,
              port_log[j].cycle - port_log[j-1].cycle,
              ACCESS_CYCLES
              ));
      end
    end
    check(write_count == writes && read_count == reads, $sformatf(
          "%s: %0d write and %0d read responses, expected %0d and %0d",
          what,
          write_count,
          read_count,
          writes,
          reads
          ));
  endfunction

  // Check the waiting request
  // It may pass at most one access of the other kind.
  function automatic void check_waiting(bit waiting_write, longint unsigned take_cycle,
                                        int unsigned stream_total, string what);
    int answer;
    int unsigned passed_by;
    int unsigned after;
    answer = -1;
    for (int j = 0; j < port_log.size(); j++) begin
      if (port_log[j].write == waiting_write) answer = j;
    end
    if (answer < 0) begin
      check(1'b0, $sformatf("%s: waiting request never answered", what));
      return;
    end
    passed_by = 0;
    after = 0;
    for (int j = 0; j < port_log.size(); j++) begin
      if (port_log[j].write != waiting_write) begin
        if (j < answer && port_log[j].cycle > take_cycle) passed_by++;
        if (j > answer) after++;
      end
    end
    $display("[%0d] %s: answered %0d cycles after it was taken, passed by %0d", cycle, what,
             port_log[answer].cycle - take_cycle, passed_by);
    check(passed_by <= 1, $sformatf(
          "%s: waiting request passed by %0d accesses of the other kind, at most 1 allowed",
          what,
          passed_by
          ));
    check(port_log[answer].cycle - take_cycle <= FAIR_WAIT_CYCLES, $sformatf(
          "%s: answered %0d cycles after it was taken, at most %0d allowed",
          what,
          port_log[answer].cycle - take_cycle,
          FAIR_WAIT_CYCLES
          ));
    check(after >= stream_total / 2, $sformatf(
          "%s: only %0d of %0d streamed accesses came after the waiting one",
          what,
          after,
          stream_total
          ));
  endfunction

  // Bound the wait of a held request
  task automatic test_fair_port();
    logic [31:0] start_value;
    $display("[%0d] fair choice between held writes and reads", cycle);

    // Read into a write stream
    start_value = 32'h5A5A_0000;
    reg_write(A_SCRATCH, start_value);
    reset_streams();
    port_logging = 1'b1;
    s_axil_bready <= 1'b1;
    s_axil_rready <= 1'b1;
    fork
      stream_writes(STREAM_LENGTH, 32'hA000_0000);
      begin
        wait (writes_taken >= 4);
        stream_reads(1);
      end
    join
    wait_cycles(4 * ACCESS_CYCLES);
    port_logging = 1'b0;
    s_axil_bready <= 1'b0;
    s_axil_rready <= 1'b0;
    check_port_log(start_value, 32'hA000_0000, STREAM_LENGTH, 1, "read in a write stream");
    if (read_take_cycle.size() == 1) begin
      check_waiting(1'b0, read_take_cycle[0], STREAM_LENGTH, "read in a write stream");
    end

    // Write into a read stream
    start_value = 32'hA000_0000 + 32'(STREAM_LENGTH - 1);
    reset_streams();
    port_logging = 1'b1;
    s_axil_bready <= 1'b1;
    s_axil_rready <= 1'b1;
    fork
      stream_reads(STREAM_LENGTH);
      begin
        wait (reads_taken >= 4);
        stream_writes(1, 32'hB000_0000);
      end
    join
    wait_cycles(4 * ACCESS_CYCLES);
    port_logging = 1'b0;
    s_axil_bready <= 1'b0;
    s_axil_rready <= 1'b0;
    check_port_log(start_value, 32'hB000_0000, 1, STREAM_LENGTH, "write in a read stream");
    if (write_take_cycle.size() == 1) begin
      check_waiting(1'b1, write_take_cycle[0], STREAM_LENGTH, "write in a read stream");
    end

    // Alternate two streams
    start_value = 32'hB000_0000;
    reset_streams();
    port_logging = 1'b1;
    s_axil_bready <= 1'b1;
    s_axil_rready <= 1'b1;
    fork
      stream_writes(STREAM_LENGTH, 32'hC000_0000);
      stream_reads(STREAM_LENGTH);
    join
    wait_cycles(4 * ACCESS_CYCLES);
    port_logging = 1'b0;
    s_axil_bready <= 1'b0;
    s_axil_rready <= 1'b0;
    check_port_log(start_value, 32'hC000_0000, STREAM_LENGTH, STREAM_LENGTH, "two streams");
    for (int j = 1; j < port_log.size(); j++) begin
      check(port_log[j].write != port_log[j-1].write, $sformatf(
            "two streams: responses %0d and %0d are of the same kind", j - 1, j));
    end
  endtask

  task automatic test_config_lock();
    $display("[%0d] buffer registers locked while enabled", cycle);
    reg_write(A_DMA_CTRL, 32'h31);
    reg_write(A_DMA_BASE_LO, 32'h0, AXI_RESP_SLVERR);
    reg_write(A_DMA_SIZE, 32'h100, AXI_RESP_SLVERR);
    reg_write(A_DMA_WR_INDEX, 32'h0, AXI_RESP_SLVERR);
    reg_write(A_DMA_RD_INDEX, 32'h40);
    reg_expect(A_DMA_RD_INDEX, 32'h40, "DMA_RD_INDEX written while enabled");
    reg_write(A_DMA_CTRL, 32'h30);
    reg_write(A_DMA_WR_INDEX, 32'h40);
    reg_expect(A_DMA_WR_INDEX, 32'h40, "DMA_WR_INDEX written while disabled");
  endtask

  task automatic test_reset_in_traffic();
    logic [31:0] data;
    int unsigned hold;
    $display("[%0d] reset in mid-traffic", cycle);
    reset_books();
    program_buffer(40'h00_0100_0000, 40'h800);
    reg_write(A_SCRATCH, 32'h0BAD_F00D);
    reg_write(A_IRQ_ENABLE, 32'hFFF);
    reg_write(A_DMA_CTRL, 32'h31);
    aw_ready_pct = 30;
    w_ready_pct  = 30;
    b_delay_max  = 20;
    for (int i = 0; i < 40; i++) offer(random_record(rnd_range(0, 2)));
    unit_fixed_delay[2] = 20;
    fork
      begin
        logic [1:0] resp;
        axil_write(20'h0_3100, 32'h1, 4'hF, resp);
      end
      wait_cycles(rnd_range(200, 400));
    join_any
    @(posedge clk);
    rst_n <= 1'b0;

    // Kill a transfer with reset
    disable fork;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_bready  <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b0;
    for (int p = 0; p < NUM_PROD; p++) offer_q[p].delete();
    hold = rnd_range(3, 9);
    wait_cycles(hold);
    unit_fixed_delay[2] = 0;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_delay_max = 2;

    // Read out of reset
    // The registered ready takes the read a cycle later.
    s_axil_araddr  <= A_SCRATCH;
    s_axil_arvalid <= 1'b1;
    rst_n          <= 1'b1;
    @(posedge clk);
    check(!s_axil_arready && !s_axil_awready && !s_axil_wready,
          "ready high in the first cycle after reset");
    @(posedge clk);
    check(s_axil_arready, "read not accepted in the second cycle after reset");
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    check(s_axil_rdata == 32'h0 && s_axil_rresp == AXI_RESP_OKAY, "SCRATCH after reset");
    s_axil_rready <= 1'b0;

    reg_expect(A_DMA_CTRL, 32'h30, "DMA_CTRL after reset");
    reg_expect(A_DMA_WR_INDEX, 32'h0, "DMA_WR_INDEX after reset");
    reg_expect(A_FIFO_LEVEL, 32'h0, "FIFO_LEVEL after reset");
    reg_expect(A_RECORDS, 32'h0, "RECORDS after reset");
    reg_expect(A_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
    reg_expect(A_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");
    reg_expect(A_DROP_FIFO, 32'h0, "DROP_FIFO after reset");
    check(!irq, "irq after reset");

    // Traffic runs again
    reset_books();
    program_buffer(40'h00_0200_0F80, 40'h4000);
    reg_write(A_DMA_CTRL, 32'h31);
    for (int i = 0; i < 30; i++) offer(random_record(rnd_range(0, 2)));
    wait_offers_done();
    wait_dma_idle();
    consume();
    check(records_found == 30, $sformatf("%0d of 30 records after reset", records_found));
    check_accounting("after reset");
    reg_write(A_DMA_CTRL, 32'h30);
  endtask

  // Watchdog
  initial begin
    while (cycle < WATCHDOG_CYCLES) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    $display("tb_host: seed 0x%016h", SEED);
    for (int u = 0; u < NUM_BUS; u++) begin
      unit_fixed_delay[u] = 0;
      unit_silent[u] = 1'b0;
    end
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(2);

    test_global_registers();
    test_routing();
    test_timeout();
    test_unmapped();
    test_no_acquisition();
    test_same_cycle();
    test_held_requests();
    test_fair_port();
    test_config_lock();
    test_fifo_full();
    test_surface_share();
    test_disable_hold();
    test_buffer_full();
    test_bad_buffer();
    test_random_traffic(300, 100);
    test_random_traffic(400, 25);
    test_error_stop();
    test_interrupts();
    test_reset_in_traffic();

    wait_cycles(10);
    $display("longest header wait: loop %0d, measurement %0d, acquisition %0d cycles",
             longest_wait[0], longest_wait[1], longest_wait[2]);
    $display("%0d headers held before their admission", held_headers);
    check(held_headers != 0, "no header was held, so the hold registers went untested");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_host failed");
    $finish;
  end

endmodule
