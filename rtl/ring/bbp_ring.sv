// Band sample ring

module bbp_ring
  import bbp_pkg::*;
(
    input  logic                      clk,
    input  logic                      sample_valid,
    input  sample_t                   sample,
    input  logic                      word_done,
    input  logic    [RING_MARK_W-1:0] word_mark,
    input  logic                      ram_en,
    input  logic                      ram_we,
    input  logic    [RING_ADDR_W-1:0] ram_addr,
    output logic    [RING_WORD_W-1:0] ram_rdata
);

  localparam int unsigned PACK_SAMPLES = RING_SAMPLES_PER_WORD - 1;

  sample_t    [PACK_SAMPLES-1:0] pack;
  ring_word_t                    hold;

  // Pack six samples into a word
  // Samples enter at the top and shift down, so sample 0 of a word ends in the low bits.
  always_ff @(posedge clk) begin
    if (sample_valid) begin
      pack <= {sample, pack[PACK_SAMPLES-1:1]};
      if (word_done) begin
        hold.mark    <= word_mark;
        hold.samples <= {sample, pack};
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
