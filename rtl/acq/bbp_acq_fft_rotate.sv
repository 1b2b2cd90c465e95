// Twiddle multiplier between radix-2^2 pairs

module bbp_acq_fft_rotate #(
    parameter int unsigned PAIR   = 0,
    parameter int unsigned DATA_W = 18,
    parameter int unsigned TAG_W  = 3,
    parameter int unsigned POS_W  = 14
) (
    input  logic                     clk,
    input  logic signed [DATA_W-1:0] in_re,
    input  logic signed [DATA_W-1:0] in_im,
    input  logic        [ TAG_W-1:0] in_tag,
    input  logic        [ POS_W-1:0] in_position,
    output logic signed [DATA_W-1:0] out_re,
    output logic signed [DATA_W-1:0] out_im,
    output logic        [ TAG_W-1:0] out_tag,
    output logic        [ POS_W-1:0] out_position
);

  localparam int unsigned SUB_BITS = POS_W - 2 - 2 * PAIR;
  localparam int unsigned TWIDDLE_W = 17;
  localparam int unsigned PRODUCT_W = DATA_W + TWIDDLE_W;
  localparam int unsigned ACC_W = PRODUCT_W + 1;
  localparam int unsigned FRACTION = 15;
  localparam int unsigned ALIGN = 4;
  localparam int unsigned LATENCY = ALIGN + 3;
  localparam int unsigned INDEX_W = 12;
  localparam int unsigned QUARTER = 1 << INDEX_W;
  localparam int unsigned EIGHTH = QUARTER / 2;

  logic [SUB_BITS-1:0] n3;
  logic k1;
  logic k2;
  logic [POS_W-1:0] exponent;
  logic [1:0] quadrant;
  logic [1:0] quadrant_read;
  logic mirror;
  logic mirror_read;
  logic [INDEX_W-1:0] index;
  logic [15:0] rom_cosine;
  logic [15:0] rom_sine;
  logic signed [TWIDDLE_W-1:0] cosine;
  logic signed [TWIDDLE_W-1:0] sine;
  logic signed [TWIDDLE_W-1:0] twiddle_re;
  logic signed [TWIDDLE_W-1:0] twiddle_im;
  logic signed [ALIGN-1:0][DATA_W-1:0] wait_re;
  logic signed [ALIGN-1:0][DATA_W-1:0] wait_im;
  logic signed [PRODUCT_W-1:0] product_rr;
  logic signed [PRODUCT_W-1:0] product_ii;
  logic signed [PRODUCT_W-1:0] product_ri;
  logic signed [PRODUCT_W-1:0] product_ir;
  logic signed [ACC_W-1:0] acc_re;
  logic signed [ACC_W-1:0] acc_im;
  // Drop the fraction and the guard bits above the bounded result
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ACC_W-1:0] round_re;
  logic signed [ACC_W-1:0] round_im;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LATENCY-1:0][TAG_W-1:0] tag_line;
  logic [LATENCY-1:0][POS_W-1:0] position_line;

  // Form n3 (k1 + 2 k2) in units of the full transform
  assign n3 = in_position[SUB_BITS-1:0];
  assign k1 = in_position[SUB_BITS+1];
  assign k2 = in_position[SUB_BITS];

  always_ff @(posedge clk) begin
    exponent <= ((POS_W'(n3) & {POS_W{k1}}) + ((POS_W'(n3) << 1) & {POS_W{k2}})) << (2 * PAIR);
  end

  // Fold the angle into the first octant
  always_ff @(posedge clk) begin
    quadrant <= exponent[POS_W-1:POS_W-2];
    mirror <= exponent[INDEX_W-1:0] > INDEX_W'(EIGHTH);
    index    <= exponent[INDEX_W-1:0] > INDEX_W'(EIGHTH) ?
        INDEX_W'(QUARTER - exponent[INDEX_W-1:0]) : exponent[INDEX_W-1:0];
  end

  // Read the table
  bbp_acq_twiddle_rom u_rom (
      .clk   (clk),
      .index (index),
      .cosine(rom_cosine),
      .sine  (rom_sine)
  );

  // Delay the fold to the table output
  always_ff @(posedge clk) begin
    quadrant_read <= quadrant;
    mirror_read   <= mirror;
  end

  // Unfold to W = cos - j sin, times (-j) per quadrant
  assign cosine = mirror_read ? TWIDDLE_W'(rom_sine) : TWIDDLE_W'(rom_cosine);
  assign sine   = mirror_read ? TWIDDLE_W'(rom_cosine) : TWIDDLE_W'(rom_sine);

  always_ff @(posedge clk) begin
    unique case (quadrant_read)
      2'd0: begin
        twiddle_re <= cosine;
        twiddle_im <= -sine;
      end
      2'd1: begin
        twiddle_re <= -sine;
        twiddle_im <= -cosine;
      end
      2'd2: begin
        twiddle_re <= -cosine;
        twiddle_im <= sine;
      end
      default: begin
        twiddle_re <= sine;
        twiddle_im <= cosine;
      end
    endcase
  end

  // Hold the data while the twiddle is formed
  always_ff @(posedge clk) begin
    wait_re[0] <= in_re;
    wait_im[0] <= in_im;
    for (int i = 1; i < ALIGN; i++) begin
      wait_re[i] <= wait_re[i-1];
      wait_im[i] <= wait_im[i-1];
    end
  end

  // Multiply
  always_ff @(posedge clk) begin
    product_rr <= $signed(wait_re[ALIGN-1]) * twiddle_re;
    product_ii <= $signed(wait_im[ALIGN-1]) * twiddle_im;
    product_ri <= $signed(wait_re[ALIGN-1]) * twiddle_im;
    product_ir <= $signed(wait_im[ALIGN-1]) * twiddle_re;
  end

  // Add the partial products
  always_ff @(posedge clk) begin
    acc_re <= ACC_W'(product_rr) - ACC_W'(product_ii);
    acc_im <= ACC_W'(product_ri) + ACC_W'(product_ir);
  end

  // Round half to even and drop the fraction
  assign round_re = acc_re + ACC_W'((1 << (FRACTION - 1)) - 1) + ACC_W'(acc_re[FRACTION]);
  assign round_im = acc_im + ACC_W'((1 << (FRACTION - 1)) - 1) + ACC_W'(acc_im[FRACTION]);

  always_ff @(posedge clk) begin
    out_re <= round_re[FRACTION+:DATA_W];
    out_im <= round_im[FRACTION+:DATA_W];
  end

  // Carry the tag and position
  always_ff @(posedge clk) begin
    tag_line[0] <= in_tag;
    position_line[0] <= in_position;
    for (int i = 1; i < LATENCY; i++) begin
      tag_line[i] <= tag_line[i-1];
      position_line[i] <= position_line[i-1];
    end
  end

  assign out_tag = tag_line[LATENCY-1];
  assign out_position = position_line[LATENCY-1];

endmodule
