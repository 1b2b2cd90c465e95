// AXI4-Lite master

class axil_master;
  virtual bbp_tb_axil_if vif;
  semaphore write_lock;
  semaphore read_lock;
  int unsigned max_wait = 4000;
  int unsigned resp_delay_max = 3;
  int unsigned valid_skew_max = 2;

  // Handshake delays of the last accesses
  int unsigned last_accept_wait;
  int unsigned write_accept_wait;
  int unsigned read_accept_wait;

  // Offer in the current cycle
  // Set when the caller has just passed a falling edge, for one access or for a write and a read
  // together.
  bit offer_now;
  bit offer_pair_now;

  function new(virtual bbp_tb_axil_if port);
    vif = port;
    write_lock = new(1);
    read_lock = new(1);
  endfunction

  function void idle_pins();
    vif.awaddr  = '0;
    vif.awprot  = '0;
    vif.awvalid = 1'b0;
    vif.wdata   = '0;
    vif.wstrb   = '0;
    vif.wvalid  = 1'b0;
    vif.bready  = 1'b0;
    vif.araddr  = '0;
    vif.arprot  = '0;
    vif.arvalid = 1'b0;
    vif.rready  = 1'b0;
  endfunction

  // Drop the locks after reset
  function void release_locks();
    write_lock = new(1);
    read_lock  = new(1);
  endfunction

  // Write one register
  // Every pin is driven just after a falling edge and sampled 1 ps later, which avoids racing the
  // design's own updates on the next rising edge.
  task automatic write(input logic [19:0] addr, input logic [31:0] data, output logic [1:0] resp,
                       output bit ok, input logic [3:0] strb = 4'hf, input bit skew = 1'b1);
    int unsigned w_lag;
    int unsigned b_lag;
    bit aw_done;
    bit w_done;
    bit aw_fire;
    bit w_fire;
    bit b_fire;
    int unsigned waited;

    write_lock.get();
    ok = 1'b1;
    resp = 2'bxx;
    w_lag = skew ? $urandom_range(valid_skew_max) : 0;
    b_lag = $urandom_range(resp_delay_max);

    // Offer address and data
    if (!offer_now && !offer_pair_now) @(negedge vif.clk);
    offer_now = 1'b0;
    vif.awaddr = addr;
    vif.awprot = 3'b000;
    vif.awvalid = 1'b1;
    aw_done = 1'b0;
    w_done = 1'b0;
    waited = 0;
    forever begin
      if (!w_done && waited >= w_lag) begin
        vif.wdata  = data;
        vif.wstrb  = strb;
        vif.wvalid = 1'b1;
      end
      #1ps;
      aw_fire = vif.awvalid && vif.awready === 1'b1;
      w_fire  = vif.wvalid && vif.wready === 1'b1;
      @(negedge vif.clk);
      if (aw_fire) begin
        last_accept_wait = waited;
        write_accept_wait = waited;
        aw_done = 1'b1;
        vif.awvalid = 1'b0;
      end
      if (w_fire) begin
        w_done = 1'b1;
        vif.wvalid = 1'b0;
      end
      if (aw_done && w_done) break;
      waited++;
      if (waited > max_wait) begin
        tb_log::fail($sformatf(
                     "AXI-Lite write 0x%05h: no AW/W handshake in %0d cycles", addr, max_wait));
        vif.awvalid = 1'b0;
        vif.wvalid = 1'b0;
        ok = 1'b0;
        write_lock.put();
        return;
      end
    end

    // Take the response late
    waited = 0;
    forever begin
      if (waited >= b_lag) vif.bready = 1'b1;
      #1ps;
      b_fire = vif.bvalid === 1'b1 && vif.bready;
      if (b_fire) resp = vif.bresp;
      @(negedge vif.clk);
      if (b_fire) break;
      waited++;
      if (waited > max_wait) begin
        tb_log::fail($sformatf("AXI-Lite write 0x%05h: no B response in %0d cycles", addr, max_wait
                     ));
        ok = 1'b0;
        break;
      end
    end
    vif.bready = 1'b0;
    write_lock.put();
  endtask

  task automatic read(input logic [19:0] addr, output logic [31:0] data, output logic [1:0] resp,
                      output bit ok);
    int unsigned r_lag;
    bit fire;
    int unsigned waited;

    read_lock.get();
    ok = 1'b1;
    data = 'x;
    resp = 2'bxx;
    r_lag = $urandom_range(resp_delay_max);

    // Offer the address
    if (!offer_now && !offer_pair_now) @(negedge vif.clk);
    offer_now = 1'b0;
    vif.araddr = addr;
    vif.arprot = 3'b000;
    vif.arvalid = 1'b1;
    waited = 0;
    forever begin
      #1ps;
      fire = vif.arready === 1'b1;
      @(negedge vif.clk);
      if (fire) begin
        last_accept_wait = waited;
        read_accept_wait = waited;
        break;
      end
      waited++;
      if (waited > max_wait) begin
        tb_log::fail($sformatf("AXI-Lite read 0x%05h: no AR handshake in %0d cycles", addr, max_wait
                     ));
        vif.arvalid = 1'b0;
        ok = 1'b0;
        read_lock.put();
        return;
      end
    end
    vif.arvalid = 1'b0;

    // Take the data late
    waited = 0;
    forever begin
      if (waited >= r_lag) vif.rready = 1'b1;
      #1ps;
      fire = vif.rvalid === 1'b1 && vif.rready;
      if (fire) begin
        data = vif.rdata;
        resp = vif.rresp;
      end
      @(negedge vif.clk);
      if (fire) break;
      waited++;
      if (waited > max_wait) begin
        tb_log::fail($sformatf("AXI-Lite read 0x%05h: no R response in %0d cycles", addr, max_wait
                     ));
        ok = 1'b0;
        break;
      end
    end
    vif.rready = 1'b0;
    read_lock.put();
  endtask

  // Write and check the response
  task automatic write_expect(input logic [19:0] addr, input logic [31:0] data,
                              input logic [1:0] expect_resp = AXI_RESP_OKAY,
                              input logic [3:0] strb = 4'hf);
    logic [1:0] resp;
    bit ok;
    write(addr, data, resp, ok, strb);
    if (ok) begin
      tb_log::check(
          resp === expect_resp, $sformatf(
          "write 0x%05h = 0x%08h: response %0d, expected %0d", addr, data, resp, expect_resp));
    end
  endtask

  // Read and check the response
  task automatic read_expect(input logic [19:0] addr, output logic [31:0] data,
                             input logic [1:0] expect_resp = AXI_RESP_OKAY);
    logic [1:0] resp;
    bit ok;
    read(addr, data, resp, ok);
    if (ok) begin
      tb_log::check(resp === expect_resp, $sformatf(
                    "read 0x%05h: response %0d, expected %0d", addr, resp, expect_resp));
    end
  endtask
endclass
