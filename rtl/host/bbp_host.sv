// Host registers, record DMA and interrupts

module bbp_host
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_PROD   = 3,
    parameter int unsigned NUM_BANDS  = 3,
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned FFT_PATHS  = 2,
    parameter bit          HAS_ACQ    = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  logic [REG_ADDR_W-1:0] s_axil_awaddr,
    // Protection is not used by any register.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [REG_DATA_W-1:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    output logic [           1:0] s_axil_bresp,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    output logic [REG_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,

    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,

    bbp_regbus_if.host rb_fe,
    bbp_regbus_if.host rb_time,
    bbp_regbus_if.host rb_sched,
    bbp_regbus_if.host rb_loop,
    bbp_regbus_if.host rb_lock,
    bbp_regbus_if.host rb_code,
    bbp_regbus_if.host rb_acq,

    bbp_record_if.host records,

    input  logic [IRQ_CAUSES-1:0] irq_event,
    output logic                  irq
);

  localparam logic [31:0] BLOCK_ID = 32'h424F_4252;
  localparam logic [31:0] BLOCK_VERSION = 32'h0001_0000;
  localparam int unsigned NUM_CHANNELS = NUM_SLICES * CH_PER_SLICE;
  localparam int unsigned NUM_BUS = 7;
  localparam int unsigned OFS_W = 28;
  localparam int unsigned BASE_W = AXI_ADDR_W - 4;
  localparam int unsigned PTR_W = 10;
  localparam int unsigned BEATS_W = 5;
  localparam int unsigned TIMER_W = $clog2(REGBUS_TIMEOUT + 1);
  // Acquisition (producer 2) waits for room, and the other producers drop a record that does
  // not fit.
  localparam logic [NUM_PROD-1:0] WAIT_PROD = (NUM_PROD > 2) ? NUM_PROD'(3'b100) : '0;

  // Register bus numbering
  localparam int unsigned BUS_FE = 0;
  localparam int unsigned BUS_TIME = 1;
  localparam int unsigned BUS_SCHED = 2;
  localparam int unsigned BUS_LOOP = 3;
  localparam int unsigned BUS_LOCK = 4;
  localparam int unsigned BUS_CODE = 5;
  localparam int unsigned BUS_ACQ = 6;

  typedef enum logic [1:0] {
    S_IDLE,
    S_ACCESS,
    S_WAIT,
    S_RESP
  } port_state_e;

  typedef enum logic [1:0] {
    T_NONE,
    T_GLOBAL,
    T_DMA,
    T_UNIT
  } target_e;

  port_state_e                                  state_q;
  logic                                         access_start;
  logic                                         access_write;
  logic        [REG_ADDR_W-1:0]                 access_addr;
  logic        [REG_DATA_W-1:0]                 access_wdata;
  logic        [           3:0]                 access_wstrb;
  logic        [REG_DATA_W-1:0]                 rdata_q;
  logic                                         err_q;
  logic        [   TIMER_W-1:0]                 timer_q;
  logic        [   NUM_BUS-1:0]                 bus_q;
  logic                                         port_free;
  logic                                         resp_valid;
  logic                                         resp_taken;

  target_e                                      target;
  logic        [   NUM_BUS-1:0]                 bus_sel;
  logic        [           6:0]                 chan_index;
  logic        [   NUM_BUS-1:0]                 bus_req;
  logic        [   NUM_BUS-1:0]                 bus_ack;
  logic        [   NUM_BUS-1:0]                 bus_err;
  logic        [   NUM_BUS-1:0][REG_DATA_W-1:0] bus_rdata;
  logic                                         sel_ack;
  logic                                         sel_err;
  logic        [REG_DATA_W-1:0]                 sel_rdata;
  logic        [REG_DATA_W-1:0]                 strb_mask;

  // Own registers
  logic        [          31:0]                 scratch_q;
  logic                                         dma_enable_q;
  logic        [           3:0]                 awcache_q;
  logic        [           2:0]                 awprot_q;
  logic        [    BASE_W-1:0]                 base_q;
  logic        [     OFS_W-1:0]                 size_q;
  logic        [     OFS_W-1:0]                 read_index_q;
  logic        [IRQ_CAUSES-1:0]                 irq_enable_q;
  logic        [          15:0]                 coal_count_q;
  logic        [          31:0]                 coal_timeout_q;
  logic        [          31:0]                 records_q;
  logic        [ REC_TYPES-1:0][          31:0] drop_fifo_q;
  logic        [ REC_TYPES-1:0][          31:0] drop_buffer_q;
  logic                                         local_write;
  logic                                         local_err;
  logic        [REG_DATA_W-1:0]                 local_rdata;
  logic        [          11:0]                 offset;
  logic        [REG_DATA_W-1:0]                 merged;

  // Record FIFO and DMA
  logic                                         fifo_drop_valid;
  logic        [           7:0]                 fifo_drop_type;
  logic                                         head_valid;
  logic        [     REC_W-1:0]                 head_data;
  logic                                         head_pop;
  logic                                         release_valid;
  logic        [   BEATS_W-1:0]                 release_beats;
  logic                                         rewind;
  logic        [     PTR_W-1:0]                 fifo_level;
  logic                                         write_index_we;
  logic                                         error_clear;
  logic        [     OFS_W-1:0]                 write_index;
  logic                                         dma_error;
  logic                                         dma_stopped;
  logic                                         dma_busy;
  logic        [           1:0]                 dma_error_resp;
  logic                                         publish;
  logic                                         dma_error_event;
  logic                                         buffer_drop_valid;
  logic        [           7:0]                 buffer_drop_type;

  // Interrupts
  logic        [IRQ_CAUSES-1:0]                 cause_event;
  logic        [IRQ_CAUSES-1:0]                 irq_status;
  logic                                         status_clear_we;
  logic        [IRQ_CAUSES-1:0]                 status_clear;

  // Hold requests and choose the next access
  assign port_free  = (state_q == S_IDLE);
  assign resp_valid = (state_q == S_RESP);

  bbp_host_port u_port (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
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
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .port_free     (port_free),
      .access_start  (access_start),
      .access_write  (access_write),
      .access_addr   (access_addr),
      .access_wdata  (access_wdata),
      .access_wstrb  (access_wstrb),
      .resp_valid    (resp_valid),
      .resp_error    (err_q),
      .resp_rdata    (rdata_q),
      .resp_taken    (resp_taken)
  );

  // Decode the region of the held address
  assign chan_index = access_addr[15:9];

  always_comb begin
    target  = T_NONE;
    bus_sel = '0;
    if (access_addr[19]) begin
      target = T_UNIT;
      bus_sel[BUS_CODE] = 1'b1;
    end else if (access_addr[19:16] == REG_CHAN_BASE[19:16]) begin
      if (32'(chan_index) < NUM_CHANNELS) begin
        target = T_UNIT;
        if (access_addr[8] == 1'b0) begin
          bus_sel[BUS_SCHED] = 1'b1;
        end else if (access_addr[7] == 1'b0) begin
          bus_sel[BUS_LOOP] = 1'b1;
        end else begin
          bus_sel[BUS_LOCK] = 1'b1;
        end
      end
    end else if (access_addr[19:15] == 5'd0) begin
      case (access_addr[14:12])
        REG_GLOBAL_BASE[14:12]: target = T_GLOBAL;
        REG_DMA_BASE[14:12]: target = T_DMA;
        REG_BAND_BASE[14:12]: begin
          target = T_UNIT;
          bus_sel[BUS_FE] = 1'b1;
        end
        REG_TIME_BASE[14:12]: begin
          target = T_UNIT;
          bus_sel[BUS_TIME] = 1'b1;
        end
        REG_SCHED_BASE[14:12]: begin
          target = T_UNIT;
          bus_sel[BUS_SCHED] = 1'b1;
        end
        REG_LOOP_BASE[14:12]: begin
          target = T_UNIT;
          bus_sel[BUS_LOOP] = 1'b1;
        end
        REG_ACQ_BASE[14:12]: begin
          if (HAS_ACQ) begin
            target = T_UNIT;
            bus_sel[BUS_ACQ] = 1'b1;
          end
        end
        REG_CODE_CTRL_BASE[14:12]: begin
          target = T_UNIT;
          bus_sel[BUS_CODE] = 1'b1;
        end
        default: target = T_NONE;
      endcase
    end
  end

  // Drive the register buses
  assign bus_req = (state_q == S_ACCESS && target == T_UNIT) ? bus_sel : '0;

  assign rb_fe.req = bus_req[BUS_FE];
  assign rb_time.req = bus_req[BUS_TIME];
  assign rb_sched.req = bus_req[BUS_SCHED];
  assign rb_loop.req = bus_req[BUS_LOOP];
  assign rb_lock.req = bus_req[BUS_LOCK];
  assign rb_code.req = bus_req[BUS_CODE];
  assign rb_acq.req = bus_req[BUS_ACQ];

  assign rb_fe.we = access_write;
  assign rb_time.we = access_write;
  assign rb_sched.we = access_write;
  assign rb_loop.we = access_write;
  assign rb_lock.we = access_write;
  assign rb_code.we = access_write;
  assign rb_acq.we = access_write;

  assign rb_fe.addr = access_addr;
  assign rb_time.addr = access_addr;
  assign rb_sched.addr = access_addr;
  assign rb_loop.addr = access_addr;
  assign rb_lock.addr = access_addr;
  assign rb_code.addr = access_addr;
  assign rb_acq.addr = access_addr;

  assign rb_fe.wdata = access_wdata;
  assign rb_time.wdata = access_wdata;
  assign rb_sched.wdata = access_wdata;
  assign rb_loop.wdata = access_wdata;
  assign rb_lock.wdata = access_wdata;
  assign rb_code.wdata = access_wdata;
  assign rb_acq.wdata = access_wdata;

  assign rb_fe.wstrb = access_wstrb;
  assign rb_time.wstrb = access_wstrb;
  assign rb_sched.wstrb = access_wstrb;
  assign rb_loop.wstrb = access_wstrb;
  assign rb_lock.wstrb = access_wstrb;
  assign rb_code.wstrb = access_wstrb;
  assign rb_acq.wstrb = access_wstrb;

  // Collect the bus answers
  assign bus_ack = {
    HAS_ACQ ? rb_acq.ack : 1'b0,
    rb_code.ack,
    rb_lock.ack,
    rb_loop.ack,
    rb_sched.ack,
    rb_time.ack,
    rb_fe.ack
  };
  assign bus_err = {
    HAS_ACQ ? rb_acq.err : 1'b0,
    rb_code.err,
    rb_lock.err,
    rb_loop.err,
    rb_sched.err,
    rb_time.err,
    rb_fe.err
  };
  assign bus_rdata = {
    HAS_ACQ ? rb_acq.rdata : '0,
    rb_code.rdata,
    rb_lock.rdata,
    rb_loop.rdata,
    rb_sched.rdata,
    rb_time.rdata,
    rb_fe.rdata
  };

  // Select the answering bus
  always_comb begin
    sel_ack   = 1'b0;
    sel_err   = 1'b0;
    sel_rdata = '0;
    for (int b = 0; b < NUM_BUS; b++) begin
      if (bus_q[b]) begin
        sel_ack   = sel_ack | bus_ack[b];
        sel_err   = sel_err | bus_err[b];
        sel_rdata = sel_rdata | bus_rdata[b];
      end
    end
  end

  // Sequence one transaction at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      rdata_q <= '0;
      err_q   <= 1'b0;
      timer_q <= '0;
      bus_q   <= '0;
    end else begin
      case (state_q)
        S_IDLE: begin
          if (access_start) begin
            state_q <= S_ACCESS;
          end
        end
        S_ACCESS: begin
          bus_q   <= bus_sel;
          timer_q <= TIMER_W'(1);
          case (target)
            T_UNIT: state_q <= S_WAIT;
            T_GLOBAL, T_DMA: begin
              err_q   <= local_err;
              rdata_q <= (local_err || access_write) ? '0 : local_rdata;
              state_q <= S_RESP;
            end
            default: begin
              err_q   <= 1'b1;
              rdata_q <= '0;
              state_q <= S_RESP;
            end
          endcase
        end
        S_WAIT: begin
          timer_q <= timer_q + TIMER_W'(1);
          if (sel_ack) begin
            err_q   <= sel_err;
            rdata_q <= (sel_err || access_write) ? '0 : sel_rdata;
            state_q <= S_RESP;
          end else if (timer_q == TIMER_W'(REGBUS_TIMEOUT - 1)) begin
            err_q   <= 1'b1;
            rdata_q <= '0;
            state_q <= S_RESP;
          end
        end
        S_RESP: begin
          if (resp_taken) begin
            bus_q   <= '0;
            state_q <= S_IDLE;
          end
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  // Read and check own registers
  assign offset = access_addr[11:0];
  assign strb_mask = {
    {8{access_wstrb[3]}}, {8{access_wstrb[2]}}, {8{access_wstrb[1]}}, {8{access_wstrb[0]}}
  };

  always_comb begin
    local_err   = 1'b0;
    local_rdata = '0;
    if (target == T_GLOBAL) begin
      case (offset)
        12'h000: begin
          local_rdata = BLOCK_ID;
          local_err   = access_write;
        end
        12'h004: begin
          local_rdata = BLOCK_VERSION;
          local_err   = access_write;
        end
        12'h008: begin
          local_rdata = {
            8'(NUM_CHANNELS), HAS_ACQ ? 8'(FFT_PATHS) : 8'd0, 8'(NUM_SLICES), 8'(NUM_BANDS)
          };
          local_err = access_write;
        end
        12'h00C: local_rdata = scratch_q;
        default: local_err = 1'b1;
      endcase
    end else begin
      case (offset)
        12'h000: local_rdata = {21'd0, awprot_q, awcache_q, 3'd0, dma_enable_q};
        12'h004: local_rdata = {26'd0, dma_error_resp, 1'b0, dma_busy, dma_stopped, dma_error};
        12'h008: begin
          local_rdata = {base_q[27:0], 4'h0};
          local_err   = access_write && (dma_enable_q || dma_busy);
        end
        12'h00C: begin
          local_rdata = {24'd0, base_q[BASE_W-1:28]};
          local_err   = access_write && (dma_enable_q || dma_busy);
        end
        12'h010: begin
          local_rdata = {size_q, 4'h0};
          local_err   = access_write && (dma_enable_q || dma_busy);
        end
        12'h014: local_rdata = {read_index_q, 4'h0};
        12'h018: begin
          local_rdata = {write_index, 4'h0};
          local_err   = access_write && (dma_enable_q || dma_busy);
        end
        12'h01C: begin
          local_rdata = 32'(fifo_level);
          local_err   = access_write;
        end
        12'h020: begin
          local_rdata = records_q;
          local_err   = access_write;
        end
        12'h080: local_rdata = 32'(irq_status);
        12'h084: local_rdata = 32'(irq_enable_q);
        12'h088: local_rdata = {16'd0, coal_count_q};
        12'h08C: local_rdata = coal_timeout_q;
        default: begin
          local_err = 1'b1;
          for (int t = 0; t < REC_TYPES; t++) begin
            if (offset == 12'(12'h040 + 4 * t)) begin
              local_rdata = drop_fifo_q[t];
              local_err   = 1'b0;
            end
            if (offset == 12'(12'h060 + 4 * t)) begin
              local_rdata = drop_buffer_q[t];
              local_err   = 1'b0;
            end
          end
        end
      endcase
    end
  end

  // Decode own register writes
  assign local_write = (state_q == S_ACCESS) && access_write && !local_err &&
                       (target == T_GLOBAL || target == T_DMA);
  assign merged = (local_rdata & ~strb_mask) | (access_wdata & strb_mask);
  assign write_index_we = local_write && (target == T_DMA) && (offset == 12'h018);
  assign error_clear = local_write && (target == T_DMA) && (offset == 12'h004) && access_wstrb[0] &&
                       access_wdata[0];
  assign status_clear_we = local_write && (target == T_DMA) && (offset == 12'h080);
  assign status_clear = IRQ_CAUSES'(access_wdata & strb_mask);

  // Write own registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scratch_q      <= '0;
      dma_enable_q   <= 1'b0;
      awcache_q      <= 4'h3;
      awprot_q       <= '0;
      base_q         <= '0;
      size_q         <= '0;
      read_index_q   <= '0;
      irq_enable_q   <= '0;
      coal_count_q   <= 16'd1;
      coal_timeout_q <= '0;
    end else if (local_write) begin
      if (target == T_GLOBAL) begin
        if (offset == 12'h00C) begin
          scratch_q <= merged;
        end
      end else begin
        case (offset)
          12'h000: begin
            dma_enable_q <= merged[0];
            awcache_q    <= merged[7:4];
            awprot_q     <= merged[10:8];
          end
          12'h008: base_q[27:0] <= merged[31:4];
          12'h00C: base_q[BASE_W-1:28] <= merged[BASE_W-29:0];
          12'h010: size_q <= merged[31:4];
          12'h014: read_index_q <= merged[31:4];
          12'h084: irq_enable_q <= merged[IRQ_CAUSES-1:0];
          12'h088: coal_count_q <= merged[15:0];
          12'h08C: coal_timeout_q <= merged;
          default: ;
        endcase
      end
    end
  end

  // Count records and drops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      records_q     <= '0;
      drop_fifo_q   <= '0;
      drop_buffer_q <= '0;
    end else begin
      if (publish) begin
        records_q <= records_q + 32'd1;
      end
      for (int t = 0; t < REC_TYPES; t++) begin
        logic [31:0] fifo_count;
        logic [31:0] buffer_count;
        fifo_count   = drop_fifo_q[t];
        buffer_count = drop_buffer_q[t];
        if (local_write && target == T_DMA && offset == 12'(12'h040 + 4 * t)) begin
          fifo_count = '0;
        end
        if (local_write && target == T_DMA && offset == 12'(12'h060 + 4 * t)) begin
          buffer_count = '0;
        end
        if (fifo_drop_valid && fifo_drop_type == 8'(t + 1) && fifo_count != '1) begin
          fifo_count = fifo_count + 32'd1;
        end
        if (buffer_drop_valid && buffer_drop_type == 8'(t + 1) && buffer_count != '1) begin
          buffer_count = buffer_count + 32'd1;
        end
        drop_fifo_q[t]   <= fifo_count;
        drop_buffer_q[t] <= buffer_count;
      end
    end
  end

  // Buffer records
  bbp_host_recfifo #(
      .NUM_PROD (NUM_PROD),
      .WAIT_PROD(WAIT_PROD)
  ) u_recfifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec_valid    (records.valid),
      .rec_data     (records.data),
      .rec_last     (records.last),
      .rec_ready    (records.ready),
      .drop_valid   (fifo_drop_valid),
      .drop_type    (fifo_drop_type),
      .head_valid   (head_valid),
      .head_data    (head_data),
      .head_pop     (head_pop),
      .release_valid(release_valid),
      .release_beats(release_beats),
      .rewind       (rewind),
      .level        (fifo_level)
  );

  // Write records to memory
  bbp_host_dma u_dma (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (dma_enable_q),
      .cfg_awcache      (awcache_q),
      .cfg_awprot       (awprot_q),
      .cfg_base         (base_q),
      .cfg_size         (size_q),
      .cfg_read_index   (read_index_q),
      .write_index_we   (write_index_we),
      .write_index_wdata(merged[31:4]),
      .error_clear      (error_clear),
      .write_index      (write_index),
      .error            (dma_error),
      .stopped          (dma_stopped),
      .busy             (dma_busy),
      .error_resp       (dma_error_resp),
      .publish          (publish),
      .error_event      (dma_error_event),
      .drop_valid       (buffer_drop_valid),
      .drop_type        (buffer_drop_type),
      .head_valid       (head_valid),
      .head_data        (head_data),
      .head_pop         (head_pop),
      .release_valid    (release_valid),
      .release_beats    (release_beats),
      .rewind           (rewind),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready)
  );

  // Raise interrupts
  always_comb begin
    cause_event = irq_event;
    cause_event[IRQ_DMA_ERROR] = irq_event[IRQ_DMA_ERROR] | dma_error_event;
    cause_event[IRQ_DMA_DROP] = irq_event[IRQ_DMA_DROP] | fifo_drop_valid | buffer_drop_valid;
  end

  bbp_host_irq u_irq (
      .clk            (clk),
      .rst_n          (rst_n),
      .cause_event    (cause_event),
      .publish        (publish),
      .coal_count     (coal_count_q),
      .coal_timeout   (coal_timeout_q),
      .status_clear_we(status_clear_we),
      .status_clear   (status_clear),
      .enable         (irq_enable_q),
      .status         (irq_status),
      .irq            (irq)
  );

endmodule
