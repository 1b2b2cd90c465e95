// Loop registers and channel commands

module bbp_loop_regs
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    localparam int unsigned NUM_CH    = NUM_SLICES * CH_PER_SLICE,
    localparam int unsigned CH_IDX_W = $clog2(NUM_CH),
    localparam int unsigned ARG_ADDR_W = CH_IDX_W + 4
) (
    input logic              clk,
    input logic              rst_n,
          bbp_regbus_if.unit regs,

    // profile and band tables
    output loop_profile_t [LOOP_PROFILES-1:0]            profile,
    output logic          [    MAX_BANDS-1:0][FCW_W-1:0] fcw_if,

    // channel command state
    output logic [NUM_CH-1:0][GEN_W-1:0] chan_gen,
    output logic [NUM_CH-1:0][      1:0] chan_state,
    output logic [NUM_CH-1:0]            chan_pending,
    output logic [NUM_CH-1:0][      2:0] chan_op,
    output logic [NUM_CH-1:0]            chan_rec_en,
    output logic                         imm_valid,
    output logic [CHAN_W-1:0]            imm_channel,

    // engine events
    bbp_loop_event_if.regs events,

    // argument RAM port of the engine
    input  logic                  arg_req,
    input  logic [ARG_ADDR_W-1:0] arg_addr,
    output logic [REG_DATA_W-1:0] arg_rdata,

    // counters
    input logic count_update,
    input logic count_stale,
    input logic count_late,

    input logic        cycles_valid,
    input logic [15:0] cycles,
    input logic [ 5:0] queue_peak,

    output logic irq_cmd_done
);

  localparam int unsigned PROFILE_WORDS = 8;
  localparam int unsigned ARG_WORDS = 16;
  localparam int unsigned SERVED_W = 1 + SEQ_W + EPOCH_W;

  typedef enum logic [2:0] {
    BUS_IDLE,
    BUS_DECODE,
    BUS_ARG_READ,
    BUS_ARG_MERGE,
    BUS_ARG_WRITE,
    BUS_ACK
  } bus_state_e;

  bus_state_e                                                        bus_state;
  logic       [   REG_DATA_W-1:0]                                    bus_wdata;
  logic       [              3:0]                                    bus_wstrb;
  logic                                                              bus_we;
  logic                                                              bus_err;
  logic       [   REG_DATA_W-1:0]                                    bus_rdata;
  logic       [   REG_DATA_W-1:0]                                    strobe_mask;

  logic       [LOOP_PROFILES-1:0][PROFILE_WORDS-1:0][REG_DATA_W-1:0] profile_word;
  logic       [    MAX_BANDS-1:0][              1:0][REG_DATA_W-1:0] fcw_if_word;
  logic       [LOOP_PROFILES-1:0][   REG_DATA_W-1:0]                 cboc_word;

  logic       [       NUM_CH-1:0][              2:0]                 last_op;
  logic       [       NUM_CH-1:0][              1:0]                 last_result;
  logic       [       NUM_CH-1:0]                                    served_valid;
  logic                                                              served_read_valid;
  logic       [     SERVED_W-1:0]                                    served_rdata;

  logic       [             31:0]                                    update_count;
  logic       [             31:0]                                    stale_count;
  logic       [             31:0]                                    late_count;

  logic       [             15:0]                                    cycles_last;
  logic       [             15:0]                                    cycles_max;

  // Address decode
  logic       [              3:0]                                    word_index;
  logic       [     CH_IDX_W-1:0]                                    page_index;
  logic       [     CH_IDX_W-1:0]                                    event_index;
  logic                                                              arg_hit;
  logic                                                              cmd_hit;
  logic                                                              status_hit;
  logic                                                              ctrl_hit;
  logic                                                              epoch_hit;
  logic                                                              cboc_hit;
  logic                                                              profile_hit;
  logic                                                              fcw_if_hit;
  logic                                                              counter_hit;
  logic       [              2:0]                                    profile_field;
  logic       [              2:0]                                    command;

  // Address decode of the arriving request
  logic                                                              next_region_hit;
  logic                                                              next_page_hit;
  logic       [             11:2]                                    next_offset;
  logic       [              6:0]                                    next_page_offset;
  logic       [       NUM_CH-1:0]                                    page_sel;
  logic       [LOOP_PROFILES-1:0][PROFILE_WORDS-1:0]                 profile_sel;
  logic       [LOOP_PROFILES-1:0]                                    cboc_sel;
  logic       [    MAX_BANDS-1:0][              1:0]                 fcw_if_sel;

  // Selected channel and table words
  logic                                                              sel_pending;
  logic       [              1:0]                                    sel_state;
  logic       [        GEN_W-1:0]                                    sel_gen;
  logic       [              2:0]                                    sel_op;
  logic       [              2:0]                                    sel_last_op;
  logic       [              1:0]                                    sel_last_result;
  logic                                                              sel_rec_en;
  logic                                                              sel_served;
  logic       [   REG_DATA_W-1:0]                                    table_word;
  logic       [   REG_DATA_W-1:0]                                    table_mask;
  logic       [   REG_DATA_W-1:0]                                    table_new;
  logic                                                              table_write;

  // Argument RAM
  logic                                                              ram_en;
  logic                                                              ram_we;
  logic       [   ARG_ADDR_W-1:0]                                    ram_addr;
  logic       [   REG_DATA_W-1:0]                                    ram_wdata;
  logic       [   REG_DATA_W-1:0]                                    ram_rdata;
  logic       [   REG_DATA_W-1:0]                                    merge_data;
  logic                                                              bus_port;

  // Command issue
  logic                                                              issue_valid;
  logic                                                              issue_pending;
  logic                                                              issue_complete;
  logic       [              1:0]                                    issue_result;
  logic                                                              issue_channel_pending;

  function automatic logic [REG_DATA_W-1:0] profile_mask(input logic [2:0] field);
    unique case (field)
      3'd0: return 32'hFFFF_1F07;
      3'd1, 3'd2, 3'd3, 3'd4: return 32'h001F_FFFF;
      3'd5: return 32'hFFFF_000F;
      3'd6: return 32'hFFFF_FFFF;
      default: return 32'h0000_FFFF;
    endcase
  endfunction

  assign event_index = events.channel;
  assign profile_field = word_index[2:0];

  // Decode the request as it arrives and keep one select per channel and table word. A decode of
  // the latched address would load a few address bits with the logic of every channel.
  assign next_offset = regs.addr[11:2];
  assign next_page_offset = regs.addr[6:0];
  assign next_region_hit = (regs.addr[REG_ADDR_W-1:12] == REG_LOOP_BASE[REG_ADDR_W-1:12]);
  assign next_page_hit = (regs.addr[REG_ADDR_W-1:16] == REG_CHAN_BASE[REG_ADDR_W-1:16]) &&
      (int'(regs.addr[15:9]) < NUM_CH) && (regs.addr[8:7] == 2'b10);

  always_ff @(posedge clk) begin
    if ((bus_state == BUS_IDLE) && regs.req) begin
      arg_hit <= next_page_hit && ((next_page_offset[6:5] == 2'b00) || (next_page_offset == 7'h20));
      cmd_hit <= next_page_hit && (next_page_offset == 7'h40);
      status_hit <= next_page_hit && (next_page_offset == 7'h44);
      ctrl_hit <= next_page_hit && (next_page_offset == 7'h48);
      epoch_hit <= next_page_hit && (next_page_offset == 7'h4C);
      profile_hit <= next_region_hit && (next_offset[11:8] == 4'h1);
      cboc_hit <= next_region_hit && (next_offset[11:5] == 7'h10);
      fcw_if_hit <= next_region_hit && (next_offset[11:5] == 7'h00) && (next_offset[4:3] != 2'b11);
      counter_hit <= next_region_hit && (next_offset[11:5] == 7'h01) &&
          (next_offset[4:2] < 3'd6) && (next_offset[4:2] != 3'd3);
      for (int c = 0; c < NUM_CH; c++) begin
        page_sel[c] <= next_page_hit && (regs.addr[15:9] == 7'(c));
      end
      for (int p = 0; p < LOOP_PROFILES; p++) begin
        for (int f = 0; f < PROFILE_WORDS; f++) begin
          profile_sel[p][f] <= next_region_hit && (next_offset[11:8] == 4'h1) &&
              (next_offset[7:5] == 3'(p)) && (next_offset[4:2] == 3'(f));
        end
        cboc_sel[p] <= next_region_hit && (next_offset[11:5] == 7'h10) &&
            (next_offset[4:2] == 3'(p));
      end
      for (int b = 0; b < MAX_BANDS; b++) begin
        for (int w = 0; w < 2; w++) begin
          fcw_if_sel[b][w] <= next_region_hit && (next_offset[11:5] == 7'h00) &&
              (next_offset[4:3] == 2'(b)) && (next_offset[2] == 1'(w));
        end
      end
    end
  end

  // Select the addressed channel's state
  always_comb begin
    sel_pending = 1'b0;
    sel_state = '0;
    sel_gen = '0;
    sel_op = '0;
    sel_last_op = '0;
    sel_last_result = '0;
    sel_rec_en = 1'b0;
    sel_served = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      sel_pending = sel_pending | (page_sel[c] & chan_pending[c]);
      sel_state = sel_state | ({2{page_sel[c]}} & chan_state[c]);
      sel_gen = sel_gen | ({GEN_W{page_sel[c]}} & chan_gen[c]);
      sel_op = sel_op | ({3{page_sel[c]}} & chan_op[c]);
      sel_last_op = sel_last_op | ({3{page_sel[c]}} & last_op[c]);
      sel_last_result = sel_last_result | ({2{page_sel[c]}} & last_result[c]);
      sel_rec_en = sel_rec_en | (page_sel[c] & chan_rec_en[c]);
      sel_served = sel_served | (page_sel[c] & served_valid[c]);
    end
  end

  // Select the addressed table word and merge a write into it
  always_comb begin
    table_word = '0;
    for (int p = 0; p < LOOP_PROFILES; p++) begin
      for (int f = 0; f < PROFILE_WORDS; f++) begin
        table_word = table_word | ({REG_DATA_W{profile_sel[p][f]}} & profile_word[p][f]);
      end
      table_word = table_word | ({REG_DATA_W{cboc_sel[p]}} & cboc_word[p]);
    end
    for (int b = 0; b < MAX_BANDS; b++) begin
      for (int w = 0; w < 2; w++) begin
        table_word = table_word | ({REG_DATA_W{fcw_if_sel[b][w]}} & fcw_if_word[b][w]);
      end
    end
    if (profile_hit) begin
      table_mask = profile_mask(profile_field);
    end else if (fcw_if_hit && word_index[0]) begin
      table_mask = 32'h0000_FFFF;
    end else begin
      table_mask = 32'hFFFF_FFFF;
    end
    table_new = ((table_word & ~strobe_mask) | (bus_wdata & strobe_mask)) & table_mask;
  end

  assign table_write = (bus_state == BUS_DECODE) && bus_we;
  assign strobe_mask = {{8{bus_wstrb[3]}}, {8{bus_wstrb[2]}}, {8{bus_wstrb[1]}}, {8{bus_wstrb[0]}}};
  assign command = bus_wdata[2:0];

  // Decode the command write
  always_comb begin
    issue_valid = 1'b0;
    issue_pending = 1'b0;
    issue_complete = 1'b0;
    issue_result = '0;
    issue_channel_pending = sel_pending;
    if ((bus_state == BUS_DECODE) && bus_we && cmd_hit && bus_wstrb[0] &&
        !issue_channel_pending && (command >= OP_START) && (command <= 3'd5)) begin
      issue_valid = 1'b1;
      if ((sel_state == CH_STOPPED) && (command != OP_START)) begin
        issue_complete = 1'b1;
        issue_result   = RESULT_REJECTED;
      end else begin
        issue_pending = 1'b1;
      end
    end
  end

  // Serve register bus
  assign bus_port = !arg_req;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_state <= BUS_IDLE;
      regs.ack <= 1'b0;
      regs.err <= 1'b0;
      regs.rdata <= '0;
      bus_err <= 1'b0;
      bus_rdata <= '0;
    end else begin
      regs.ack   <= 1'b0;
      regs.err   <= 1'b0;
      regs.rdata <= '0;
      unique case (bus_state)
        BUS_IDLE: begin
          if (regs.req) begin
            bus_state <= BUS_DECODE;
          end
        end

        BUS_DECODE: begin
          bus_err   <= 1'b0;
          bus_rdata <= '0;
          if (arg_hit) begin
            if (bus_we && sel_pending) begin
              bus_err   <= 1'b1;
              bus_state <= BUS_ACK;
            end else if (bus_we && (bus_wstrb == 4'hF)) begin
              bus_state <= BUS_ARG_WRITE;
            end else begin
              bus_state <= BUS_ARG_READ;
            end
          end else begin
            bus_state <= BUS_ACK;
            if (cmd_hit) begin
              bus_err <= bus_we && !issue_valid;
            end else if (status_hit) begin
              bus_err <= bus_we;
              bus_rdata <= {
                10'd0,
                sel_state,
                sel_gen,
                6'd0,
                sel_last_result,
                1'b0,
                sel_last_op,
                sel_pending ? sel_op : 3'd0,
                sel_pending
              };
            end else if (ctrl_hit) begin
              bus_rdata <= {31'd0, sel_rec_en};
            end else if (epoch_hit) begin
              bus_err <= bus_we;
            end else if (cboc_hit || profile_hit || fcw_if_hit) begin
              bus_rdata <= table_word;
            end else if (counter_hit) begin
              bus_err <= bus_we;
              unique case (word_index[2:0])
                3'd0: bus_rdata <= update_count;
                3'd1: bus_rdata <= stale_count;
                3'd2: bus_rdata <= late_count;
                3'd4: bus_rdata <= {cycles_max, cycles_last};
                default: bus_rdata <= {26'd0, queue_peak};
              endcase
            end else begin
              bus_err <= 1'b1;
            end
          end
        end

        BUS_ARG_READ: begin
          if (bus_port) begin
            bus_state <= bus_we ? BUS_ARG_MERGE : BUS_ACK;
          end
        end

        BUS_ARG_MERGE: begin
          bus_state <= BUS_ARG_WRITE;
        end

        BUS_ARG_WRITE: begin
          if (bus_port) begin
            bus_state <= BUS_ACK;
          end
        end

        BUS_ACK: begin
          regs.ack   <= 1'b1;
          regs.err   <= bus_err;
          regs.rdata <= bus_err ? '0 : bus_rdata;
          bus_state  <= BUS_IDLE;
        end

        default: bus_state <= BUS_IDLE;
      endcase

      // Capture argument read data
      if ((bus_state == BUS_ACK) && arg_hit && !bus_we && !bus_err) begin
        regs.rdata <= ram_rdata;
      end

      // Merge the served update into command status reads
      if ((bus_state == BUS_ACK) && !bus_we && !bus_err && served_read_valid) begin
        if (status_hit) begin
          regs.rdata <= bus_rdata | {served_rdata[EPOCH_W+:SEQ_W], 1'b0,
                                     served_rdata[SERVED_W-1], 22'd0};
        end else if (epoch_hit) begin
          regs.rdata <= served_rdata[EPOCH_W-1:0];
        end
      end
    end
  end

  // Latch the request
  always_ff @(posedge clk) begin
    if ((bus_state == BUS_IDLE) && regs.req) begin
      page_index <= regs.addr[9+:CH_IDX_W];
      word_index <= regs.addr[5:2];
      bus_wdata <= regs.wdata;
      bus_wstrb <= regs.wstrb;
      bus_we <= regs.we;
    end
    if (bus_state == BUS_ARG_MERGE) begin
      merge_data <= (ram_rdata & ~strobe_mask) | (bus_wdata & strobe_mask);
    end
  end

  // Share the argument RAM, engine first
  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = {page_index, word_index};
    ram_wdata = (bus_wstrb == 4'hF) ? bus_wdata : merge_data;
    if (arg_req) begin
      ram_en   = 1'b1;
      ram_addr = arg_addr;
    end else if (bus_state == BUS_ARG_READ) begin
      ram_en = 1'b1;
    end else if (bus_state == BUS_ARG_WRITE) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
    end
  end

  bbp_ram_sp #(
      .DEPTH(NUM_CH * ARG_WORDS),
      .WIDTH(REG_DATA_W)
  ) u_args (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign arg_rdata = ram_rdata;

  // Write tables
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      profile_word <= '0;
      fcw_if_word  <= '0;
      cboc_word    <= '0;
    end else if (table_write) begin
      for (int p = 0; p < LOOP_PROFILES; p++) begin
        for (int f = 0; f < PROFILE_WORDS; f++) begin
          if (profile_sel[p][f]) begin
            profile_word[p][f] <= table_new;
          end
        end
        if (cboc_sel[p]) begin
          cboc_word[p] <= table_new;
        end
      end
      for (int b = 0; b < MAX_BANDS; b++) begin
        for (int w = 0; w < 2; w++) begin
          if (fcw_if_sel[b][w]) begin
            fcw_if_word[b][w] <= table_new;
          end
        end
      end
    end
  end

  // Unpack tables
  for (genvar p = 0; p < LOOP_PROFILES; p++) begin : g_profile
    assign profile[p].arctan = profile_word[p][0][0];
    assign profile[p].prompt_pll = profile_word[p][0][1];
    assign profile[p].prompt_cn0 = profile_word[p][0][2];
    assign profile[p].cboc_v = cboc_word[p][15:0];
    assign profile[p].cboc_w = cboc_word[p][31:16];
    assign profile[p].pll_p = {profile_word[p][1][15:0], profile_word[p][1][20:16]};
    assign profile[p].pll_i = {profile_word[p][2][15:0], profile_word[p][2][20:16]};
    assign profile[p].pll_a = {profile_word[p][0][31:16], profile_word[p][0][12:8]};
    assign profile[p].fll = {profile_word[p][3][15:0], profile_word[p][3][20:16]};
    assign profile[p].dll = {profile_word[p][4][15:0], profile_word[p][4][20:16]};
    assign profile[p].avg_shift = profile_word[p][5][3:0];
    assign profile[p].cn0_offset = profile_word[p][5][31:16];
    assign profile[p].cn0_threshold = profile_word[p][6][15:0];
    assign profile[p].pli_threshold = profile_word[p][6][31:16];
    assign profile[p].slip_threshold = profile_word[p][7][15:0];
  end

  for (genvar b = 0; b < MAX_BANDS; b++) begin : g_fcw_if
    assign fcw_if[b] = {fcw_if_word[b][1][15:0], fcw_if_word[b][0]};
  end

  // Update channel command state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_gen <= '0;
      chan_state <= '0;
      chan_pending <= '0;
      chan_op <= '0;
      chan_rec_en <= '0;
      last_op <= '0;
      last_result <= '0;
      irq_cmd_done <= 1'b0;
    end else begin
      irq_cmd_done <= (events.valid && events.complete) || issue_complete;

      for (int c = 0; c < NUM_CH; c++) begin
        if (issue_valid && page_sel[c]) begin
          if (issue_pending) begin
            chan_pending[c] <= 1'b1;
            chan_op[c] <= command;
          end else begin
            last_op[c] <= command;
            last_result[c] <= issue_result;
          end
        end
        if ((bus_state == BUS_DECODE) && bus_we && ctrl_hit && bus_wstrb[0] && page_sel[c]) begin
          chan_rec_en[c] <= bus_wdata[0];
        end
      end

      if (events.valid) begin
        if (events.state_we) begin
          chan_state[event_index] <= events.state;
        end
        if (events.gen_inc) begin
          chan_gen[event_index] <= chan_gen[event_index] + 1'b1;
        end
        if (events.complete) begin
          chan_pending[event_index] <= 1'b0;
          last_op[event_index] <= chan_op[event_index];
          last_result[event_index] <= events.result;
        end
      end
    end
  end

  // Keep the update that completed each channel's last command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      served_valid <= '0;
      served_read_valid <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (issue_valid && !issue_pending && page_sel[c]) begin
          served_valid[c] <= 1'b0;
        end
      end
      if (events.valid && events.complete) begin
        served_valid[event_index] <= events.entry;
      end
      if (bus_state == BUS_DECODE) begin
        served_read_valid <= sel_served;
      end
    end
  end

  // Store the served updates
  bbp_ram_1r1w #(
      .DEPTH(NUM_CH),
      .WIDTH(SERVED_W)
  ) u_served (
      .clk  (clk),
      .we   (events.valid && events.complete && events.entry),
      .waddr(event_index),
      .wdata({events.by_update, events.seq, events.epoch}),
      .wmask('1),
      .re   (bus_state == BUS_DECODE),
      .raddr(page_index),
      .rdata(served_rdata)
  );

  // Pick one command to serve at once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      imm_valid   <= 1'b0;
      imm_channel <= '0;
    end else begin
      imm_valid <= 1'b0;
      for (int c = NUM_CH - 1; c >= 0; c--) begin
        if (chan_pending[c] && ((chan_op[c] == OP_START) ||
            ((chan_op[c] == OP_STOP) && (chan_state[c] == CH_STARTING)))) begin
          imm_valid   <= 1'b1;
          imm_channel <= CHAN_W'(c);
        end
      end
    end
  end

  // Count events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_count <= '0;
      stale_count  <= '0;
      late_count   <= '0;
      cycles_last  <= '0;
      cycles_max   <= '0;
    end else begin
      update_count <= update_count + 32'(count_update);
      stale_count  <= stale_count + 32'(count_stale);
      late_count   <= late_count + 32'(count_late);

      if (cycles_valid) begin
        cycles_last <= cycles;
        if (cycles > cycles_max) begin
          cycles_max <= cycles;
        end
      end
    end
  end

endmodule
