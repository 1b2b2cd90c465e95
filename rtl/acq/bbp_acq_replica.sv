// Local replica from the code store

module bbp_acq_replica
  import bbp_pkg::*;
#(
    parameter  int unsigned PATHS = 2,
    localparam int unsigned POS_W = 14,
    localparam int unsigned IN_W  = 18
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    fetch_start,
    input  logic        [     SLOT_W-1:0]           slot,
    input  logic                                    short_code,
    input  logic                                    boc,
    input  logic                                    flip,
    input  logic        [      POS_W-1:0]           flip_below,
    output logic                                    fetch_done,
    output logic                                    code_req,
    output logic        [CODE_ADDR_W-1:0]           code_addr,
    input  logic                                    code_gnt,
    input  logic                                    code_rvalid,
    input  logic        [CODE_WORD_W-1:0]           code_rdata,
    input  logic                                    feed_active,
    input  logic        [      POS_W-1:0]           position,
    output logic        [            2:0]           feed_tag,
    output logic        [      POS_W-1:0]           feed_position,
    output logic signed [      PATHS-1:0][IN_W-1:0] feed_re,
    output logic signed [      PATHS-1:0][IN_W-1:0] feed_im
);

  localparam int unsigned WORDS = 128;
  localparam int unsigned WORD_INDEX_W = 7;
  localparam int unsigned SHORT_WORDS = 32;
  localparam int unsigned CHIP_INDEX_W = 12;
  localparam int unsigned PRODUCT_W = POS_W + 10;
  localparam int unsigned SHORT_CHIPS = 1023;
  localparam int unsigned LATENCY = 4;
  localparam logic signed [IN_W-1:0] AMPLITUDE = 18'sd65536;

  logic [WORDS-1:0][CODE_WORD_W-1:0] code;
  logic [WORD_INDEX_W:0] request_count;
  logic [WORD_INDEX_W:0] response_count;
  logic [WORD_INDEX_W:0] word_total;
  logic [SLOT_W-1:0] fetch_slot;
  logic fetching;
  logic return_valid;
  logic [CODE_WORD_W-1:0] return_word;

  logic [PATHS-1:0][PRODUCT_W-1:0] product;
  logic [PATHS-1:0][CHIP_INDEX_W-1:0] chip_long;
  logic [PATHS-1:0] half_chip;
  logic [PATHS-1:0][1:0] wraps;
  logic [PATHS-1:0][CHIP_INDEX_W-1:0] chip;
  logic [PATHS-1:0] half_late;
  logic [PATHS-1:0] negative;
  logic [PATHS-1:0][2:0] flip_line;
  logic [LATENCY-1:0] active_line;
  logic [LATENCY-1:0][POS_W-1:0] position_line;

  // Fetch the code words in order, one request outstanding per grant. The whole code (up to 4,096
  // chips) is fetched into a register file first, so the replica runs at one sample per cycle per
  // path.
  assign code_req  = fetching && (request_count < word_total);
  assign code_addr = {fetch_slot, SLOT_WORD_W'(CODE_PILOT_BASE) + SLOT_WORD_W'(request_count)};

  // Hold the slot and length of the fetch, so that no input reaches the code requests
  always_ff @(posedge clk) begin
    if (fetch_start) begin
      fetch_slot <= slot;
      word_total <= short_code ? (WORD_INDEX_W + 1)'(SHORT_WORDS) : (WORD_INDEX_W + 1)'(WORDS);
    end
  end

  // Register the returned word here, because it crosses the die from the code store
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_valid <= 1'b0;
    end else begin
      return_valid <= code_rvalid;
    end
  end

  always_ff @(posedge clk) begin
    return_word <= code_rdata;
  end

  // Count requests and responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetching <= 1'b0;
      fetch_done <= 1'b0;
      request_count <= '0;
      response_count <= '0;
    end else if (fetch_start) begin
      fetching <= 1'b1;
      fetch_done <= 1'b0;
      request_count <= '0;
      response_count <= '0;
    end else begin
      if (code_req && code_gnt) begin
        request_count <= request_count + 1'b1;
      end
      if (return_valid) begin
        response_count <= response_count + 1'b1;
      end
      if (fetching && (response_count == word_total)) begin
        fetching   <= 1'b0;
        fetch_done <= 1'b1;
      end
    end
  end

  // Store the returned words
  always_ff @(posedge clk) begin
    if (return_valid) begin
      code[response_count[WORD_INDEX_W-1:0]] <= return_word;
    end
  end

  // Locate the half-chip floor(s * 1023 / 2048) of sample s on each path, which is exact at
  // 4.096 Msps for 1.023 Mcps
  always_ff @(posedge clk) begin
    for (int p = 0; p < PATHS; p++) begin
      product[p] <= ({PRODUCT_W'(p * (1 << (POS_W - 1)) * (PATHS - 1)) + PRODUCT_W'(position)}
          << 10) - (PRODUCT_W'(p * (1 << (POS_W - 1)) * (PATHS - 1)) + PRODUCT_W'(position));
    end
  end

  // Mark samples below the flip index for the sign-flipped replica
  always_ff @(posedge clk) begin
    for (int p = 0; p < PATHS; p++) begin
      flip_line[p] <= {
        flip_line[p][1:0],
        flip && ((PATHS == 1 ? position : {1'(p), position[POS_W-2:0]}) < flip_below)
      };
    end
  end

  // Fold a short code into its 1,023 chips
  always_ff @(posedge clk) begin
    for (int p = 0; p < PATHS; p++) begin
      chip_long[p] <= product[p][PRODUCT_W-1:12];
      half_chip[p] <= product[p][11];
    end
  end

  always_comb begin
    for (int p = 0; p < PATHS; p++) begin
      if (!short_code) begin
        wraps[p] = 2'd0;
      end else if (chip_long[p] >= CHIP_INDEX_W'(3 * SHORT_CHIPS)) begin
        wraps[p] = 2'd3;
      end else if (chip_long[p] >= CHIP_INDEX_W'(2 * SHORT_CHIPS)) begin
        wraps[p] = 2'd2;
      end else if (chip_long[p] >= CHIP_INDEX_W'(SHORT_CHIPS)) begin
        wraps[p] = 2'd1;
      end else begin
        wraps[p] = 2'd0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PATHS; p++) begin
      chip[p] <= chip_long[p] - CHIP_INDEX_W'(wraps[p]) * CHIP_INDEX_W'(SHORT_CHIPS);
      half_late[p] <= half_chip[p];
    end
  end

  // Read the chip and apply the BOC(1,1) sign
  always_ff @(posedge clk) begin
    for (int p = 0; p < PATHS; p++) begin
      negative[p] <= code[chip[p][CHIP_INDEX_W-1:5]][chip[p][4:0]] ^ (boc && half_late[p]) ^
          flip_line[p][2];
    end
  end

  // Drive the replica samples
  always_comb begin
    for (int p = 0; p < PATHS; p++) begin
      feed_re[p] = negative[p] ? -AMPLITUDE : AMPLITUDE;
      feed_im[p] = '0;
    end
  end

  // Carry the position and frame flag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_line <= '0;
    end else begin
      active_line <= {active_line[LATENCY-2:0], feed_active};
    end
    position_line <= {position_line[LATENCY-2:0], position};
  end

  assign feed_tag = {2'b00, active_line[LATENCY-1]};
  assign feed_position = position_line[LATENCY-1];

endmodule
