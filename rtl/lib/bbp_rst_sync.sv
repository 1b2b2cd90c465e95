// Reset synchronizer

module bbp_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_out_n
);

  logic [STAGES-1:0] chain;

  // Shift in the release
  // Assert asynchronously to make the output known from the first edge, even when the clock
  // starts after the reset (clk_sample comes from the RF chip). Every flop it drives uses it as a
  // synchronous reset.
  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      chain <= '0;
    end else begin
      chain <= {chain[STAGES-2:0], 1'b1};
    end
  end

  assign rst_out_n = chain[STAGES-1];

endmodule
