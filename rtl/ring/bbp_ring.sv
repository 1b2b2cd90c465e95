// Band sample ring

module bbp_ring
  import bbp_pkg::*;
(
    input  logic                      clk,
    input  logic                      sample_valid,
    input  sample_t                   sample,
    input  logic                      word_done,
    input  logic                      ram_en,
    input  logic                      ram_we,
    input  logic    [RING_ADDR_W-1:0] ram_addr,
    output logic    [RING_WORD_W-1:0] ram_rdata
);

  logic [RING_WORD_W-SAMPLE_BITS-1:0] pack;
  logic [            RING_WORD_W-1:0] hold;

  // Pack six samples into a word
  // Samples enter at the top and shift down, so sample 0 of a word ends in the low bits.
  always_ff @(posedge clk) begin
    if (sample_valid) begin
      pack <= {sample, pack[RING_WORD_W-SAMPLE_BITS-1:SAMPLE_BITS]};
      if (word_done) begin
        hold <= {sample, pack};
      end
    end
  end

  // Store words
  bbp_ram_sp #(
      .DEPTH(RING_WORDS),
      .WIDTH(RING_WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(hold),
      .rdata(ram_rdata)
  );

endmodule
