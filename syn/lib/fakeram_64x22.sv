// ASAP7 fakeram_64x22 simulation model

module fakeram_64x22 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [5:0] addr_in,
    input logic [21:0] wd_in,
    output logic [21:0] rd_out
);

  logic [21:0] mem[64];

  // Read the old word, then write
  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= mem[addr_in];
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
    end
  end

endmodule
