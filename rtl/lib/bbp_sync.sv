// Two-flop level synchronizer

module bbp_sync #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  logic [WIDTH-1:0] meta;

  // Capture and settle
  // Every bit is synchronized on its own, so a multi-bit d must change one bit at a time (Gray
  // code) or be held stable while q is used. Tie rst_n high where a reset value would be wrong.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta <= RESET;
      q    <= RESET;
    end else begin
      meta <= d;
      q    <= meta;
    end
  end

endmodule
