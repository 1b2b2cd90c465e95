// One-port RAM

module bbp_ram_sp #(
    parameter  int unsigned DEPTH  = 2048,
    parameter  int unsigned WIDTH  = 36,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Keep this RAM without a write mask, because arrays over 4,096 bits map to the ASAP7 fakeram
  // macros in the layout flow, which have none.
  logic [WIDTH-1:0] mem[DEPTH];

  // Read and write
  // A write cycle also reads and returns the old contents of the written word.
  always_ff @(posedge clk) begin
    if (en) begin
      rdata <= mem[addr];
      if (we) begin
        mem[addr] <= wdata;
      end
    end
  end

endmodule
