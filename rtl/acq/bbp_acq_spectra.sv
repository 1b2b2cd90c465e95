// Stored spectra and the correlation product

module bbp_acq_spectra #(
    parameter  int unsigned PATHS  = 2,
    localparam int unsigned POS_W  = 14,
    localparam int unsigned IN_W   = 18,
    localparam int unsigned LANES  = 16,
    localparam int unsigned WORD_W = LANES * 16,
    localparam int unsigned BLOCKS = 5
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               copy_valid,
    input  logic                               copy_replica,
    input  logic        [       2:0]           copy_block,
    input  logic        [       9:0]           copy_addr,
    input  logic        [WORD_W-1:0]           copy_word,
    input  logic                               feed_active,
    input  logic                               feed_first,
    input  logic                               feed_last,
    input  logic        [ POS_W-1:0]           position,
    input  logic        [       2:0]           block,
    input  logic signed [       7:0]           bin,
    input  logic        [       3:0]           shift,
    output logic        [       2:0]           feed_tag,
    output logic        [ POS_W-1:0]           feed_position,
    output logic signed [ PATHS-1:0][IN_W-1:0] feed_re,
    output logic signed [ PATHS-1:0][IN_W-1:0] feed_im
);

  localparam int unsigned HALF_WORDS = 512;
  localparam int unsigned WORD_ADDR_W = 9;
  localparam int unsigned SNAP_WORDS = BLOCKS * HALF_WORDS;
  localparam int unsigned SNAP_ADDR_W = 12;
  localparam int unsigned LANE_W = 4;
  localparam int unsigned PRODUCT_W = 16;
  localparam int unsigned SUM_W = 17;
  localparam int unsigned SCALED_W = 18;
  localparam int unsigned LATENCY = 8;
  localparam int unsigned SHIFT_STAGES = 6;

  logic [PATHS-1:0][POS_W-1:0] bin_index;
  logic [PATHS-1:0][POS_W-1:0] s1_k;
  logic [PATHS-1:0][POS_W-1:0] s1_r;
  logic [2:0] s1_block;
  logic [1:0] snap_en;
  logic [1:0] snap_we;
  logic [1:0][SNAP_ADDR_W-1:0] snap_addr;
  logic [1:0][WORD_W-1:0] snap_rdata;
  logic [1:0] rep_en;
  logic [1:0] rep_we;
  logic [1:0][WORD_ADDR_W-1:0] rep_addr;
  logic [1:0][WORD_W-1:0] rep_rdata;
  logic [PATHS-1:0] s2_snap_half;
  logic [PATHS-1:0] s2_rep_half;
  logic [PATHS-1:0][LANE_W-1:0] s2_snap_lane;
  logic [PATHS-1:0][LANE_W-1:0] s2_rep_lane;
  logic [PATHS-1:0] s3_snap_half;
  logic [PATHS-1:0] s3_rep_half;
  logic [PATHS-1:0][LANE_W-1:0] s3_snap_lane;
  logic [PATHS-1:0][LANE_W-1:0] s3_rep_lane;
  logic [1:0][WORD_W-1:0] snap_word;
  logic [1:0][WORD_W-1:0] rep_word;
  logic signed [PATHS-1:0][7:0] y_re;
  logic signed [PATHS-1:0][7:0] y_im;
  logic signed [PATHS-1:0][7:0] r_re;
  logic signed [PATHS-1:0][7:0] r_im;
  logic signed [PATHS-1:0][PRODUCT_W-1:0] product_rr;
  logic signed [PATHS-1:0][PRODUCT_W-1:0] product_ii;
  logic signed [PATHS-1:0][PRODUCT_W-1:0] product_ir;
  logic signed [PATHS-1:0][PRODUCT_W-1:0] product_ri;
  logic signed [PATHS-1:0][SUM_W-1:0] z_re;
  logic signed [PATHS-1:0][SUM_W-1:0] z_im;
  logic signed [PATHS-1:0][SCALED_W-1:0] scaled_re;
  logic signed [PATHS-1:0][SCALED_W-1:0] scaled_im;
  logic [PATHS-1:0] sticky_re;
  logic [PATHS-1:0] sticky_im;
  logic [PATHS-1:0] round_re;
  logic [PATHS-1:0] round_im;
  logic [LATENCY-1:0][2:0] tag_line;
  logic [LATENCY-1:0][POS_W-1:0] position_line;
  logic [SHIFT_STAGES-1:0][3:0] shift_line;

  // Flag any bit set below a shift
  function automatic logic below_any(input logic [SUM_W-1:0] value, input logic [3:0] count);
    logic [SUM_W-1:0] mask;
    mask = ~({SUM_W{1'b1}} << count);
    return |(value & mask);
  endfunction

  // Index bins k and k - b for each path. Rotating the replica rather than the snapshot leaves
  // every |IFFT|^2 unchanged.
  always_comb begin
    for (int p = 0; p < PATHS; p++) begin
      bin_index[p] = (PATHS == 1) ? position : {1'(p), position[POS_W-2:0]};
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PATHS; p++) begin
      s1_k[p] <= bin_index[p];
      s1_r[p] <= bin_index[p] - POS_W'(bin);
    end
    s1_block <= block;
  end

  // Route reads and copy writes to the halves
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      snap_we[h] = copy_valid && !copy_replica && (copy_addr[WORD_ADDR_W] == 1'(h));
      rep_we[h] = copy_valid && copy_replica && (copy_addr[WORD_ADDR_W] == 1'(h));
      snap_en[h] = snap_we[h];
      rep_en[h] = rep_we[h];
      snap_addr[h] = {copy_block, copy_addr[WORD_ADDR_W-1:0]};
      rep_addr[h] = copy_addr[WORD_ADDR_W-1:0];
    end
    for (int p = 0; p < PATHS; p++) begin
      if (tag_line[0][0]) begin
        snap_en[s1_k[p][POS_W-1]] = 1'b1;
        snap_addr[s1_k[p][POS_W-1]] = {s1_block, s1_k[p][POS_W-2:LANE_W]};
        rep_en[s1_r[p][POS_W-1]] = 1'b1;
        rep_addr[s1_r[p][POS_W-1]] = s1_r[p][POS_W-2:LANE_W];
      end
    end
  end

  // Keep each half in its own one-port RAMs. Bins k and k + 8,192 always fall in different halves,
  // so each path reads its own word every cycle.
  for (genvar h = 0; h < 2; h++) begin : g_half
    bbp_acq_ram #(
        .DEPTH      (SNAP_WORDS),
        .WIDTH      (WORD_W),
        .MACRO_DEPTH(256),
        .MACRO_WIDTH(256)
    ) u_snapshot (
        .clk  (clk),
        .en   (snap_en[h]),
        .we   (snap_we[h]),
        .addr (snap_addr[h]),
        .wdata(copy_word),
        .rdata(snap_rdata[h])
    );

    bbp_acq_ram #(
        .DEPTH      (HALF_WORDS),
        .WIDTH      (WORD_W),
        .MACRO_DEPTH(256),
        .MACRO_WIDTH(256)
    ) u_replica (
        .clk  (clk),
        .en   (rep_en[h]),
        .we   (rep_we[h]),
        .addr (rep_addr[h]),
        .wdata(copy_word),
        .rdata(rep_rdata[h])
    );
  end

  // Register the words read. The tiles spread over the die, so the row select after the macros
  // and the lane select each get a cycle of their own.
  always_ff @(posedge clk) begin
    snap_word <= snap_rdata;
    rep_word  <= rep_rdata;
  end

  // Pick the bins out of the words
  always_ff @(posedge clk) begin
    for (int p = 0; p < PATHS; p++) begin
      s2_snap_half[p] <= s1_k[p][POS_W-1];
      s2_rep_half[p]  <= s1_r[p][POS_W-1];
      s2_snap_lane[p] <= s1_k[p][LANE_W-1:0];
      s2_rep_lane[p]  <= s1_r[p][LANE_W-1:0];
      s3_snap_half[p] <= s2_snap_half[p];
      s3_rep_half[p]  <= s2_rep_half[p];
      s3_snap_lane[p] <= s2_snap_lane[p];
      s3_rep_lane[p]  <= s2_rep_lane[p];
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PATHS; p++) begin
      y_re[p] <= snap_word[s3_snap_half[p]][s3_snap_lane[p]*16+:8];
      y_im[p] <= snap_word[s3_snap_half[p]][s3_snap_lane[p]*16+8+:8];
      r_re[p] <= rep_word[s3_rep_half[p]][s3_rep_lane[p]*16+:8];
      r_im[p] <= rep_word[s3_rep_half[p]][s3_rep_lane[p]*16+8+:8];
    end
  end

  // Multiply by the conjugate replica
  always_ff @(posedge clk) begin
    for (int p = 0; p < PATHS; p++) begin
      product_rr[p] <= $signed(y_re[p]) * $signed(r_re[p]);
      product_ii[p] <= $signed(y_im[p]) * $signed(r_im[p]);
      product_ir[p] <= $signed(y_im[p]) * $signed(r_re[p]);
      product_ri[p] <= $signed(y_re[p]) * $signed(r_im[p]);
    end
  end

  // Add the cross products
  always_ff @(posedge clk) begin
    for (int p = 0; p < PATHS; p++) begin
      z_re[p] <= SUM_W'($signed(product_rr[p])) + SUM_W'($signed(product_ii[p]));
      z_im[p] <= SUM_W'($signed(product_ir[p])) - SUM_W'($signed(product_ri[p]));
    end
  end

  // Align the block exponent, keeping the half bit and a sticky bit of the bits below it
  always_ff @(posedge clk) begin
    for (int p = 0; p < PATHS; p++) begin
      if (shift_line[SHIFT_STAGES-1] == 4'd0) begin
        scaled_re[p] <= SCALED_W'($signed(z_re[p])) <<< 1;
        scaled_im[p] <= SCALED_W'($signed(z_im[p])) <<< 1;
        sticky_re[p] <= 1'b0;
        sticky_im[p] <= 1'b0;
      end else begin
        scaled_re[p] <= SCALED_W'($signed(z_re[p])) >>> (shift_line[SHIFT_STAGES-1] - 4'd1);
        scaled_im[p] <= SCALED_W'($signed(z_im[p])) >>> (shift_line[SHIFT_STAGES-1] - 4'd1);
        sticky_re[p] <= below_any(z_re[p], shift_line[SHIFT_STAGES-1] - 4'd1);
        sticky_im[p] <= below_any(z_im[p], shift_line[SHIFT_STAGES-1] - 4'd1);
      end
    end
  end

  // Round half to even
  always_comb begin
    for (int p = 0; p < PATHS; p++) begin
      round_re[p] = scaled_re[p][0] && (sticky_re[p] || scaled_re[p][1]);
      round_im[p] = scaled_im[p][0] && (sticky_im[p] || scaled_im[p][1]);
    end
  end

  // Swap real and imaginary parts so the forward core computes the inverse. The product
  // magnitude is at most 2 * 127^2, so four times it still fits the 18-bit core.
  always_ff @(posedge clk) begin
    for (int p = 0; p < PATHS; p++) begin
      feed_re[p] <= IN_W'(($signed(scaled_im[p]) >>> 1) + SCALED_W'(round_im[p])) <<< 2;
      feed_im[p] <= IN_W'(($signed(scaled_re[p]) >>> 1) + SCALED_W'(round_re[p])) <<< 2;
    end
  end

  // Carry the tag, position and block shift
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_line <= '0;
    end else begin
      tag_line <= {tag_line[LATENCY-2:0], {feed_last, feed_first, feed_active}};
    end
    position_line <= {position_line[LATENCY-2:0], position};
    shift_line <= {shift_line[SHIFT_STAGES-2:0], shift};
  end

  assign feed_tag = tag_line[LATENCY-1];
  assign feed_position = position_line[LATENCY-1];

endmodule
