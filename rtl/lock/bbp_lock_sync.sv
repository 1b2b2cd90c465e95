// Bit and symbol synchronization

module bbp_lock_sync
  import bbp_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            start,
    input  sync_state_t                     state_in,
    input  sync_cfg_t                       cfg,
    input  logic                            bit_en,
    input  logic                            sym_en,
    input  logic        [      EPOCH_W-1:0] epoch,
    input  logic        [        OVL_W-1:0] ovl_index,
    input  logic                            sign_p,
    input  logic                            sign_dp,
    input  logic                            bit_sync_in,
    input  logic        [SYNC_OFFSET_W-1:0] bit_offset_in,
    input  logic                            sym_lock_in,
    input  logic        [SYNC_OFFSET_W-1:0] sym_offset_in,
    input  logic        [      EPOCH_W-1:0] sym_epoch_in,
    input  logic        [        OVL_W-1:0] sym_index_in,
    output sync_state_t                     state_out,
    output logic                            bit_sync,
    output logic        [SYNC_OFFSET_W-1:0] bit_offset,
    output logic                            sym_lock,
    output logic        [SYNC_OFFSET_W-1:0] sym_offset,
    output logic        [      EPOCH_W-1:0] sym_epoch,
    output logic        [        OVL_W-1:0] sym_index,
    output logic                            done
);

  localparam int unsigned STEPS = 9;
  localparam int unsigned LEN_W = SYNC_OFFSET_W + 1;
  localparam int unsigned IDX_W = SYNC_OFFSET_W;
  localparam int unsigned SCORE_MAX = (1 << SYM_SCORE_W) - 1;
  localparam int unsigned BIN_MAX = (1 << BIT_BIN_W) - 1;
  localparam logic [SYM_SUM_W-1:0] SUM_TOP = SYM_SUM_W'((1 << (SYM_SUM_W - 1)) - 1);
  localparam logic [SYM_SUM_W-1:0] SUM_BOTTOM = SYM_SUM_W'(-((1 << (SYM_SUM_W - 1)) - 1));

  typedef struct packed {
    logic [SYM_SCORE_W-1:0] best;
    logic [IDX_W-1:0]       index;
    logic [SYM_SCORE_W-1:0] second;
  } rank_t;

  logic        [        STEPS-1:0] step;

  // Latched inputs
  sync_state_t                     current;
  sync_cfg_t                       cfg_q;
  logic                            bit_en_q;
  logic                            sym_en_q;
  logic        [      EPOCH_W-1:0] epoch_q;
  logic        [        OVL_W-1:0] ovl_q;
  logic                            sign_p_q;
  logic                            sign_dp_q;
  logic                            bit_sign;
  logic                            sym_sign;

  // Bit path
  logic        [              6:0] nibble_sum;
  logic                            consecutive;
  logic        [        IDX_W-1:0] bin_index;
  logic                            bit_end;
  rank_t       [              7:0] bit_rank4;
  rank_t       [              1:0] bit_rank2;
  rank_t                           bit_rank;
  logic                            bit_pass;

  // Symbol path
  logic        [        LEN_W-1:0] length;
  logic        [        IDX_W-1:0] replica_index;
  logic        [2*SYM_MAX_LEN-1:0] doubled;
  logic        [  SYM_MAX_LEN-1:0] rotated;
  logic                            raw_sign;
  logic        [        IDX_W-1:0] end_offset;
  logic                            sym_end;
  rank_t       [              7:0] sym_rank4;
  rank_t       [              1:0] sym_rank2;
  rank_t                           sym_rank;
  logic                            sym_pass;
  logic        [          OVL_W:0] index_sum;
  logic        [  SYM_MAX_LEN-1:0] pattern_used;
  logic        [    SYM_SUM_W-1:0] magnitude;
  logic        [    SYM_SCORE_W:0] score;
  rank_t       [  SYM_MAX_LEN-1:0] bit_entry;
  rank_t       [  SYM_MAX_LEN-1:0] sym_entry;

  // Take the larger entry of a pair and keep the runner-up
  function automatic rank_t merge(input rank_t low, input rank_t high);
    rank_t result;
    if (low.best >= high.best) begin
      result.best   = low.best;
      result.index  = low.index;
      result.second = (low.second >= high.best) ? low.second : high.best;
    end else begin
      result.best   = high.best;
      result.index  = high.index;
      result.second = (high.second >= low.best) ? high.second : low.best;
    end
    return result;
  endfunction

  // Reduce a group of ranks by two levels
  function automatic rank_t merge4(input rank_t a, input rank_t b, input rank_t c, input rank_t d);
    return merge(merge(a, b), merge(c, d));
  endfunction

  // Reduce an epoch count modulo 20 from its nibble sum, because 16 is 1 modulo 5
  function automatic logic [IDX_W-1:0] mod20(input logic [6:0] sum, input logic [1:0] low);
    logic [4:0] folded;
    logic [4:0] five;
    logic [5:0] total;
    folded = 5'(sum[6:4]) + 5'(sum[3:0]);
    if (folded >= 5'd20) begin
      five = folded - 5'd20;
    end else if (folded >= 5'd15) begin
      five = folded - 5'd15;
    end else if (folded >= 5'd10) begin
      five = folded - 5'd10;
    end else if (folded >= 5'd5) begin
      five = folded - 5'd5;
    end else begin
      five = folded;
    end
    unique case (five)
      5'd0: total = 6'd0;
      5'd1: total = 6'd16;
      5'd2: total = 6'd12;
      5'd3: total = 6'd8;
      default: total = 6'd4;
    endcase
    total = total + 6'(low) * 6'd5;
    return (total >= 6'd20) ? IDX_W'(total - 6'd20) : IDX_W'(total);
  endfunction

  // Step through a fixed sequence after start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= '0;
      done <= 1'b0;
    end else begin
      step <= {step[STEPS-2:0], start};
      done <= step[STEPS-1];
    end
  end

  // Latch the update
  always_ff @(posedge clk) begin
    if (start) begin
      cfg_q    <= cfg;
      bit_en_q <= bit_en;
      sym_en_q <= sym_en;
      epoch_q  <= epoch;
      ovl_q    <= ovl_index;
      sign_p_q <= sign_p;
      sign_dp_q <= sign_dp;
    end
  end

  assign length = LEN_W'(cfg_q.sym_length) + 1'b1;

  // Sum nibbles, check the epoch step and double the pattern
  always_ff @(posedge clk) begin
    if (step[0]) begin
      nibble_sum <= 7'(epoch_q[3:0]) + 7'(epoch_q[7:4]) + 7'(epoch_q[11:8]) +
          7'(epoch_q[15:12]) + 7'(epoch_q[19:16]) + 7'(epoch_q[23:20]) + 7'(epoch_q[27:24]) +
          7'(epoch_q[31:28]);
      consecutive <= current.prev_valid && (epoch_q == current.prev_epoch + 1'b1);
      bit_sign <= cfg_q.bit_source ? sign_dp_q : sign_p_q;
      sym_sign <= cfg_q.sym_source ? sign_dp_q : sign_p_q;
      replica_index <= (ovl_q == '0) ? cfg_q.sym_length : IDX_W'(ovl_q - 1'b1);
      doubled <= (2 * SYM_MAX_LEN)'(pattern_used) | ((2 * SYM_MAX_LEN)'(pattern_used) << length);
    end
  end

  assign pattern_used = cfg_q.pattern & ~({SYM_MAX_LEN{1'b1}} << length);

  // Find the bin and rotate the pattern to the replica index
  always_ff @(posedge clk) begin
    if (step[1]) begin
      bin_index  <= mod20(nibble_sum, epoch_q[1:0]);
      rotated    <= SYM_MAX_LEN'(doubled >> replica_index);
      raw_sign   <= sym_sign ^ cfg_q.pattern[replica_index];
      end_offset <= cfg_q.sym_length - replica_index;
    end
  end

  assign magnitude = current.sums[end_offset][SYM_SUM_W-1] ? -current.sums[end_offset] :
      current.sums[end_offset];
  assign score = (SYM_SCORE_W + 1)'(current.scores[end_offset]) + (SYM_SCORE_W + 1)'(magnitude);

  // Update the histogram, the period sums and the scores
  always_ff @(posedge clk) begin
    if (start) begin
      current <= state_in;
    end

    // Count the sign change and correlate every offset
    if (step[2]) begin
      bit_end <= bit_en_q && consecutive &&
          (32'(current.bit_count) + 1 >=
           ((cfg_q.bit_window == '0) ? 32'd1 : 32'(cfg_q.bit_window)));
      if (bit_en_q && consecutive) begin
        current.bit_count <= current.bit_count + 1'b1;
        if ((bit_sign != current.prev_sign) &&
            (current.histogram[bin_index] != BIT_BIN_W'(BIN_MAX))) begin
          current.histogram[bin_index] <= current.histogram[bin_index] + 1'b1;
        end
      end
      current.prev_valid <= 1'b1;
      current.prev_sign <= bit_sign;
      current.prev_epoch <= epoch_q;

      sym_end <= sym_en_q &&
          (32'(current.sym_count) + 1 >=
           ((cfg_q.sym_window == '0) ? 32'd1 : 32'(cfg_q.sym_window)));
      if (sym_en_q) begin
        current.sym_count <= current.sym_count + 1'b1;
      end
      for (int k = 0; k < SYM_MAX_LEN; k++) begin
        if (!sym_en_q || (LEN_W'(k) >= length)) begin
          current.sums[k] <= '0;
        end else if (raw_sign == rotated[k]) begin
          if (current.sums[k] != SUM_TOP) begin
            current.sums[k] <= current.sums[k] + 1'b1;
          end
        end else if (current.sums[k] != SUM_BOTTOM) begin
          current.sums[k] <= current.sums[k] - 1'b1;
        end
      end
    end

    // Close the overlay period that ends with this integration
    if (step[3] && sym_en_q) begin
      current.scores[end_offset] <= score[SYM_SCORE_W] ? SYM_SCORE_W'(SCORE_MAX) :
          score[SYM_SCORE_W-1:0];
      current.sums[end_offset] <= '0;
    end
  end

  // Present histogram and scores as rank entries
  always_comb begin
    for (int k = 0; k < SYM_MAX_LEN; k++) begin
      bit_entry[k].index  = IDX_W'(k);
      bit_entry[k].second = '0;
      bit_entry[k].best   = (k < BIT_BINS) ? SYM_SCORE_W'(current.histogram[k%BIT_BINS]) : '0;
      sym_entry[k].index  = IDX_W'(k);
      sym_entry[k].second = '0;
      sym_entry[k].best   = current.scores[k];
    end
  end

  // Rank the histogram and scores, two levels per step
  always_ff @(posedge clk) begin
    if (step[4]) begin
      for (int g = 0; g < 8; g++) begin
        bit_rank4[g] <= merge4(
            bit_entry[4*g], bit_entry[4*g+1], bit_entry[4*g+2], bit_entry[4*g+3]
        );
        sym_rank4[g] <= merge4(
            sym_entry[4*g], sym_entry[4*g+1], sym_entry[4*g+2], sym_entry[4*g+3]
        );
      end
    end
    if (step[5]) begin
      for (int g = 0; g < 2; g++) begin
        bit_rank2[g] <= merge4(
            bit_rank4[4*g], bit_rank4[4*g+1], bit_rank4[4*g+2], bit_rank4[4*g+3]
        );
        sym_rank2[g] <= merge4(
            sym_rank4[4*g], sym_rank4[4*g+1], sym_rank4[4*g+2], sym_rank4[4*g+3]
        );
      end
    end
    if (step[6]) begin
      bit_rank <= merge(bit_rank2[0], bit_rank2[1]);
      sym_rank <= merge(sym_rank2[0], sym_rank2[1]);
    end
  end

  // Test the winners against the thresholds
  always_ff @(posedge clk) begin
    if (step[7]) begin
      bit_pass <= (bit_rank.best >= SYM_SCORE_W'(cfg_q.bit_min)) &&
          ((bit_rank.best - bit_rank.second) >= SYM_SCORE_W'(cfg_q.bit_margin));
      sym_pass <= (sym_rank.best >= cfg_q.sym_min) &&
          ((sym_rank.best - sym_rank.second) >= cfg_q.sym_margin);
      index_sum <= (OVL_W + 1)'(ovl_q) + (OVL_W + 1)'(sym_rank.index);
    end
  end

  // Decide the results and restart finished windows
  always_ff @(posedge clk) begin
    if (step[8]) begin
      state_out  <= current;

      bit_sync   <= bit_sync_in;
      bit_offset <= bit_offset_in;
      if (!bit_en_q) begin
        state_out.histogram <= '0;
        state_out.bit_count <= '0;
        bit_sync <= 1'b0;
        bit_offset <= '0;
      end else if (bit_end) begin
        state_out.histogram <= '0;
        state_out.bit_count <= '0;
        bit_sync <= bit_pass;
        bit_offset <= bit_rank.index;
      end

      sym_lock   <= sym_lock_in;
      sym_offset <= sym_offset_in;
      sym_epoch  <= sym_epoch_in;
      sym_index  <= sym_index_in;
      if (!sym_en_q) begin
        state_out.sums <= '0;
        state_out.scores <= '0;
        state_out.sym_count <= '0;
        sym_lock <= 1'b0;
        sym_offset <= '0;
      end else if (sym_end) begin
        state_out.sums <= '0;
        state_out.scores <= '0;
        state_out.sym_count <= '0;
        sym_lock <= sym_pass;
        sym_offset <= sym_rank.index;
        sym_epoch <= epoch_q;
        sym_index <= (index_sum >= (OVL_W + 1)'(length)) ?
            OVL_W'(index_sum - (OVL_W + 1)'(length)) : OVL_W'(index_sum);
      end
    end
  end

endmodule
