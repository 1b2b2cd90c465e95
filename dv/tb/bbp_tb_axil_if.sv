// AXI4-Lite pins seen by the testbench

// The classes drive and read these signals through virtual interfaces, which lint cannot see.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface bbp_tb_axil_if (
    input logic clk
);
  import bbp_pkg::*;

  logic [REG_ADDR_W-1:0] awaddr;
  logic [           2:0] awprot;
  logic                  awvalid;
  logic                  awready;
  logic [REG_DATA_W-1:0] wdata;
  logic [           3:0] wstrb;
  logic                  wvalid;
  logic                  wready;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic                  bready;
  logic [REG_ADDR_W-1:0] araddr;
  logic [           2:0] arprot;
  logic                  arvalid;
  logic                  arready;
  logic [REG_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rvalid;
  logic                  rready;
endinterface
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
