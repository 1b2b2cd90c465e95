// Code store

module bbp_code
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_REQ = 17
) (
    input logic              clk,
    input logic              rst_n,
          bbp_regbus_if.unit regs,
          bbp_code_if.store  fetch
);

  localparam int unsigned PORTS = NUM_REQ + 1;
  localparam int unsigned HOST_PORT = NUM_REQ;
  localparam int unsigned PORT_W = $clog2(PORTS);
  localparam int unsigned BANK_DEPTH = 2048;
  localparam int unsigned ROW_W = $clog2(BANK_DEPTH);
  localparam int unsigned STORE_WORDS = CODE_SLOTS * CODE_USED_WORDS;
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_WORDS);
  localparam int unsigned BANKS = (STORE_WORDS + BANK_DEPTH - 1) / BANK_DEPTH;
  localparam int unsigned BANK_W = STORE_ADDR_W - ROW_W;
  localparam int unsigned WAIT_W = 8;

  // Control registers
  localparam logic [11:0] OFS_STATUS = 12'h000;
  localparam logic [11:0] OFS_GRANTS = 12'h004;
  localparam logic [11:0] OFS_MAX_WAIT = 12'h008;

  // Requests from every port, the host last
  logic [       PORTS-1:0]                  port_req;
  logic [       PORTS-1:0][CODE_ADDR_W-1:0] port_addr;
  logic [       PORTS-1:0]                  port_gnt;
  logic [       PORTS-1:0]                  masked_req;
  logic [       PORTS-1:0]                  pick_from;
  logic [       PORTS-1:0]                  priority_mask;
  logic [      PORT_W-1:0]                  grant_port;
  logic                                     grant_any;
  logic [      PORT_W-1:0]                  next_port;
  logic                                     alive;
  logic [     NUM_REQ-1:0]                  fetch_gnt;

  // Access pipeline
  logic                                     access_valid;
  logic [      PORT_W-1:0]                  access_port;
  logic [ CODE_ADDR_W-1:0]                  access_addr;
  logic                                     access_we;
  logic [ CODE_WORD_W-1:0]                  access_wdata;
  logic [STORE_ADDR_W-1:0]                  store_addr;
  logic                                     access_bad;
  logic [      BANK_W-1:0]                  access_bank;
  logic                                     read_valid;
  logic [      PORT_W-1:0]                  read_port;
  logic [      BANK_W-1:0]                  read_bank;
  logic                                     read_bad;
  logic [       BANKS-1:0][CODE_WORD_W-1:0] bank_rdata;
  logic [ CODE_WORD_W-1:0]                  read_word;
  logic [     NUM_REQ-1:0]                  return_valid;
  logic [ CODE_WORD_W-1:0]                  return_word;

  // Host port
  logic                                     host_req;
  logic                                     host_we;
  logic [ CODE_ADDR_W-1:0]                  host_addr;
  logic [ CODE_WORD_W-1:0]                  host_wdata;
  logic                                     window_hit;
  logic                                     ctrl_hit;
  logic [      SLOT_W-1:0]                  window_slot;
  logic [ SLOT_WORD_W-1:0]                  window_word;
  logic                                     window_valid;
  logic                                     full_strobe;
  logic                                     ctrl_write;
  logic                                     ack_q;
  logic                                     err_q;
  logic [  REG_DATA_W-1:0]                  rdata_q;

  // Statistics
  logic [       PORTS-1:0][     WAIT_W-1:0] wait_count;
  logic [      WAIT_W-1:0]                  max_wait;
  logic [            31:0]                  grant_count;
  logic                                     address_error;

  // Check a slot and word against the slot map
  function automatic logic slot_word_valid(input logic [CODE_ADDR_W-1:0] addr);
    return (addr[CODE_ADDR_W-1:SLOT_WORD_W] < SLOT_W'(CODE_SLOTS)) &&
        (addr[SLOT_WORD_W-1:0] < SLOT_WORD_W'(CODE_USED_WORDS));
  endfunction

  // Collect requests
  // A fetch port's request is still up in the cycle its registered grant shows, so that cycle is
  // masked to keep the held request from being granted twice.
  assign port_req  = {host_req, fetch.req & ~fetch_gnt};
  assign port_addr = {host_addr, fetch.addr};

  // Grant round robin, starting from the port after the last grant
  always_comb begin
    priority_mask = '0;
    for (int p = 0; p < PORTS; p++) begin
      priority_mask[p] = (PORT_W'(p) >= next_port);
    end
  end

  assign masked_req = port_req & priority_mask;
  assign pick_from  = (masked_req != '0) ? masked_req : port_req;
  assign grant_any  = rst_n && alive && (port_req != '0);

  // Grant nothing in reset and in the first cycle after it
  always_ff @(posedge clk) begin
    alive <= rst_n;
  end

  // Pick the first requesting port
  always_comb begin
    grant_port = '0;
    for (int p = PORTS - 1; p >= 0; p--) begin
      if (pick_from[p]) begin
        grant_port = PORT_W'(p);
      end
    end
  end

  // Decode the grant
  always_comb begin
    port_gnt = '0;
    port_gnt[grant_port] = grant_any;
  end

  // Register the fetch grants
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_gnt <= '0;
    end else begin
      fetch_gnt <= port_gnt[NUM_REQ-1:0];
    end
  end

  assign fetch.gnt = fetch_gnt;

  // Advance the round-robin pointer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_port <= '0;
    end else if (grant_any) begin
      next_port <= (grant_port == PORT_W'(PORTS - 1)) ? '0 : grant_port + 1'b1;
    end
  end

  // Register the granted access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_valid <= 1'b0;
      access_port <= '0;
      access_we <= 1'b0;
    end else begin
      access_valid <= grant_any;
      access_port <= grant_port;
      access_we <= grant_any && port_gnt[HOST_PORT] && host_we;
    end
  end

  always_ff @(posedge clk) begin
    access_addr  <= port_addr[grant_port];
    access_wdata <= host_wdata;
  end

  // Pack the used words of every slot (slot * 704 + word)
  // The three shifts add up to 704 and must change with CODE_USED_WORDS.
  assign store_addr = (STORE_ADDR_W'(access_addr[CODE_ADDR_W-1:SLOT_WORD_W]) << 9) +
      (STORE_ADDR_W'(access_addr[CODE_ADDR_W-1:SLOT_WORD_W]) << 7) +
      (STORE_ADDR_W'(access_addr[CODE_ADDR_W-1:SLOT_WORD_W]) << 6) +
      STORE_ADDR_W'(access_addr[SLOT_WORD_W-1:0]);
  assign access_bank = store_addr[STORE_ADDR_W-1:ROW_W];
  assign access_bad = !slot_word_valid(access_addr);

  // Access the selected bank
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic select;

    assign select = access_valid && !access_bad && (access_bank == BANK_W'(b));

    bbp_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(CODE_WORD_W)
    ) u_ram (
        .clk  (clk),
        .en   (select),
        .we   (select && access_we),
        .addr (store_addr[ROW_W-1:0]),
        .wdata(access_wdata),
        .rdata(bank_rdata[b])
    );
  end

  // Return read data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_port  <= '0;
      read_bank  <= '0;
      read_bad   <= 1'b0;
    end else begin
      read_valid <= access_valid && !access_we;
      read_port  <= access_port;
      read_bank  <= access_bank;
      read_bad   <= access_bad;
    end
  end

  assign read_word = read_bad ? '0 : bank_rdata[read_bank];

  // Register the returned word once more, because it fans out to every slice across the die
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_valid <= '0;
    end else begin
      for (int p = 0; p < NUM_REQ; p++) begin
        return_valid[p] <= read_valid && (read_port == PORT_W'(p));
      end
    end
  end

  always_ff @(posedge clk) begin
    return_word <= read_word;
  end

  assign fetch.rvalid = return_valid;
  assign fetch.rdata  = return_word;

  // Measure waits and grants
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_count <= '0;
      max_wait <= '0;
      grant_count <= '0;
      address_error <= 1'b0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (!port_req[p] || port_gnt[p]) begin
          wait_count[p] <= '0;
        end else if (!(&wait_count[p])) begin
          wait_count[p] <= wait_count[p] + 1'b1;
        end
      end

      if (ctrl_write && (regs.addr[11:0] == OFS_MAX_WAIT)) begin
        max_wait <= '0;
      end else if (grant_any && (wait_count[grant_port] > max_wait)) begin
        max_wait <= wait_count[grant_port];
      end

      if (ctrl_write && (regs.addr[11:0] == OFS_GRANTS)) begin
        grant_count <= '0;
      end else if (grant_any) begin
        grant_count <= grant_count + 1'b1;
      end

      if (access_valid && access_bad) begin
        address_error <= 1'b1;
      end else if (ctrl_write && (regs.addr[11:0] == OFS_STATUS) && regs.wdata[0]) begin
        address_error <= 1'b0;
      end
    end
  end

  // Decode register requests
  assign window_hit = regs.addr[REG_ADDR_W-1];
  assign ctrl_hit = (regs.addr[REG_ADDR_W-1:12] == REG_CODE_CTRL_BASE[REG_ADDR_W-1:12]);
  assign window_slot = regs.addr[SLOT_W+11:12];
  assign window_word = regs.addr[SLOT_WORD_W+1:2];
  assign window_valid = window_hit && !regs.addr[18] && slot_word_valid({window_slot, window_word});
  assign full_strobe = (regs.wstrb == 4'hF);

  // Take control writes only with every byte strobe, as a refused write changes nothing
  assign ctrl_write = regs.req && regs.we && ctrl_hit && full_strobe;

  // Answer the register bus
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_req <= 1'b0;
      host_we <= 1'b0;
      host_addr <= '0;
      host_wdata <= '0;
      ack_q <= 1'b0;
      err_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;

      if (regs.req) begin
        if (window_valid && (!regs.we || full_strobe)) begin
          host_req <= 1'b1;
          host_we <= regs.we;
          host_addr <= {window_slot, window_word};
          host_wdata <= regs.wdata;
        end else if (ctrl_hit && (!regs.we || full_strobe)) begin
          ack_q <= 1'b1;
          unique case (regs.addr[11:0])
            OFS_STATUS: rdata_q <= {8'd0, 8'(CODE_SLOTS), 8'(NUM_REQ), 7'd0, address_error};
            OFS_GRANTS: rdata_q <= grant_count;
            OFS_MAX_WAIT: rdata_q <= 32'(max_wait);
            default: err_q <= 1'b1;
          endcase
        end else begin
          ack_q <= 1'b1;
          err_q <= 1'b1;
        end
      end

      if (port_gnt[HOST_PORT]) begin
        host_req <= 1'b0;
      end

      // Acknowledge a write once it is in the RAM, a read with its word
      if (access_valid && access_we) begin
        ack_q <= 1'b1;
      end
      if (read_valid && (read_port == PORT_W'(HOST_PORT))) begin
        ack_q   <= 1'b1;
        rdata_q <= read_word;
      end
    end
  end

  assign regs.ack   = ack_q;
  assign regs.err   = err_q;
  assign regs.rdata = rdata_q;

endmodule
