// Replica generator

module bbp_rep
  import bbp_pkg::*;
#(
    parameter  int unsigned SLICE_INDEX  = 0,
    localparam int unsigned NUM_REPLICAS = 7
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  chan_cfg_t                                              cfg,
    input  rep_profile_t                                           profile,
    // Only the rate, block, sequence and overlay fields apply at a boundary
    /* verilator lint_off UNUSEDSIGNAL */
    input  shadow_t                                                shadow,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 [       GEN_W-1:0]                gen,
    input  logic                                                   load,
    input  logic                                                   load_start,
    input  code_state_t                                            load_state,
    input  logic                 [       OVL_W-1:0]                load_data_ovl,
    input  logic                                                   load_set,
    input  logic                 [       OVL_W-1:0]                load_set_ovl,
    input  logic                                                   fetch_en,
    input  logic                                                   replay_mode,
    input  logic                                                   replay_apply,
    input  logic                 [       SEQ_W-1:0]                replay_seq,
    input  logic                 [ CODE_FRAC_W-1:0]                replay_rate_int,
    input  logic                 [  CODE_DIV_W-1:0]                replay_rate_rem,
    input  logic                                                   replay_ovl_set,
    input  logic                 [       OVL_W-1:0]                replay_ovl_index,
    output code_state_t                                            state,
    output logic                 [       OVL_W-1:0]                data_ovl_index,
    output logic                                                   window_ready,
    input  logic                                                   step,
    input  logic                                                   step_sample,
    input  logic                                                   step_bundle,
    input  sample_t                                                step_iq,
    input  logic                                                   step_disc,
    input  logic                 [ BLOCK_POS_W-1:0]                step_pos,
    input  logic                                                   jump,
    output logic                                                   jump_done,
    output logic                                                   jump_boundary,
    output logic                                                   busy,
    output logic                                                   out_valid,
    output sample_t                                                out_iq,
    output logic                                                   out_disc,
    output logic                                                   out_late,
    output logic                                                   out_apply,
    output logic                                                   out_boundary,
    output logic                 [ BLOCK_POS_W-1:0]                out_pos,
    output logic                 [NUM_REPLICAS-1:0][REPLICA_W-1:0] out_replica,
           bbp_code_if.requester                                   code
);

  localparam int unsigned LINE_DEPTH = 1 << TAP_W;
  localparam int unsigned NUM_TAPS = 5;
  localparam int unsigned TAP_VE = 0;
  localparam int unsigned TAP_E = 1;
  localparam int unsigned TAP_P = 2;
  localparam int unsigned TAP_L = 3;
  localparam int unsigned TAP_VL = 4;
  localparam int unsigned TM_SLOT_W = 7;

  typedef struct packed {
    logic valid;
    logic pilot;
    logic data;
    logic b11;
    logic b61;
    logic tm;
    logic boundary;
    logic apply;
  } bundle_t;

  // Derived channel constants
  logic        [     CHIP_W-1:0]            last_chip;
  logic        [ CODE_DIV_W-1:0]            divisor;
  logic        [INT_PERIODS_W:0]            periods_eff;
  logic        [      OVL_W-1:0]            ovl_last;
  logic                                     ovl_off;
  logic        [  OVL_LEN_W-1:0]            data_len;
  logic        [      OVL_W-1:0]            data_last;
  logic                                     data_off;
  logic        [  TM_SLOT_W-1:0]            tm_period_eff;

  // NCO state and step arithmetic
  logic        [  TM_SLOT_W-1:0]            slot;
  logic        [   CODE_DIV_W:0]            rem_sum;
  logic                                     rem_carry;
  logic                                     rem_carry_q;
  logic                                     carry_keep;
  logic                                     carry_replay;
  logic                                     carry_shadow;
  logic                                     carry_next;
  logic        [ CODE_DIV_W-1:0]            rem_next;
  logic        [  CODE_FRAC_W:0]            frac_plain;
  logic        [  CODE_FRAC_W:0]            frac_plus;
  logic        [  CODE_FRAC_W:0]            frac_sum;
  logic                                     chip_step;
  logic                                     chip_at_last;
  logic                                     epoch_step;
  logic                                     index_set;
  code_state_t                              state_next;
  logic        [      OVL_W-1:0]            data_next;
  logic                                     word_shift;

  // Data index division
  logic                                     mod_active;
  logic                                     mod_start;
  logic        [            3:0]            mod_count;
  logic        [      OVL_W-1:0]            mod_dividend;
  logic        [      OVL_W-1:0]            mod_rem;
  logic        [        OVL_W:0]            mod_trial;
  logic        [      OVL_W-1:0]            mod_next;
  logic        [      OVL_W-1:0]            data_set_index;
  logic                                     data_load;

  // Slot division
  logic                                     div_active;
  logic        [            3:0]            div_count;
  logic        [     CHIP_W-1:0]            div_dividend;
  logic        [  TM_SLOT_W-1:0]            div_rem;
  logic        [    TM_SLOT_W:0]            div_trial;
  logic        [  TM_SLOT_W-1:0]            div_next;

  // Jump
  logic        [            2:0]            jump_phase;
  logic                                     jump_carry;
  logic                                     jump_wrap;
  logic        [       CHIP_W:0]            jump_chip;

  // Window
  logic        [CODE_WORD_W-1:0]            pilot_word;
  logic        [CODE_WORD_W-1:0]            data_word;
  logic                                     pilot_ovl;
  logic                                     data_ovl;
  logic                                     cur_ok;
  logic                                     all_ok;

  // Pipeline
  bundle_t                                  bundle;
  // Only bit 16 of 12 x F is the BOC(6,1) sign
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [           19:0]            twelve_frac;
  /* verilator lint_on UNUSEDSIGNAL */
  bundle_t                                  line           [LINE_DEPTH];
  logic        [ LINE_DEPTH-1:0]            line_valid;
  logic        [      TAP_W-1:0]            write_ptr;

  logic                                     s1_valid;
  logic                                     s1_write;
  bundle_t                                  s1_bundle;
  sample_t                                  s1_iq;
  logic                                     s1_disc;
  logic                                     s1_late;
  logic        [BLOCK_POS_W-1:0]            s1_pos;

  logic                                     s2_valid;
  bundle_t     [   NUM_TAPS-1:0]            s2_tap;
  sample_t                                  s2_iq;
  logic                                     s2_disc;
  logic                                     s2_late;
  logic        [BLOCK_POS_W-1:0]            s2_pos;

  logic        [   NUM_TAPS-1:0][TAP_W-1:0] tap_delay;
  bundle_t     [   NUM_TAPS-1:0]            tap_read;

  // Count one code epoch
  function automatic code_state_t count_epoch(
      input code_state_t current, input logic [INT_PERIODS_W:0] periods_limit,
      input logic [OVL_W-1:0] ovl_end, input logic ovl_none);
    code_state_t updated;
    updated = current;
    updated.epoch = current.epoch + 1'b1;
    updated.ovl_index = (ovl_none || current.ovl_index == ovl_end) ? '0 : current.ovl_index + 1'b1;
    if ({1'b0, current.periods} + 1'b1 >= periods_limit) begin
      updated.boundary = 1'b1;
      updated.periods  = '0;
    end else begin
      updated.periods = current.periods + 1'b1;
    end
    return updated;
  endfunction

  // A group value uses the subcarrier bits of the bundle only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [REPLICA_W-1:0] group_value(
      input group_mode_t group, input bundle_t bits, input logic [CBOC_WEIGHT_W-1:0] v,
      input logic [CBOC_WEIGHT_W-1:0] w);
    logic signed [REPLICA_W-1:0] s11;
    logic signed [REPLICA_W-1:0] s61;
    logic signed [REPLICA_W-1:0] v_signed;
    logic signed [REPLICA_W-1:0] w_signed;
    logic                        neg61;
    neg61 = bits.b61 ^ group.boc61_neg;
    s11 = bits.b11 ? -6'sd1 : 6'sd1;
    s61 = neg61 ? -6'sd1 : 6'sd1;
    v_signed = $signed({2'b00, v});
    w_signed = $signed({2'b00, w});
    unique case (group.mode)
      SC_NONE: return 6'sd1;
      SC_BOC11: return s11;
      SC_BOC61: return s61;
      SC_TMUX: return bits.tm ? s61 : s11;
      SC_CBOC: return (bits.b11 ? -v_signed : v_signed) + (neg61 ? -w_signed : w_signed);
      SC_HALF_GATE: return bits.b11 ? 6'sd0 : 6'sd1;
      default: return 6'sd0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic rem_wraps(input logic [CODE_DIV_W-1:0] rem,
                                     input logic [CODE_DIV_W-1:0] rate,
                                     input logic [CODE_DIV_W-1:0] limit);
    return ({1'b0, rem} + {1'b0, rate}) >= {1'b0, limit};
  endfunction

  function automatic logic [REPLICA_W-1:0] signed_by(input logic negate,
                                                     input logic signed [REPLICA_W-1:0] value);
    return negate ? -value : value;
  endfunction

  // Register channel constants
  always_ff @(posedge clk) begin
    last_chip <= cfg.code_len - 1'b1;
    divisor <= cfg.code_div;
    periods_eff <= (cfg.int_periods == '0) ? 9'd1 : {1'b0, cfg.int_periods};
    ovl_last <= OVL_W'(cfg.ovl_pilot_len - 1'b1);
    ovl_off <= cfg.ovl_pilot_len == '0;
    data_len <= cfg.ovl_data_len;
    data_last <= OVL_W'(cfg.ovl_data_len - 1'b1);
    data_off <= cfg.ovl_data_len == '0;
    tm_period_eff <= (profile.tm_period == '0) ? 7'd1 : {1'b0, profile.tm_period};
  end

  // Step the code NCO
  // The remainder carry of each step comes from a register that the previous step loaded, which
  // keeps the remainder add and compare off the path into the chip count and the code window.
  always_comb begin
    rem_sum = {1'b0, state.rem} + {1'b0, state.rate_rem};
    rem_carry = rem_carry_q;
    rem_next = rem_carry ? CODE_DIV_W'(rem_sum - {1'b0, divisor}) : rem_sum[CODE_DIV_W-1:0];
    carry_keep = rem_wraps(rem_next, state.rate_rem, divisor);
    carry_replay = rem_wraps(rem_next, replay_rate_rem, divisor);
    carry_shadow = rem_wraps(rem_next, shadow.code_rate_rem, divisor);
    carry_next = carry_keep;

    // Carry-select keeps the remainder compare out of the 48-bit add
    frac_plain = {1'b0, state.frac} + {1'b0, state.rate_int};
    frac_plus = {1'b0, state.frac} + {1'b0, state.rate_int} + 1'b1;
    frac_sum = rem_carry ? frac_plus : frac_plain;

    chip_step = frac_sum[CODE_FRAC_W];
    chip_at_last = state.chip == last_chip;
    epoch_step = chip_step & chip_at_last;

    state_next = state;
    state_next.rem = rem_next;
    state_next.frac = frac_sum[CODE_FRAC_W-1:0];
    state_next.boundary = 1'b0;
    state_next.apply = 1'b0;
    index_set = 1'b0;
    if (chip_step) begin
      state_next.chip = chip_at_last ? '0 : state.chip + 1'b1;
    end
    if (epoch_step) begin
      state_next = count_epoch(state_next, periods_eff, ovl_last, ovl_off);
    end
    // Steps that an earlier round already computed repeat its decision, because the entry
    // presented now may be newer than the one that round applied.
    if (state_next.boundary && replay_mode) begin
      if (replay_apply) begin
        state_next.apply = 1'b1;
        state_next.seq = replay_seq;
        state_next.rate_int = replay_rate_int;
        state_next.rate_rem = replay_rate_rem;
        carry_next = carry_replay;
        if (replay_ovl_set) begin
          index_set = 1'b1;
          state_next.ovl_index = replay_ovl_index;
        end
      end
    end else if (state_next.boundary && shadow.seq != state.seq && shadow.gen == gen) begin
      state_next.apply = 1'b1;
      state_next.seq = shadow.seq;
      state_next.rate_int = shadow.code_rate_int;
      state_next.rate_rem = shadow.code_rate_rem;
      carry_next = carry_shadow;
      state_next.block_int = shadow.code_block_int;
      state_next.block_rem = shadow.code_block_rem;
      if (shadow.kind == SH_UPDATE && shadow.ovl_set) begin
        index_set = 1'b1;
        state_next.ovl_index = shadow.ovl_index;
      end
    end

    // Step the data index beside the pilot's
    data_next = data_ovl_index;
    if (epoch_step) begin
      data_next = (data_off || data_ovl_index == data_last) ? '0 : data_ovl_index + 1'b1;
    end
    if (index_set) begin
      data_next = data_set_index;
    end

    // Shift the window at the end of each word
    word_shift = step & chip_step & (chip_at_last | (state.chip[4:0] == 5'd31));
  end

  // Update the NCO and the divisions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      div_active <= 1'b0;
      mod_active <= 1'b0;
      data_load <= 1'b0;
      jump_phase <= '0;
      jump_done <= 1'b0;
      jump_boundary <= 1'b0;
    end else begin
      jump_done <= 1'b0;
      data_load <= 1'b0;
      if (load) begin
        state <= load_state;
        data_ovl_index <= load_start ? '0 : load_data_ovl;
        div_active <= 1'b1;
        div_count <= 4'(CHIP_W);
        div_dividend <= load_state.chip;
        div_rem <= '0;
        jump_boundary <= 1'b0;

        // Divide the index that a start or a set of this round gives the data overlay
        mod_active <= 1'b1;
        mod_start <= load_start;
        mod_count <= 4'(OVL_W);
        mod_dividend <= load_start ? load_state.ovl_index : load_set_ovl;
        mod_rem <= '0;
      end else begin
        if (step) begin
          state <= state_next;
          data_ovl_index <= data_next;
        end

        if (mod_active) begin
          mod_dividend <= mod_dividend << 1;
          mod_count <= mod_count - 1'b1;
          mod_rem <= mod_next;
          if (mod_count == 4'd1) begin
            mod_active <= 1'b0;
            data_load <= 1'b1;
            data_set_index <= data_off ? '0 : mod_next;
            if (mod_start) begin
              data_ovl_index <= data_off ? '0 : mod_next;
            end
          end
        end

        if (div_active) begin
          div_dividend <= div_dividend << 1;
          div_count <= div_count - 1'b1;
          div_rem <= div_next;
          if (div_count == 4'd1) begin
            div_active <= 1'b0;
          end
        end
      end

      // Jump by the block terms, one wide add per cycle
      if (jump && jump_phase == '0) begin
        jump_phase <= 3'd1;
      end else if (jump_phase != '0) begin
        jump_phase <= jump_phase + 1'b1;
        unique case (jump_phase)
          3'd1: begin
            logic [CODE_DIV_W:0] sum;
            sum = {1'b0, state.rem} + {1'b0, state.block_rem};
            jump_carry <= sum >= {1'b0, divisor};
            state.rem <= (sum >= {1'b0, divisor}) ? CODE_DIV_W'(sum - {1'b0, divisor}) :
                sum[CODE_DIV_W-1:0];
          end
          3'd2: begin
            logic [CODE_FRAC_W:0] sum;
            sum = {1'b0, state.frac} + {1'b0, state.block_int[CODE_FRAC_W-1:0]} + jump_carry;
            state.frac <= sum[CODE_FRAC_W-1:0];
            jump_wrap  <= sum[CODE_FRAC_W];
          end
          3'd3: begin
            jump_chip <= {1'b0, state.chip} + (CHIP_W + 1)'(state.block_int[CODE_BLOCK_W-1:CODE_FRAC_W])
                + jump_wrap;
          end
          default: begin
            code_state_t jumped;
            jumped = state;
            jumped.boundary = 1'b0;
            jumped.apply = 1'b0;
            if (jump_chip > {1'b0, last_chip}) begin
              jumped.chip = CHIP_W'(jump_chip - {1'b0, last_chip} - 1'b1);
              jumped = count_epoch(jumped, periods_eff, ovl_last, ovl_off);
              jump_boundary <= jumped.boundary;
              data_ovl_index <= (data_off || data_ovl_index == data_last) ? '0 :
                  data_ovl_index + 1'b1;
            end else begin
              jumped.chip = jump_chip[CHIP_W-1:0];
            end
            jumped.boundary = 1'b0;
            state <= jumped;
            jump_phase <= '0;
            jump_done <= 1'b1;
          end
        endcase
      end
    end
  end

  // Keep the carry of the next step
  // Outside a step the carry is recomputed from the state, so it is current again one cycle after
  // a load or a jump. No step comes that early, because a load starts the slot division first.
  always_ff @(posedge clk) begin
    if (step && !load) begin
      rem_carry_q <= carry_next;
    end else begin
      rem_carry_q <= rem_wraps(state.rem, state.rate_rem, divisor);
    end
  end

  // Divide the chip index by the slot period
  assign div_trial = {div_rem, div_dividend[CHIP_W-1]};
  assign div_next = (div_trial >= {1'b0, tm_period_eff}) ? TM_SLOT_W'(div_trial - {1'b0, tm_period_eff})
      : div_trial[TM_SLOT_W-1:0];

  // Track the slot of the current chip
  always_ff @(posedge clk) begin
    if (step && epoch_step) begin
      slot <= '0;
    end else if (step && chip_step) begin
      slot <= (slot + 1'b1 == tm_period_eff) ? '0 : slot + 1'b1;
    end else if (div_active && div_count == 4'd1) begin
      slot <= div_next;
    end
  end

  // Divide the data index by the data overlay length
  assign mod_trial = {mod_rem, mod_dividend[OVL_W-1]};
  assign mod_next = (mod_trial >= data_len) ? OVL_W'(mod_trial - data_len) : mod_trial[OVL_W-1:0];

  // Report the window ready
  assign window_ready = all_ok && !div_active && !mod_active && !data_load && !load;

  // Keep the code word window
  bbp_rep_fetch #(
      .SLICE_INDEX(SLICE_INDEX)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .load         (load),
      .load_word    (load_state.chip[CHIP_W-1:5]),
      .load_ovl     (load_state.ovl_index),
      .load_set     (load_set),
      .load_set_ovl (load_set_ovl),
      .data_load    (data_load),
      .data_load_ovl(data_ovl_index),
      .data_set_ovl (data_set_index),
      .fetch_en     (fetch_en),
      .word_shift   (word_shift),
      .ovl_shift    (step & epoch_step),
      .ovl_switch   (index_set),
      .pilot_word   (pilot_word),
      .data_word    (data_word),
      .pilot_ovl    (pilot_ovl),
      .data_ovl     (data_ovl),
      .cur_ok       (cur_ok),
      .all_ok       (all_ok),
      .code         (code)
  );

  // Form the replica bits of the current step
  always_comb begin
    twelve_frac = {1'b0, state.frac[CODE_FRAC_W-1-:16], 3'b000} +
        {2'b00, state.frac[CODE_FRAC_W-1-:16], 2'b00};
    bundle.valid = 1'b1;
    bundle.pilot = pilot_word[state.chip[4:0]] ^ pilot_ovl;
    bundle.data = data_word[state.chip[4:0]] ^ data_ovl;
    bundle.b11 = state.frac[CODE_FRAC_W-1];
    bundle.b61 = twelve_frac[16];
    bundle.tm = (slot < TM_SLOT_W'(TM_SLOTS)) ? profile.tm_mask[slot[5:0]] : 1'b0;
    bundle.boundary = state.boundary;
    bundle.apply = state.apply;
  end

  // Register the step bundle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_write <= 1'b0;
    end else begin
      s1_valid <= step & step_sample;
      s1_write <= step & step_bundle;
    end
  end

  always_ff @(posedge clk) begin
    s1_bundle <= bundle;
    s1_iq <= step_iq;
    s1_disc <= step_disc;
    s1_late <= step & step_sample & !cur_ok;
    s1_pos <= step_pos;
  end

  // Write and read the tap line
  assign tap_delay[TAP_VE] = '0;
  assign tap_delay[TAP_E]  = profile.tap_early;
  assign tap_delay[TAP_P]  = profile.tap_prompt;
  assign tap_delay[TAP_L]  = profile.tap_late;
  assign tap_delay[TAP_VL] = profile.tap_very_late;

  always_comb begin
    for (int t = 0; t < NUM_TAPS; t++) begin
      logic [TAP_W-1:0] index;
      index = write_ptr - tap_delay[t];
      if (tap_delay[t] == '0) begin
        tap_read[t] = s1_bundle;
      end else begin
        tap_read[t] = line[index];
        tap_read[t].valid = line_valid[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid <= '0;
      write_ptr  <= '0;
    end else if (load) begin
      line_valid <= '0;
    end else if (s1_write) begin
      line_valid[write_ptr] <= 1'b1;
      write_ptr <= write_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_write) begin
      line[write_ptr] <= s1_bundle;
    end
  end

  // Register the tap bundles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_tap  <= tap_read;
    s2_iq   <= s1_iq;
    s2_disc <= s1_disc;
    s2_late <= s1_late;
    s2_pos  <= s1_pos;
  end

  // Form the replica values
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    bundle_t prompt;
    prompt = s2_tap[TAP_P];
    out_iq <= s2_iq;
    out_disc <= s2_disc;
    out_late <= s2_late;
    out_pos <= s2_pos;
    out_apply <= s2_tap[TAP_VE].apply;
    out_boundary <= prompt.valid & prompt.boundary;

    out_replica[CORR_VE] <= s2_tap[TAP_VE].valid ? signed_by(
        s2_tap[TAP_VE].pilot,
        group_value(
            profile.early_late, s2_tap[TAP_VE], profile.cboc_v, profile.cboc_w)
    ) : '0;
    out_replica[CORR_E] <= s2_tap[TAP_E].valid ? signed_by(
        s2_tap[TAP_E].pilot,
        group_value(
            profile.early_late, s2_tap[TAP_E], profile.cboc_v, profile.cboc_w)
    ) : '0;
    out_replica[CORR_P] <= prompt.valid ? signed_by(
        prompt.pilot, group_value(profile.prompt, prompt, profile.cboc_v, profile.cboc_w)
    ) : '0;
    out_replica[CORR_L] <= s2_tap[TAP_L].valid ? signed_by(
        s2_tap[TAP_L].pilot,
        group_value(
            profile.early_late, s2_tap[TAP_L], profile.cboc_v, profile.cboc_w)
    ) : '0;
    out_replica[CORR_VL] <= s2_tap[TAP_VL].valid ? signed_by(
        s2_tap[TAP_VL].pilot,
        group_value(
            profile.early_late, s2_tap[TAP_VL], profile.cboc_v, profile.cboc_w)
    ) : '0;
    out_replica[CORR_DP] <= (prompt.valid && cfg.data_en) ? signed_by(
        prompt.data, group_value(profile.data, prompt, profile.cboc_v, profile.cboc_w)
    ) : '0;
    out_replica[CORR_B61] <= prompt.valid ? signed_by(prompt.pilot ^ prompt.b61, 6'sd1) : '0;
  end

  assign busy = s1_valid | s2_valid | out_valid;

endmodule
