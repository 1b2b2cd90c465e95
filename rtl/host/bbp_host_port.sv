// Register port handshakes

module bbp_host_port
  import bbp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The byte lane bits of the addresses are not used by any register.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr,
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
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [REG_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    output logic [REG_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,

    input  logic                  port_free,
    output logic                  access_start,
    output logic                  access_write,
    output logic [REG_ADDR_W-1:0] access_addr,
    output logic [REG_DATA_W-1:0] access_wdata,
    output logic [           3:0] access_wstrb,

    input  logic                  resp_valid,
    input  logic                  resp_error,
    input  logic [REG_DATA_W-1:0] resp_rdata,
    output logic                  resp_taken
);

  logic                  awready_q;
  logic                  wready_q;
  logic                  arready_q;
  logic                  aw_full_q;
  logic                  w_full_q;
  logic                  ar_full_q;
  logic [REG_ADDR_W-1:0] aw_addr_q;
  logic [REG_DATA_W-1:0] w_data_q;
  logic [           3:0] w_strb_q;
  logic [REG_ADDR_W-1:0] ar_addr_q;
  logic                  write_last_q;
  logic                  access_write_q;
  logic [REG_ADDR_W-1:0] access_addr_q;
  logic [REG_DATA_W-1:0] access_wdata_q;
  logic [           3:0] access_wstrb_q;
  logic                  write_start;
  logic                  read_start;
  logic [REG_ADDR_W-1:0] write_addr;
  logic [REG_DATA_W-1:0] write_data;
  logic [           3:0] write_strb;
  logic [REG_ADDR_W-1:0] read_addr;
  logic                  aw_take;
  logic                  w_take;
  logic                  ar_take;
  logic                  aw_held;
  logic                  w_held;
  logic                  ar_held;
  logic                  write_held;

  // Take requests into the holding registers
  assign aw_take = s_axil_awvalid && awready_q;
  assign w_take = s_axil_wvalid && wready_q;
  assign ar_take = s_axil_arvalid && arready_q;

  assign aw_held = aw_full_q || aw_take;
  assign w_held = w_full_q || w_take;
  assign ar_held = ar_full_q || ar_take;
  assign write_held = aw_held && w_held;

  // Select held or incoming fields
  assign write_addr = aw_full_q ? aw_addr_q : {s_axil_awaddr[REG_ADDR_W-1:2], 2'b00};
  assign write_data = w_full_q ? w_data_q : s_axil_wdata;
  assign write_strb = w_full_q ? w_strb_q : s_axil_wstrb;
  assign read_addr = ar_full_q ? ar_addr_q : {s_axil_araddr[REG_ADDR_W-1:2], 2'b00};

  // Alternate when both a write and a read are held
  assign write_start = port_free && write_held && !(ar_held && write_last_q);
  assign read_start = port_free && ar_held && !(write_held && !write_last_q);

  // Remember which kind went last
  // The flag resets to a read, so the first contest after reset goes to the write.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_last_q <= 1'b0;
    end else if (write_start || read_start) begin
      write_last_q <= write_start;
    end
  end

  // Keep what the port cannot start yet, and take more only into an empty register
  // Each ready output has its own flop beside the full flag, so the port is driven from a
  // register with no gate between.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
      ar_full_q <= 1'b0;
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
      arready_q <= 1'b0;
    end else begin
      aw_full_q <= aw_held && !write_start;
      w_full_q  <= w_held && !write_start;
      ar_full_q <= ar_held && !read_start;
      awready_q <= !(aw_held && !write_start);
      wready_q  <= !(w_held && !write_start);
      arready_q <= !(ar_held && !read_start);
    end
  end

  // Capture request fields
  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_addr_q <= {s_axil_awaddr[REG_ADDR_W-1:2], 2'b00};
    end
    if (w_take) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
    if (ar_take) begin
      ar_addr_q <= {s_axil_araddr[REG_ADDR_W-1:2], 2'b00};
    end
  end

  // Load the chosen request into the access registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_write_q <= 1'b0;
      access_addr_q  <= '0;
      access_wdata_q <= '0;
      access_wstrb_q <= '0;
    end else if (write_start) begin
      access_write_q <= 1'b1;
      access_addr_q  <= write_addr;
      access_wdata_q <= write_data;
      access_wstrb_q <= write_strb;
    end else if (read_start) begin
      access_write_q <= 1'b0;
      access_addr_q  <= read_addr;
      access_wstrb_q <= '0;
    end
  end

  // Drive the access and ready outputs
  assign access_start = write_start || read_start;
  assign access_write = access_write_q;
  assign access_addr = access_addr_q;
  assign access_wdata = access_wdata_q;
  assign access_wstrb = access_wstrb_q;

  assign s_axil_awready = awready_q;
  assign s_axil_wready = wready_q;
  assign s_axil_arready = arready_q;

  // Offer the response on its own channel
  assign s_axil_bvalid = resp_valid && access_write_q;
  assign s_axil_rvalid = resp_valid && !access_write_q;
  assign s_axil_bresp = resp_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign s_axil_rresp = resp_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign s_axil_rdata = resp_rdata;
  assign resp_taken = access_write_q ? s_axil_bready : s_axil_rready;

endmodule
