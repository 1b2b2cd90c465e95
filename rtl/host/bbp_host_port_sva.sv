// Register port checker

module bbp_host_port_sva
  import bbp_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    // The byte lane bits of the addresses are ignored, as in the port.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input logic [REG_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  s_axil_awvalid,
    input logic                  s_axil_awready,
    input logic [REG_DATA_W-1:0] s_axil_wdata,
    input logic [           3:0] s_axil_wstrb,
    input logic                  s_axil_wvalid,
    input logic                  s_axil_wready,
    input logic                  s_axil_arvalid,
    input logic                  s_axil_arready,
    input logic [           1:0] s_axil_bresp,
    input logic                  s_axil_bvalid,
    input logic                  s_axil_bready,
    input logic [REG_DATA_W-1:0] s_axil_rdata,
    input logic [           1:0] s_axil_rresp,
    input logic                  s_axil_rvalid,
    input logic                  s_axil_rready,
    input logic                  port_free,
    input logic                  write_start,
    input logic                  read_start,
    input logic [REG_ADDR_W-1:0] write_addr,
    input logic [REG_DATA_W-1:0] write_data,
    input logic [           3:0] write_strb,
    input logic [REG_ADDR_W-1:0] read_addr,
    input logic                  access_start,
    input logic                  access_write,
    input logic [REG_ADDR_W-1:0] access_addr,
    input logic [REG_DATA_W-1:0] access_wdata,
    input logic [           3:0] access_wstrb,
    input logic                  resp_valid,
    input logic                  resp_taken
);

  // Mirrors of the request holding registers
  logic                  aw_mirror_valid_q;
  logic [REG_ADDR_W-1:0] aw_mirror_addr_q;
  logic                  w_mirror_valid_q;
  logic [REG_DATA_W-1:0] w_mirror_data_q;
  logic [           3:0] w_mirror_strb_q;
  logic                  ar_mirror_valid_q;
  logic [REG_ADDR_W-1:0] ar_mirror_addr_q;
  logic                  aw_take;
  logic                  w_take;
  logic                  ar_take;
  logic                  write_waiting;
  logic                  read_waiting;
  logic [REG_ADDR_W-1:0] aw_expect;
  logic [REG_DATA_W-1:0] w_data_expect;
  logic [           3:0] w_strb_expect;
  logic [REG_ADDR_W-1:0] ar_expect;

  // Fairness tracking
  logic                  write_went_last_q;
  logic                  writes_passed_q;
  logic                  reads_passed_q;

  // Check ready and valid low in reset
  assert property (@(posedge clk) !rst_n |=> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  assert property (@(posedge clk) !rst_n |=> !s_axil_bvalid && !s_axil_rvalid);

  // Follow requests through the holding registers
  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign aw_expect = aw_mirror_valid_q ? aw_mirror_addr_q : {s_axil_awaddr[REG_ADDR_W-1:2], 2'b00};
  assign w_data_expect = w_mirror_valid_q ? w_mirror_data_q : s_axil_wdata;
  assign w_strb_expect = w_mirror_valid_q ? w_mirror_strb_q : s_axil_wstrb;
  assign ar_expect = ar_mirror_valid_q ? ar_mirror_addr_q : {s_axil_araddr[REG_ADDR_W-1:2], 2'b00};
  assign write_waiting = (aw_mirror_valid_q || aw_take) && (w_mirror_valid_q || w_take);
  assign read_waiting = ar_mirror_valid_q || ar_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_mirror_valid_q <= 1'b0;
      w_mirror_valid_q  <= 1'b0;
      ar_mirror_valid_q <= 1'b0;
    end else begin
      if (aw_take && !write_start) begin
        aw_mirror_valid_q <= 1'b1;
        aw_mirror_addr_q  <= {s_axil_awaddr[REG_ADDR_W-1:2], 2'b00};
      end else if (write_start) begin
        aw_mirror_valid_q <= 1'b0;
      end
      if (w_take && !write_start) begin
        w_mirror_valid_q <= 1'b1;
        w_mirror_data_q  <= s_axil_wdata;
        w_mirror_strb_q  <= s_axil_wstrb;
      end else if (write_start) begin
        w_mirror_valid_q <= 1'b0;
      end
      if (ar_take && !read_start) begin
        ar_mirror_valid_q <= 1'b1;
        ar_mirror_addr_q  <= {s_axil_araddr[REG_ADDR_W-1:2], 2'b00};
      end else if (read_start) begin
        ar_mirror_valid_q <= 1'b0;
      end
    end
  end

  // Check requests enter only empty registers
  assert property (@(posedge clk) disable iff (!rst_n) aw_take |-> !aw_mirror_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> !w_mirror_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n) ar_take |-> !ar_mirror_valid_q);

  // Check each request starts once, unchanged
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_start |-> port_free && write_waiting && !read_start);
  assert property (@(posedge clk) disable iff (!rst_n) read_start |-> port_free && read_waiting);
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_start |-> write_addr == aw_expect && write_data == w_data_expect &&
                   write_strb == w_strb_expect);
  assert property (@(posedge clk) disable iff (!rst_n) read_start |-> read_addr == ar_expect);

  // Check the access registers load
  assert property (@(posedge clk) disable iff (!rst_n) access_start == (write_start || read_start));
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_start |=> access_write && access_addr == $past(
      write_addr
  ) && access_wdata == $past(
      write_data
  ) && access_wstrb == $past(
      write_strb
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_start |=> !access_write && access_addr == $past(
      read_addr
  ) && access_wstrb == '0);
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      access_addr
  ) || !$stable(
      access_write
  ) |-> $past(
      access_start
  ));

  // Check a free port never idles
  assert property (@(posedge clk) disable iff (!rst_n)
                   port_free && (write_waiting || read_waiting) |-> write_start || read_start);

  // Count the accesses that pass a waiting request of the other kind
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_went_last_q <= 1'b0;
      writes_passed_q   <= 1'b0;
      reads_passed_q    <= 1'b0;
    end else begin
      if (write_start || read_start) begin
        write_went_last_q <= write_start;
      end
      if (read_start) begin
        writes_passed_q <= 1'b0;
      end else if (write_start && read_waiting) begin
        writes_passed_q <= 1'b1;
      end
      if (write_start) begin
        reads_passed_q <= 1'b0;
      end else if (read_start && write_waiting) begin
        reads_passed_q <= 1'b1;
      end
    end
  end

  // Check reads and writes alternate
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_start && read_waiting |-> !write_went_last_q);
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_start && write_waiting |-> write_went_last_q);
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_start && read_waiting |-> !writes_passed_q);
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_start && write_waiting |-> !reads_passed_q);

  // Check the response channels
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid == (resp_valid && access_write) &&
                   s_axil_rvalid == (resp_valid && !access_write));
  assert property (@(posedge clk) disable iff (!rst_n)
                   resp_valid |-> resp_taken == (access_write ? s_axil_bready : s_axil_rready));
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=>
                   s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ));

endmodule

bind bbp_host_port bbp_host_port_sva u_port_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .port_free     (port_free),
    .write_start   (write_start),
    .read_start    (read_start),
    .write_addr    (write_addr),
    .write_data    (write_data),
    .write_strb    (write_strb),
    .read_addr     (read_addr),
    .access_start  (access_start),
    .access_write  (access_write),
    .access_addr   (access_addr),
    .access_wdata  (access_wdata),
    .access_wstrb  (access_wstrb),
    .resp_valid    (resp_valid),
    .resp_taken    (resp_taken)
);
