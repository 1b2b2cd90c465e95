// One-port RAM

// Read-first: a write cycle also reads, and rdata then shows the old contents of the written
// word. rdata holds its value in cycles without en. Arrays over 4,096 bits map to the ASAP7
// fakeram macros in the layout flow, which have no write mask.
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

  logic [WIDTH-1:0] mem[DEPTH];

  // Read and write
  always_ff @(posedge clk) begin
    if (en) begin
      rdata <= mem[addr];
      if (we) begin
        mem[addr] <= wdata;
      end
    end
  end

endmodule
