// Bit-reversal reorder and spectrum requantizer

module bbp_acq_reorder #(
    parameter  int unsigned PATHS  = 2,
    parameter  int unsigned DATA_W = 18,
    localparam int unsigned POS_W  = 14,
    localparam int unsigned LANES  = 16,
    localparam int unsigned WORD_W = LANES * 16
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 enable,
    input  logic                                 in_valid,
    input  logic        [ POS_W-1:0]             in_position,
    input  logic signed [ PATHS-1:0][DATA_W-1:0] in_re,
    input  logic signed [ PATHS-1:0][DATA_W-1:0] in_im,
    output logic                                 copy_valid,
    output logic        [       9:0]             copy_addr,
    output logic        [WORD_W-1:0]             copy_word,
    output logic                                 copy_done,
    output logic        [       3:0]             exponent
);

  localparam int unsigned FRAME = 1 << (POS_W + 1 - PATHS);
  localparam int unsigned ADDR_W = 10;
  localparam int unsigned ENTRY_W = 2 * DATA_W;
  localparam int unsigned MAG_W = DATA_W;
  localparam int unsigned MANTISSA = 8;
  localparam int unsigned SCALED_W = DATA_W + 1;
  localparam int signed MANTISSA_MAX = 127;

  logic write_valid;
  logic [LANES-1:0] write_bank;
  logic [ADDR_W-1:0] write_addr;
  logic [PATHS-1:0][ENTRY_W-1:0] write_entry;
  logic [PATHS-1:0][3:0] write_lane;
  logic [MAG_W-1:0] frame_max;
  logic [PATHS-1:0][MAG_W-1:0] magnitude;
  logic [MAG_W-1:0] lane_max;
  logic [PATHS-1:0][POS_W-1:0] slot;
  logic magnitude_valid;
  logic frame_end;
  logic [2:0] end_line;
  logic copying;
  logic [ADDR_W:0] copy_count;
  logic read_valid;
  logic [ADDR_W-1:0] read_addr;
  logic [LANES-1:0][ENTRY_W-1:0] bank_rdata;
  logic scale_valid;
  logic [ADDR_W-1:0] scale_addr;
  logic signed [LANES-1:0][SCALED_W-1:0] scaled_re;
  logic signed [LANES-1:0][SCALED_W-1:0] scaled_im;
  logic [4:0] bit_length;

  function automatic logic [3:0] reverse4(input logic [3:0] value);
    for (int i = 0; i < 4; i++) reverse4[i] = value[3-i];
  endfunction

  function automatic logic [ADDR_W-1:0] reverse10(input logic [ADDR_W-1:0] value);
    for (int i = 0; i < ADDR_W; i++) reverse10[i] = value[ADDR_W-1-i];
  endfunction

  function automatic logic [MAG_W-1:0] magnitude_of(input logic signed [DATA_W-1:0] value);
    return value[DATA_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  function automatic logic [MANTISSA-1:0] clamp(input logic signed [SCALED_W-1:0] scaled);
    logic signed [SCALED_W-1:0] rounded;
    rounded = (scaled + SCALED_W'(1)) >>> 1;
    if (rounded > SCALED_W'(MANTISSA_MAX)) return MANTISSA'(MANTISSA_MAX);
    if (rounded < -SCALED_W'(MANTISSA_MAX)) return MANTISSA'(-MANTISSA_MAX);
    return rounded[MANTISSA-1:0];
  endfunction

  // Write slot t, which holds bin bitrev(t), to bank bitrev4(t[13:10]) at address bitrev10(t[9:0]).
  // Every bank then takes one unbroken run of 1,024 slots, and one address read from all 16 banks
  // gives 16 consecutive bins.
  always_comb begin
    for (int p = 0; p < PATHS; p++) begin
      slot[p] = (PATHS == 1) ? in_position : {1'(p), in_position[POS_W-2:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= enable && in_valid;
    end
    write_addr <= reverse10(in_position[ADDR_W-1:0]);
    for (int p = 0; p < PATHS; p++) begin
      write_lane[p]  <= reverse4(slot[p][POS_W-1:ADDR_W]);
      write_entry[p] <= {in_im[p], in_re[p]};
    end
  end

  // Enable the written banks
  always_comb begin
    write_bank = '0;
    for (int p = 0; p < PATHS; p++) begin
      write_bank[write_lane[p]] = write_valid;
    end
  end

  // Track the largest component
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      magnitude_valid <= 1'b0;
      frame_end <= 1'b0;
      end_line <= '0;
      frame_max <= '0;
    end else begin
      magnitude_valid <= enable && in_valid;
      frame_end <= enable && in_valid && (in_position == POS_W'(FRAME - 1));
      end_line <= {end_line[1:0], frame_end};
      if (copy_done) begin
        frame_max <= '0;
      end else if (magnitude_valid && (lane_max > frame_max)) begin
        frame_max <= lane_max;
      end
    end
    for (int p = 0; p < PATHS; p++) begin
      magnitude[p] <= magnitude_of($signed(in_re[p])) > magnitude_of($signed(in_im[p])) ?
          magnitude_of($signed(in_re[p])) : magnitude_of($signed(in_im[p]));
    end
  end

  // Take the larger path
  always_comb begin
    lane_max = magnitude[0];
    for (int p = 1; p < PATHS; p++) begin
      if (magnitude[p] > lane_max) lane_max = magnitude[p];
    end
  end

  // Choose the exponent so the largest component fits 8 bits
  always_comb begin
    bit_length = '0;
    for (int i = 0; i < MAG_W; i++) begin
      if (frame_max[i]) bit_length = 5'(i + 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exponent <= '0;
    end else if (end_line[2]) begin
      exponent <= bit_length > 5'(MANTISSA - 1) ? 4'(bit_length - 5'(MANTISSA - 1)) : 4'd0;
    end
  end

  // Copy out 16 bins per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copying <= 1'b0;
      copy_count <= '0;
      read_valid <= 1'b0;
      scale_valid <= 1'b0;
      copy_valid <= 1'b0;
      copy_done <= 1'b0;
    end else begin
      read_valid  <= copying;
      scale_valid <= read_valid;
      copy_valid  <= scale_valid;
      copy_done   <= 1'b0;
      if (end_line[2]) begin
        copying <= 1'b1;
        copy_count <= '0;
      end else if (copying) begin
        copy_count <= copy_count + 1'b1;
        if (copy_count == (ADDR_W + 1)'((1 << ADDR_W) - 1)) begin
          copying <= 1'b0;
        end
      end
      if (copy_valid && (copy_addr == ADDR_W'((1 << ADDR_W) - 1))) begin
        copy_done <= 1'b1;
      end
    end
    read_addr  <= copy_count[ADDR_W-1:0];
    scale_addr <= read_addr;
    copy_addr  <= scale_addr;
  end

  // Keep one bank per lane
  for (genvar j = 0; j < LANES; j++) begin : g_bank
    bbp_acq_ram #(
        .DEPTH      (1 << ADDR_W),
        .WIDTH      (ENTRY_W),
        .MACRO_DEPTH(2048),
        .MACRO_WIDTH(39)
    ) u_ram (
        .clk  (clk),
        .en   (write_bank[j] || copying),
        .we   (write_bank[j]),
        .addr (write_bank[j] ? write_addr : copy_count[ADDR_W-1:0]),
        .wdata(write_lane[0] == 4'(j) || PATHS == 1 ? write_entry[0] : write_entry[PATHS-1]),
        .rdata(bank_rdata[j])
    );

    // Shift by the exponent
    always_ff @(posedge clk) begin
      if (exponent == 4'd0) begin
        scaled_re[j] <= SCALED_W'($signed(bank_rdata[j][DATA_W-1:0])) <<< 1;
        scaled_im[j] <= SCALED_W'($signed(bank_rdata[j][ENTRY_W-1:DATA_W])) <<< 1;
      end else begin
        scaled_re[j] <= SCALED_W'($signed(bank_rdata[j][DATA_W-1:0])) >>> (exponent - 4'd1);
        scaled_im[j] <= SCALED_W'($signed(bank_rdata[j][ENTRY_W-1:DATA_W])) >>> (exponent - 4'd1);
      end
    end

    // Round and pack
    always_ff @(posedge clk) begin
      copy_word[j*16+:16] <= {clamp(scaled_im[j]), clamp(scaled_re[j])};
    end
  end

endmodule
