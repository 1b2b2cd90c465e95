// Lock engine status and synchronization registers

module bbp_lock_regs
  import bbp_pkg::*;
  import bbp_lock_pkg::*;
#(
    parameter  int unsigned NUM_SLICES = 16,
    localparam int unsigned NUM_CH     = NUM_SLICES * CH_PER_SLICE,
    localparam int unsigned CH_IDX_W   = $clog2(NUM_CH)
) (
    input logic              clk,
    input logic              rst_n,
          bbp_regbus_if.unit regs,

    // settings read for an accepted update
    input  logic                     update_accept,
    input  logic      [CH_IDX_W-1:0] update_channel,
    output sync_cfg_t                cfg,
    output logic      [  NUM_CH-1:0] bit_en,
    output logic      [  NUM_CH-1:0] sym_en,

    // results store
    input  logic                            query_read,
    input  lock_tally_t                     status,
    input  logic        [  NUM_CH-1:0]      started,
    input  logic        [  NUM_CH-1:0][7:0] reported_slips,
    output logic                            status_read,
    output logic        [CH_IDX_W-1:0]      status_channel
);

  localparam int unsigned CFG_W = $bits(sync_cfg_t);

  // Word offsets 0x60 to 0x6F of the channel page, by their low four bits
  localparam logic [2:0] WORD_GROUP = 3'b110;

  typedef enum logic [3:0] {
    W_CN0         = 4'h0,
    W_LOCK        = 4'h1,
    W_PLI         = 4'h2,
    W_COUNTS      = 4'h3,
    W_TIME_LO     = 4'h4,
    W_TIME_HI     = 4'h5,
    W_SYNC_CTRL   = 4'h8,
    W_PATTERN     = 4'h9,
    W_BIT         = 4'hA,
    W_SYM_WINDOW  = 4'hB,
    W_SYM_THRESH  = 4'hC,
    W_SYNC_STATUS = 4'hD,
    W_SYM_EPOCH   = 4'hE,
    W_SYM_INDEX   = 4'hF
  } lock_word_e;

  typedef enum logic [2:0] {
    B_IDLE,
    B_DECODE,
    B_READ,
    B_DATA,
    B_ACK
  } bus_state_e;

  bus_state_e                  bus_state;

  logic                        cfg_re;
  logic       [  CH_IDX_W-1:0] cfg_raddr;
  logic       [     CFG_W-1:0] cfg_rdata;
  logic                        cfg_we;
  sync_cfg_t                   cfg_wdata;

  logic       [REG_ADDR_W-1:2] bus_addr;
  logic                        bus_we;
  logic       [           3:0] bus_wstrb;
  logic       [REG_DATA_W-1:0] bus_wdata;
  logic                        bus_status;
  logic                        bus_setting;
  logic                        bus_read_go;
  logic                        bus_err;
  logic       [    CHAN_W-1:0] bus_channel;
  logic       [  CH_IDX_W-1:0] bus_index;
  logic       [          31:0] time_high;
  logic       [           8:2] bus_offset;
  logic                        bus_in_group;
  logic       [           3:0] bus_word_index;
  logic                        bus_hit;
  // Leave the selects of offsets 0x66 and 0x67 unread, because those offsets read as zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [          15:0] bus_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [REG_DATA_W-1:0] bus_word;

  assign status_read = (bus_state == B_READ);
  assign status_channel = bus_index;

  // Read the settings with the state, and between updates for the bus
  assign cfg_re = update_accept || bus_read_go;
  assign cfg_raddr = update_accept ? update_channel : bus_index;
  assign cfg = sync_cfg_t'(cfg_rdata);

  bbp_ram_1r1w #(
      .DEPTH(NUM_CH),
      .WIDTH(CFG_W)
  ) u_settings (
      .clk  (clk),
      .we   (cfg_we),
      .waddr(bus_index),
      .wdata(cfg_wdata),
      .wmask('1),
      .re   (cfg_re),
      .raddr(cfg_raddr),
      .rdata(cfg_rdata)
  );

  // Hold the high half of the boundary time read with its low half
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_high <= '0;
    end else if ((bus_state == B_DATA) && bus_in_group && (bus_word_index == W_TIME_LO)) begin
      time_high <= started[bus_index] ? status.newest.state.boundary_time[63:32] : '0;
    end
  end

  // Keep the enables, the only settings with a reset value
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bit_en <= '0;
      sym_en <= '0;
    end else if (cfg_we && bus_in_group && (bus_word_index == W_SYNC_CTRL)) begin
      bit_en[bus_index] <= bus_wdata[0];
      sym_en[bus_index] <= bus_wdata[2];
    end
  end

  // Merge a settings write into the channel's word
  always_comb begin
    cfg_wdata = cfg;
    if (bus_in_group) begin
      unique case (bus_word_index)
        W_SYNC_CTRL: begin
          cfg_wdata.bit_source = bus_wdata[1];
          cfg_wdata.sym_source = bus_wdata[3];
          cfg_wdata.sym_length = bus_wdata[12:8];
        end
        W_PATTERN: cfg_wdata.pattern = bus_wdata;
        W_BIT: begin
          cfg_wdata.bit_window = bus_wdata[10:0];
          cfg_wdata.bit_min = bus_wdata[22:16];
          cfg_wdata.bit_margin = bus_wdata[30:24];
        end
        W_SYM_WINDOW: cfg_wdata.sym_window = bus_wdata[10:0];
        W_SYM_THRESH: begin
          cfg_wdata.sym_min = bus_wdata[10:0];
          cfg_wdata.sym_margin = bus_wdata[26:16];
        end
        default: ;
      endcase
    end
  end

  assign cfg_we = (bus_state == B_DATA) && bus_we && !bus_err;

  // Serve status registers
  assign bus_channel = bus_addr[15:9];
  assign bus_index = CH_IDX_W'(bus_channel);
  assign bus_offset = bus_addr[8:2];
  assign bus_in_group = (bus_offset[8:6] == WORD_GROUP);
  assign bus_word_index = bus_offset[5:2];
  assign bus_status = bus_in_group &&
      ((bus_word_index <= W_TIME_HI) || (bus_word_index >= W_SYNC_STATUS));
  assign bus_setting = bus_in_group && (bus_word_index >= W_SYNC_CTRL) &&
      (bus_word_index <= W_SYM_THRESH);
  assign bus_hit = (bus_addr[REG_ADDR_W-1:16] == REG_CHAN_BASE[REG_ADDR_W-1:16]) &&
      (int'(bus_channel) < NUM_CH) && (bus_status || bus_setting);
  assign bus_read_go = (bus_state == B_READ) && !query_read && !update_accept;

  // Decode the word offset a cycle ahead, so the read mux starts from a register
  always_ff @(posedge clk) begin
    if (bus_state == B_DECODE) begin
      bus_pick <= '0;
      bus_pick[bus_word_index] <= bus_in_group;
    end
  end

  // Select the read word, the offsets being exclusive
  always_comb begin
    bus_word = '0;
    if (started[bus_index]) begin
      bus_word |= bus_pick[W_CN0] ? 32'(status.newest.state.cn0) : '0;
      bus_word |= bus_pick[W_LOCK] ? {
        28'd0,
        status.newest.valid,
        status.newest.slips != reported_slips[bus_index],
        status.newest.state.code_lock,
        status.newest.state.phase_lock
      } : '0;
      bus_word |= bus_pick[W_PLI] ? 32'(status.newest.state.pli) : '0;
      bus_word |= bus_pick[W_COUNTS] ? {status.slips, status.lates, status.updates} : '0;
      bus_word |= bus_pick[W_TIME_LO] ? status.newest.state.boundary_time[31:0] : '0;
      bus_word |= bus_pick[W_SYNC_STATUS] ? {
        11'd0,
        status.newest.state.sym_offset,
        3'd0,
        status.newest.state.bit_offset,
        6'd0,
        status.newest.state.sym_lock,
        status.newest.state.bit_sync
      } : '0;
      bus_word |= bus_pick[W_SYM_EPOCH] ? status.sym_epoch : '0;
      bus_word |= bus_pick[W_SYM_INDEX] ? 32'(status.sym_index) : '0;
    end
    bus_word |= bus_pick[W_TIME_HI] ? time_high : '0;
    bus_word |= bus_pick[W_SYNC_CTRL] ? {
      19'd0,
      cfg.sym_length,
      4'd0,
      cfg.sym_source,
      sym_en[bus_index],
      cfg.bit_source,
      bit_en[bus_index]
    } : '0;
    bus_word |= bus_pick[W_PATTERN] ? cfg.pattern : '0;
    bus_word |= bus_pick[W_BIT] ?
        {1'b0, cfg.bit_margin, 1'b0, cfg.bit_min, 5'd0, cfg.bit_window} : '0;
    bus_word |= bus_pick[W_SYM_WINDOW] ? 32'(cfg.sym_window) : '0;
    bus_word |= bus_pick[W_SYM_THRESH] ? {5'd0, cfg.sym_margin, 5'd0, cfg.sym_min} : '0;
  end

  // Latch the request
  always_ff @(posedge clk) begin
    if ((bus_state == B_IDLE) && regs.req) begin
      bus_addr  <= regs.addr[REG_ADDR_W-1:2];
      bus_we    <= regs.we;
      bus_wstrb <= regs.wstrb;
      bus_wdata <= regs.wdata;
    end
  end

  // Sequence the bus access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_state <= B_IDLE;
      bus_err <= 1'b0;
      regs.ack <= 1'b0;
      regs.err <= 1'b0;
      regs.rdata <= '0;
    end else begin
      regs.ack   <= 1'b0;
      regs.err   <= 1'b0;
      regs.rdata <= '0;
      unique case (bus_state)
        B_IDLE: begin
          if (regs.req) begin
            bus_state <= B_DECODE;
          end
        end
        B_DECODE: begin
          bus_err <= !bus_hit || (bus_we && (!bus_setting || (bus_wstrb != 4'hF)));
          bus_state <= (!bus_hit || (bus_we && (!bus_setting || (bus_wstrb != 4'hF)))) ? B_ACK :
              B_READ;
        end
        B_READ: begin
          if (bus_read_go) begin
            bus_state <= B_DATA;
          end
        end
        B_DATA: begin
          bus_state  <= B_ACK;
          regs.rdata <= bus_word;
        end
        B_ACK: begin
          regs.ack <= 1'b1;
          regs.err <= bus_err;
          if (bus_err) begin
            regs.rdata <= '0;
          end else begin
            regs.rdata <= regs.rdata;
          end
          bus_state <= B_IDLE;
        end
        default: bus_state <= B_IDLE;
      endcase
    end
  end

endmodule
