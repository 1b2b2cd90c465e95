// Reset synchronizer

// Assertion is asynchronous and release is synchronous. The output therefore goes low without
// a clock edge, so it is known from the first edge on even when the clock starts after the reset
// (clk_sample comes from the RF chip), and its rising edge meets recovery time. Every flop that
// the output drives uses it as a synchronous reset.
module bbp_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_out_n
);

  logic [STAGES-1:0] chain;

  // Shift in the release
  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      chain <= '0;
    end else begin
      chain <= {chain[STAGES-2:0], 1'b1};
    end
  end

  assign rst_out_n = chain[STAGES-1];

endmodule
