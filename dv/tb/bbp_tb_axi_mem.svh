// AXI4 memory slave for the record DMA

class axi_mem;
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    logic [2:0]            size;
    logic [1:0]            burst;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } beat_t;

  virtual bbp_tb_axi_if vif;
  logic [AXI_DATA_W-1:0] mem[longint unsigned];

  // Backpressure and B delay
  int unsigned aw_stall_pct;
  int unsigned w_stall_pct;
  int unsigned b_stall_pct;
  int unsigned b_delay_max;

  // Burst number that gets SLVERR, or -1
  int error_burst = -1;

  // Writable buffer bounds
  logic [AXI_ADDR_W-1:0] window_base;
  longint unsigned window_bytes;

  int unsigned bursts_taken;
  int unsigned beats_taken;
  int unsigned errors_sent;
  int unsigned stalled_cycles;
  bit reset_hold;

  // Response hold through reset
  bit b_hold;
  bit keep_response_in_reset;
  bit keep_response_after_reset;
  bit reset_seen;

  burst_t aw_queue[$];
  beat_t w_queue[$];
  logic [1:0] b_queue[$];
  int unsigned b_countdown;

  // Last cycle's pins
  logic aw_pending;
  logic [AXI_ADDR_W+8+3+2-1:0] aw_last;
  logic w_pending;
  logic [AXI_DATA_W+AXI_STRB_W:0] w_last;

  function new(virtual bbp_tb_axi_if port);
    vif = port;
    window_base = '0;
    window_bytes = 0;
    b_delay_max = 4;
  endfunction

  function void set_backpressure(int unsigned aw_pct, int unsigned w_pct, int unsigned b_pct,
                                 int unsigned b_delay);
    aw_stall_pct = aw_pct;
    w_stall_pct  = w_pct;
    b_stall_pct  = b_pct;
    b_delay_max  = b_delay;
  endfunction

  // Forget transfers in flight
  function void flush();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    aw_pending  = 1'b0;
    w_pending   = 1'b0;
    b_countdown = 0;
  endfunction

  function logic [AXI_DATA_W-1:0] read_word(logic [AXI_ADDR_W-1:0] addr);
    longint unsigned key = longint'({24'd0, addr} >> 4);
    if (mem.exists(key)) return mem[key];
    return 'x;
  endfunction

  function void clear(logic [AXI_ADDR_W-1:0] base, longint unsigned bytes);
    for (longint unsigned a = base; a < base + bytes; a += 16) begin
      mem.delete(longint'(a >> 4));
    end
  endfunction

  // Write one finished burst
  function void commit();
    burst_t b = aw_queue.pop_front();
    logic [1:0] resp = AXI_RESP_OKAY;
    logic [AXI_ADDR_W-1:0] addr = b.addr;

    tb_log::check(b.size == 3'd4, $sformatf(
                  "DMA burst at 0x%010h: AWSIZE %0d, expected 4", b.addr, b.size));
    tb_log::check(b.burst == AXI_BURST_INCR, $sformatf(
                  "DMA burst at 0x%010h: AWBURST %0d, expected INCR", b.addr, b.burst));
    tb_log::check(b.addr[3:0] == 4'h0, $sformatf("DMA burst at 0x%010h: not 16-byte aligned", b.addr
                  ));
    tb_log::check((b.addr >> 12) == ((b.addr + 16 * b.beats - 1) >> 12), $sformatf(
                  "DMA burst at 0x%010h of %0d beats crosses a 4 KB boundary", b.addr, b.beats));
    if (window_bytes != 0) begin
      tb_log::check(b.addr >= window_base && b.addr + 16 * b.beats <= window_base + window_bytes,
                    $sformatf(
                    "DMA burst at 0x%010h of %0d beats outside the buffer", b.addr, b.beats));
    end

    if (error_burst >= 0 && bursts_taken == unsigned'(error_burst)) begin
      resp = AXI_RESP_SLVERR;
      errors_sent++;
    end

    for (int unsigned beat = 0; beat < b.beats; beat++) begin
      beat_t w = w_queue.pop_front();
      longint unsigned key = longint'({24'd0, addr} >> 4);
      logic [AXI_DATA_W-1:0] word = mem.exists(key) ? mem[key] : 'x;
      tb_log::check(
          w.last == (beat == b.beats - 1), $sformatf(
          "DMA burst at 0x%010h: WLAST %0b on beat %0d of %0d", b.addr, w.last, beat, b.beats));
      if (resp == AXI_RESP_OKAY) begin
        for (int byte_index = 0; byte_index < AXI_STRB_W; byte_index++) begin
          if (w.strb[byte_index]) word[byte_index*8+:8] = w.data[byte_index*8+:8];
        end
        mem[key] = word;
      end
      addr += 16;
    end
    bursts_taken++;
    b_queue.push_back(resp);
  endfunction

  function int unsigned queued_beats_until_last();
    for (int unsigned i = 0; i < w_queue.size(); i++) begin
      if (w_queue[i].last) return i + 1;
    end
    return 0;
  endfunction

  // Run the slave
  // Pins are driven just after the falling edge and sampled 1 ps later, so they show what the next
  // rising edge sees.
  task run();
    bit aw_fire;
    bit w_fire;
    bit b_fire;
    logic [1:0] owed[$];

    flush();
    @(negedge vif.clk);
    vif.awready = 1'b0;
    vif.wready  = 1'b0;
    vif.bvalid  = 1'b0;
    vif.bresp   = AXI_RESP_OKAY;
    forever begin
      #1ps;

      // Hold everything in reset
      if (reset_hold) begin
        if (!keep_response_in_reset) flush();
        reset_seen = 1'b1;
        @(negedge vif.clk);
        vif.awready = 1'b0;
        vif.wready  = 1'b0;
        vif.bvalid  = b_queue.size() > 0;
        if (b_queue.size() > 0) vif.bresp = b_queue[0];
        continue;
      end

      // Settle a response kept through reset
      // It is dropped before BREADY rises, as an interconnect reset with the core would do, or
      // offered to a DMA that no longer owes it one.
      if (reset_seen) begin
        owed = b_queue;
        flush();
        if (keep_response_after_reset) begin
          b_queue = owed;
        end else begin
          vif.bvalid = 1'b0;
        end
        reset_seen = 1'b0;
      end

      // Check offered transfers hold
      if (aw_pending) begin
        tb_log::check(
            vif.awvalid === 1'b1 && {vif.awaddr, vif.awlen, vif.awsize, vif.awburst} === aw_last,
            "AWVALID dropped or AW changed before AWREADY");
      end
      if (w_pending) begin
        tb_log::check(vif.wvalid === 1'b1 && {vif.wdata, vif.wstrb, vif.wlast} === w_last,
                      "WVALID dropped or W changed before WREADY");
      end
      aw_fire = vif.awvalid === 1'b1 && vif.awready === 1'b1;
      w_fire = vif.wvalid === 1'b1 && vif.wready === 1'b1;
      b_fire = vif.bvalid === 1'b1 && vif.bready === 1'b1;
      aw_pending = vif.awvalid === 1'b1 && !aw_fire;
      aw_last = {vif.awaddr, vif.awlen, vif.awsize, vif.awburst};
      w_pending = vif.wvalid === 1'b1 && !w_fire;
      w_last = {vif.wdata, vif.wstrb, vif.wlast};

      // Take address and data
      if (aw_fire) begin
        aw_queue.push_back('{addr: vif.awaddr, beats: int'(vif.awlen) + 1, size: vif.awsize,
                           burst: vif.awburst});
      end
      if (w_fire) begin
        w_queue.push_back('{data: vif.wdata, strb: vif.wstrb, last: vif.wlast});
        beats_taken++;
      end
      if (aw_pending || w_pending) stalled_cycles++;

      // Finish complete bursts
      while (aw_queue.size() > 0) begin
        int unsigned have = queued_beats_until_last();
        if (have != 0 && have != aw_queue[0].beats) begin
          tb_log::fail($sformatf(
                       "DMA burst at 0x%010h: WLAST after %0d of %0d beats",
                       aw_queue[0].addr,
                       have,
                       aw_queue[0].beats
                       ));
          void'(aw_queue.pop_front());
          repeat (have) void'(w_queue.pop_front());
        end else if (w_queue.size() >= aw_queue[0].beats) begin
          commit();
        end else begin
          break;
        end
      end

      @(negedge vif.clk);

      // Respond on B
      if (b_fire) begin
        void'(b_queue.pop_front());
        vif.bvalid  = 1'b0;
        b_countdown = $urandom_range(b_delay_max);
      end else if (!b_hold && vif.bvalid !== 1'b1 && b_queue.size() > 0) begin
        if (b_countdown > 0) begin
          b_countdown--;
        end else if ($urandom_range(99) >= b_stall_pct) begin
          vif.bvalid = 1'b1;
          vif.bresp  = b_queue[0];
        end
      end

      // Draw the next ready values
      vif.awready = $urandom_range(99) >= aw_stall_pct;
      vif.wready  = $urandom_range(99) >= w_stall_pct;

      // Sleep while idle
      // The ready values are drawn again on the falling edge after a valid rises, as the loop would
      // have done.
      if (idle()) begin
        @(posedge vif.awvalid or posedge vif.wvalid);
        @(negedge vif.clk);
        vif.awready = $urandom_range(99) >= aw_stall_pct;
        vif.wready  = $urandom_range(99) >= w_stall_pct;
      end
    end
  endtask

  // Tell whether idle
  function bit idle();
    return !reset_hold && vif.awvalid !== 1'b1 && vif.wvalid !== 1'b1 && vif.bvalid !== 1'b1 &&
        !aw_pending && !w_pending && aw_queue.size() == 0 && w_queue.size() == 0 &&
        b_queue.size() == 0;
  endfunction
endclass
