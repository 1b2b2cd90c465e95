// Snapshot capture buffer

module bbp_acq_capture #(
    parameter  int unsigned PATHS  = 2,
    localparam int unsigned POS_W  = 14,
    localparam int unsigned IN_W   = 18,
    localparam int unsigned BLOCKS = 5
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              restart,
    input  logic                              in_valid,
    input  logic signed [      3:0]           in_re,
    input  logic signed [      3:0]           in_im,
    output logic        [      2:0]           blocks_written,
    input  logic                              feed_active,
    input  logic        [POS_W-1:0]           position,
    output logic        [      2:0]           feed_tag,
    output logic        [POS_W-1:0]           feed_position,
    output logic signed [PATHS-1:0][IN_W-1:0] feed_re,
    output logic signed [PATHS-1:0][IN_W-1:0] feed_im
);

  localparam int unsigned LANES = 32;
  localparam int unsigned LANE_W = 5;
  localparam int unsigned WORDS = 256;
  localparam int unsigned WORD_ADDR_W = 8;
  localparam int unsigned WORD_W = LANES * 8;
  localparam int unsigned SCALE = 13;

  logic [POS_W-1:0] write_index;
  logic [WORD_W-1:0] packing;
  logic pending;
  logic pending_bank;
  logic [WORD_ADDR_W-1:0] pending_addr;
  logic pending_last;
  logic [1:0] read_bank;
  logic [1:0] bank_en;
  logic [1:0] bank_we;
  logic [1:0][WORD_ADDR_W-1:0] bank_addr;
  logic [1:0][WORD_W-1:0] bank_rdata;
  logic write_blocked;

  logic s1_active;
  logic [POS_W-1:0] s1_position;
  logic [1:0][WORD_W-1:0] held;
  logic [1:0][WORD_W-1:0] word_now;
  logic [PATHS-1:0][7:0] picked;

  // Pack samples into words
  always_ff @(posedge clk) begin
    if (in_valid) begin
      packing[write_index[LANE_W-1:0]*8+:8] <= {in_im, in_re};
    end
  end

  // Post a full word and count blocks
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      write_index <= '0;
      pending <= 1'b0;
      blocks_written <= '0;
    end else begin
      if (pending && !write_blocked) begin
        pending <= 1'b0;
        if (pending_last) begin
          blocks_written <= blocks_written + 1'b1;
        end
      end
      if (in_valid && (blocks_written < 3'(BLOCKS))) begin
        write_index <= write_index + 1'b1;
        if (write_index[LANE_W-1:0] == LANE_W'(LANES - 1)) begin
          pending <= 1'b1;
          pending_bank <= write_index[POS_W-1];
          pending_addr <= write_index[POS_W-2:LANE_W];
          pending_last <= (write_index == POS_W'((1 << POS_W) - 1));
        end
      end
    end
  end

  // Read one word per bank every 32 positions, writes wait for a free cycle
  if (PATHS == 1) begin : g_read_one
    assign read_bank = feed_active && (position[LANE_W-1:0] == '0) ?
        (position[POS_W-1] ? 2'b10 : 2'b01) : 2'b00;
  end else begin : g_read_two
    assign read_bank = feed_active && (position[LANE_W-1:0] == '0) ? 2'b11 : 2'b00;
  end

  assign write_blocked = read_bank[pending_bank];

  // Keep the 16,384 samples of a block in two one-port banks (low and high half), 32 samples a
  // word. The next block can be written while the FFT reads the current one, because the read
  // starts once a block is complete and runs at least nine times faster than the writer.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic [WORD_W-1:0] bank_wdata;

    assign bank_we[b]   = pending && !write_blocked && (pending_bank == 1'(b));
    assign bank_en[b]   = read_bank[b] || bank_we[b];
    assign bank_addr[b] = bank_we[b] ? pending_addr : position[POS_W-2:LANE_W];
    assign bank_wdata   = packing;

    bbp_acq_ram #(
        .DEPTH      (WORDS),
        .WIDTH      (WORD_W),
        .MACRO_DEPTH(256),
        .MACRO_WIDTH(256)
    ) u_ram (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(bank_wdata),
        .rdata(bank_rdata[b])
    );
  end

  // Hold the word for the rest of its 32 positions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_active <= 1'b0;
    end else begin
      s1_active <= feed_active;
    end
    s1_position <= position;
  end

  for (genvar b = 0; b < 2; b++) begin : g_hold
    assign word_now[b] = (s1_position[LANE_W-1:0] == '0) ? bank_rdata[b] : held[b];

    always_ff @(posedge clk) begin
      if (s1_position[LANE_W-1:0] == '0) begin
        held[b] <= bank_rdata[b];
      end
    end
  end

  // Pick the sample of each path
  if (PATHS == 1) begin : g_pick_one
    assign picked[0] = word_now[s1_position[POS_W-1]][s1_position[LANE_W-1:0]*8+:8];
  end else begin : g_pick_two
    for (genvar p = 0; p < PATHS; p++) begin : g_lane
      assign picked[p] = word_now[p][s1_position[LANE_W-1:0]*8+:8];
    end
  end

  // Scale to the FFT input
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feed_tag <= '0;
    end else begin
      feed_tag <= {2'b00, s1_active};
    end
    feed_position <= s1_position;
    for (int p = 0; p < PATHS; p++) begin
      feed_re[p] <= IN_W'($signed(picked[p][3:0])) <<< SCALE;
      feed_im[p] <= IN_W'($signed(picked[p][7:4])) <<< SCALE;
    end
  end

endmodule
