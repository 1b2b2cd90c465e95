// Channel correlator

module bbp_corr
  import bbp_pkg::*;
#(
    localparam int unsigned NUM_REPLICAS = 7
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          in_valid,
    input  sample_t                                       in_iq,
    input  logic                                          in_disc,
    input  logic                                          in_late,
    input  logic                                          in_apply,
    input  logic                                          in_boundary,
    input  logic        [ BLOCK_POS_W-1:0]                in_pos,
    input  logic        [NUM_REPLICAS-1:0][REPLICA_W-1:0] in_replica,
    input  logic signed [       FCW_W-1:0]                apply_fcw,
    input  logic                                          load,
    input  corr_state_t                                   load_state,
    output corr_state_t                                   state,
    input  logic                                          coast_jump,
    input  logic                                          coast_end,
    input  logic                                          coast_boundary,
    output logic                                          coast_done,
    input  logic                                          latch_hit,
    input  logic        [ BLOCK_POS_W-1:0]                latch_pos,
    output logic                                          snap_valid,
    output logic        [  CARR_INT_W-1:0]                snap_cycles,
    output logic        [ CARR_FRAC_W-1:0]                snap_frac,
    output logic signed [       FCW_W-1:0]                snap_fcw,
    output logic                                          snap_disc,
    output logic                                          dump_valid,
    output corr_sum_t   [    NUM_CORR-1:0]                dump_sums,
    output dump_flags_t                                   dump_flags,
    output logic        [ BLOCK_POS_W-1:0]                dump_pos,
    output logic                                          busy
);

  localparam int unsigned TRIG_W = 6;
  localparam int unsigned WIPE_W = 9;
  localparam int unsigned PRODUCT_W = WIPE_W + REPLICA_W;
  localparam int unsigned JUMP_W = FCW_W + BLOCK_POS_W;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 32'h8020_0003;

  typedef struct packed {
    logic signed [TRIG_W-1:0] cos;
    logic signed [TRIG_W-1:0] sin;
  } trig_t;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] i;
    logic signed [PRODUCT_W-1:0] q;
  } product_t;

  // Stage 1
  logic                                          c1_valid;
  trig_t                                         c1_trig;
  sample_t                                       c1_iq;
  logic                                          c1_carry;
  logic                                          c1_fcw_neg;
  logic                                          c1_latch;
  logic                                          c1_disc;
  logic                                          c1_late;
  logic                                          c1_boundary;
  logic        [ BLOCK_POS_W-1:0]                c1_pos;
  logic        [NUM_REPLICAS-1:0][REPLICA_W-1:0] c1_replica;

  // Stage 2
  logic                                          c2_valid;
  logic signed [      WIPE_W-1:0]                c2_wipe_i;
  logic signed [      WIPE_W-1:0]                c2_wipe_q;
  logic                                          c2_latch;
  logic                                          c2_disc;
  logic                                          c2_late;
  logic                                          c2_boundary;
  logic        [ BLOCK_POS_W-1:0]                c2_pos;
  logic        [NUM_REPLICAS-1:0][REPLICA_W-1:0] c2_replica;

  // Stage 3
  logic                                          c3_valid;
  product_t    [    NUM_CORR-1:0]                c3_product;
  logic                                          c3_latch;
  logic                                          c3_disc;
  logic                                          c3_late;
  logic                                          c3_boundary;
  logic        [ BLOCK_POS_W-1:0]                c3_pos;

  // Carrier
  logic signed [       FCW_W-1:0]                fcw_used;
  logic        [   CARR_FRAC_W:0]                frac_sum;
  logic        [             1:0]                jump_phase;
  logic signed [      JUMP_W-1:0]                jump_term;
  logic                                          jump_carry;

  // Quantize the carrier at the middle of each of 64 phase steps
  function automatic trig_t trig_table(input logic [5:0] index);
    unique case (index)
      6'd0: return '{6'sd31, 6'sd2};
      6'd1: return '{6'sd31, 6'sd5};
      6'd2: return '{6'sd30, 6'sd8};
      6'd3: return '{6'sd29, 6'sd10};
      6'd4: return '{6'sd28, 6'sd13};
      6'd5: return '{6'sd27, 6'sd16};
      6'd6: return '{6'sd25, 6'sd18};
      6'd7: return '{6'sd23, 6'sd21};
      6'd8: return '{6'sd21, 6'sd23};
      6'd9: return '{6'sd18, 6'sd25};
      6'd10: return '{6'sd16, 6'sd27};
      6'd11: return '{6'sd13, 6'sd28};
      6'd12: return '{6'sd10, 6'sd29};
      6'd13: return '{6'sd8, 6'sd30};
      6'd14: return '{6'sd5, 6'sd31};
      6'd15: return '{6'sd2, 6'sd31};
      6'd16: return '{-6'sd2, 6'sd31};
      6'd17: return '{-6'sd5, 6'sd31};
      6'd18: return '{-6'sd8, 6'sd30};
      6'd19: return '{-6'sd10, 6'sd29};
      6'd20: return '{-6'sd13, 6'sd28};
      6'd21: return '{-6'sd16, 6'sd27};
      6'd22: return '{-6'sd18, 6'sd25};
      6'd23: return '{-6'sd21, 6'sd23};
      6'd24: return '{-6'sd23, 6'sd21};
      6'd25: return '{-6'sd25, 6'sd18};
      6'd26: return '{-6'sd27, 6'sd16};
      6'd27: return '{-6'sd28, 6'sd13};
      6'd28: return '{-6'sd29, 6'sd10};
      6'd29: return '{-6'sd30, 6'sd8};
      6'd30: return '{-6'sd31, 6'sd5};
      6'd31: return '{-6'sd31, 6'sd2};
      6'd32: return '{-6'sd31, -6'sd2};
      6'd33: return '{-6'sd31, -6'sd5};
      6'd34: return '{-6'sd30, -6'sd8};
      6'd35: return '{-6'sd29, -6'sd10};
      6'd36: return '{-6'sd28, -6'sd13};
      6'd37: return '{-6'sd27, -6'sd16};
      6'd38: return '{-6'sd25, -6'sd18};
      6'd39: return '{-6'sd23, -6'sd21};
      6'd40: return '{-6'sd21, -6'sd23};
      6'd41: return '{-6'sd18, -6'sd25};
      6'd42: return '{-6'sd16, -6'sd27};
      6'd43: return '{-6'sd13, -6'sd28};
      6'd44: return '{-6'sd10, -6'sd29};
      6'd45: return '{-6'sd8, -6'sd30};
      6'd46: return '{-6'sd5, -6'sd31};
      6'd47: return '{-6'sd2, -6'sd31};
      6'd48: return '{6'sd2, -6'sd31};
      6'd49: return '{6'sd5, -6'sd31};
      6'd50: return '{6'sd8, -6'sd30};
      6'd51: return '{6'sd10, -6'sd29};
      6'd52: return '{6'sd13, -6'sd28};
      6'd53: return '{6'sd16, -6'sd27};
      6'd54: return '{6'sd18, -6'sd25};
      6'd55: return '{6'sd21, -6'sd23};
      6'd56: return '{6'sd23, -6'sd21};
      6'd57: return '{6'sd25, -6'sd18};
      6'd58: return '{6'sd27, -6'sd16};
      6'd59: return '{6'sd28, -6'sd13};
      6'd60: return '{6'sd29, -6'sd10};
      6'd61: return '{6'sd30, -6'sd8};
      6'd62: return '{6'sd31, -6'sd5};
      6'd63: return '{6'sd31, -6'sd2};
      default: return '{6'sd0, 6'sd0};
    endcase
  endfunction

  // Look up the carrier phase
  assign fcw_used = in_apply ? apply_fcw : state.carr_fcw;
  assign frac_sum = {1'b0, state.carr_frac} + {1'b0, fcw_used};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
    end else begin
      c1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    c1_trig <= trig_table(state.carr_frac[CARR_FRAC_W-1-:6]);
    c1_iq <= in_iq;
    c1_carry <= frac_sum[CARR_FRAC_W];
    c1_fcw_neg <= fcw_used[FCW_W-1];
    c1_latch <= latch_hit && in_pos == latch_pos;
    c1_disc <= in_disc;
    c1_late <= in_late;
    c1_boundary <= in_boundary;
    c1_pos <= in_pos;
    c1_replica <= in_replica;
    if (in_valid && latch_hit && in_pos == latch_pos) begin
      snap_frac <= state.carr_frac;
      snap_fcw  <= fcw_used;
    end
  end

  // Wipe off the carrier
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c2_valid <= 1'b0;
    end else begin
      c2_valid <= c1_valid;
    end
  end

  always_ff @(posedge clk) begin
    c2_wipe_i <= WIPE_W'(c1_iq.i * c1_trig.cos) + WIPE_W'(c1_iq.q * c1_trig.sin);
    c2_wipe_q <= WIPE_W'(c1_iq.q * c1_trig.cos) - WIPE_W'(c1_iq.i * c1_trig.sin);
    c2_latch <= c1_valid & c1_latch;
    c2_disc <= c1_disc;
    c2_late <= c1_late;
    c2_boundary <= c1_boundary;
    c2_pos <= c1_pos;
    c2_replica <= c1_replica;
    if (c1_valid && c1_latch) begin
      snap_cycles <= state.carr_cycles;
    end
  end

  // Multiply by the replicas
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c3_valid <= 1'b0;
    end else begin
      c3_valid <= c2_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_REPLICAS; k++) begin
      c3_product[k].i <= PRODUCT_W'(c2_wipe_i * $signed(c2_replica[k]));
      c3_product[k].q <= PRODUCT_W'(c2_wipe_q * $signed(c2_replica[k]));
    end
    c3_product[CORR_N].i <= state.lfsr[0] ? -PRODUCT_W'(c2_wipe_i) : PRODUCT_W'(c2_wipe_i);
    c3_product[CORR_N].q <= state.lfsr[0] ? -PRODUCT_W'(c2_wipe_q) : PRODUCT_W'(c2_wipe_q);
    c3_latch <= c2_latch;
    c3_disc <= c2_disc;
    c3_late <= c2_late;
    c3_boundary <= c2_boundary;
    c3_pos <= c2_pos;
  end

  // Update the channel state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jump_phase <= '0;
      coast_done <= 1'b0;
      dump_valid <= 1'b0;
      snap_valid <= 1'b0;
    end else begin
      coast_done <= 1'b0;
      dump_valid <= 1'b0;
      snap_valid <= 1'b0;

      if (load) begin
        state <= load_state;
      end else begin
        // Advance the carrier
        if (in_valid) begin
          state.carr_frac <= frac_sum[CARR_FRAC_W-1:0];
          state.carr_fcw  <= fcw_used;
        end
        if (c1_valid) begin
          state.carr_cycles <= state.carr_cycles + {CARR_INT_W{c1_fcw_neg}} + c1_carry;
        end

        // Step the noise sequence
        if (c2_valid) begin
          state.lfsr <= (state.lfsr >> 1) ^ (state.lfsr[0] ? LFSR_TAPS : '0);
        end

        // Accumulate, dump at the prompt boundary
        if (c3_valid) begin
          dump_flags_t flags;
          flags = state.flags;
          if (c3_boundary) begin
            dump_valid <= 1'b1;
            dump_sums  <= state.sums;
            dump_flags <= state.flags;
            dump_pos   <= c3_pos;
            flags = '0;
            for (int k = 0; k < NUM_CORR; k++) begin
              state.sums[k].i <= ACC_W'(c3_product[k].i);
              state.sums[k].q <= ACC_W'(c3_product[k].q);
            end
          end else begin
            for (int k = 0; k < NUM_CORR; k++) begin
              state.sums[k].i <= state.sums[k].i + ACC_W'(c3_product[k].i);
              state.sums[k].q <= state.sums[k].q + ACC_W'(c3_product[k].q);
            end
          end
          flags.discontinuity |= c3_disc;
          flags.late_code |= c3_late;
          state.flags <= flags;
          if (c3_latch) begin
            snap_valid <= 1'b1;
            snap_disc  <= flags.discontinuity;
          end
        end

        // Jump the carrier over a coasted block
        // The two shifts form fcw * 4092 and must change with BLOCK_SAMPLES.
        unique case (jump_phase)
          2'd0: begin
            if (coast_jump) begin
              jump_term  <= (JUMP_W'(state.carr_fcw) <<< 12) - (JUMP_W'(state.carr_fcw) <<< 2);
              jump_phase <= 2'd1;
            end
          end
          2'd1: begin
            logic [CARR_FRAC_W:0] sum;
            sum = {1'b0, state.carr_frac} + {1'b0, jump_term[CARR_FRAC_W-1:0]};
            state.carr_frac <= sum[CARR_FRAC_W-1:0];
            jump_carry <= sum[CARR_FRAC_W];
            jump_phase <= 2'd2;
          end
          default: begin
            state.carr_cycles <= state.carr_cycles + CARR_INT_W'($signed(
                jump_term[JUMP_W-1:CARR_FRAC_W]
            )) + jump_carry;
            jump_phase <= 2'd0;
            coast_done <= 1'b1;
          end
        endcase

        // Close the integration after a coast
        if (coast_end) begin
          if (coast_boundary) begin
            state.sums  <= '0;
            state.flags <= '{start: 1'b0, overrun: 1'b1, discontinuity: 1'b0, late_code: 1'b0};
          end else begin
            state.flags.overrun <= 1'b1;
          end
        end
      end
    end
  end

  assign busy = c1_valid | c2_valid | c3_valid | (jump_phase != '0);

endmodule
