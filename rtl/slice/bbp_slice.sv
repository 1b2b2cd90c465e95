// Tracking slice

module bbp_slice
  import bbp_pkg::*;
#(
    parameter int unsigned SLICE_INDEX = 0,
    parameter int unsigned NUM_BANDS = 3,
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned NUM_REQ = NUM_SLICES + 1
) (
    input logic                 clk,
    input logic                 rst_n,
          bbp_round_if.slice    round,
          bbp_replay_if.slice   replay,
          bbp_code_if.requester code,
          bbp_dump_if.slice     dump,
          bbp_latch_if.slice    latch
);

  localparam int unsigned NUM_REPLICAS = 7;
  localparam int unsigned POS_W = BLOCK_POS_W + 2;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_CALC,
    ST_READ,
    ST_LOAD,
    ST_PRIME,
    ST_WAIT_RUN,
    ST_STREAM,
    ST_DRAIN,
    ST_JUMP,
    ST_CARRIER,
    ST_CLOSE,
    ST_SAVE,
    ST_DONE
  } slice_state_e;

  slice_state_e                                      slice_state;

  // Round inputs of this slice
  chan_cfg_t                                         cfg;
  rep_profile_t                                      profile;
  shadow_t                                           shadow;
  logic         [         CHAN_W-1:0]                channel;
  sample_t                                           band_sample;

  // Local copies of the broadcast inputs
  logic                                              stream_valid;
  logic         [    BLOCK_POS_W-1:0]                stream_pos;
  sample_t                                           stream_sample;
  logic                                              stream_disc;
  logic                                              stream_last;

  // Round registers
  logic         [        ROUND_W-1:0]                round_q;
  logic         [    BLOCK_NUM_W-1:0]                block_q;
  logic                                              runs_q;
  logic                                              start_q;
  logic                                              coast_q;
  logic                                              armed_q;
  logic         [         TIME_W-1:0]                latch_time_q;
  logic         [         TIME_W-1:0]                block_base;
  logic         [         TIME_W-1:0]                latch_diff;
  logic                                              latch_hit;
  logic         [    BLOCK_POS_W-1:0]                latch_pos;
  logic         [                1:0]                calc_step;
  logic         [$clog2(CTX_WORDS):0]                word_count;
  logic                                              ready_q;
  logic                                              saved_q;
  logic                                              take_sample;
  logic                                              restoring;
  logic                                              loading;
  logic                                              streaming;
  logic                                              closing;

  // Context
  logic                                              context_read;
  logic                                              context_save;
  logic                                              read_pending;
  logic                                              checkpoint_step;
  logic         [          GEN_W-1:0]                gen;
  logic         [          TAP_W-1:0]                prime_len;
  logic                                              load_set;
  logic         [          OVL_W-1:0]                load_set_ovl;
  logic                                              replay_apply;
  logic         [          SEQ_W-1:0]                replay_seq;
  logic         [    CODE_FRAC_W-1:0]                replay_rate_int;
  logic         [     CODE_DIV_W-1:0]                replay_rate_rem;
  logic                                              replay_ovl_set;
  logic         [          OVL_W-1:0]                replay_ovl_index;
  logic                                              replay_mode;
  logic         [          OVL_W-1:0]                load_data_ovl;

  // Replica generator
  logic                                              rep_load;
  code_state_t                                       rep_load_state;
  code_state_t                                       rep_state;
  logic         [          OVL_W-1:0]                rep_data_ovl;
  logic                                              window_ready;
  logic                                              rep_step;
  logic                                              rep_step_sample;
  logic                                              rep_step_bundle;
  logic                                              rep_jump;
  logic                                              rep_jump_done;
  logic                                              rep_jump_boundary;
  logic                                              rep_busy;
  logic                                              rep_valid;
  sample_t                                           rep_iq;
  logic                                              rep_disc;
  logic                                              rep_late;
  logic                                              rep_apply;
  logic                                              rep_boundary;
  logic         [    BLOCK_POS_W-1:0]                rep_pos;
  logic         [   NUM_REPLICAS-1:0][REPLICA_W-1:0] rep_replica;
  logic signed  [          POS_W-1:0]                nco_pos;
  logic                                              fetch_en;

  // Correlators
  logic                                              corr_load;
  corr_state_t                                       corr_load_state;
  corr_state_t                                       corr_state;
  logic                                              corr_jump;
  logic                                              carrier_apply;
  logic                                              corr_end;
  logic                                              corr_done;
  logic                                              corr_busy;
  logic                                              corr_snap_valid;
  logic         [     CARR_INT_W-1:0]                corr_snap_cycles;
  logic         [    CARR_FRAC_W-1:0]                corr_snap_frac;
  logic signed  [          FCW_W-1:0]                corr_snap_fcw;
  logic                                              corr_snap_disc;
  logic                                              corr_dump_valid;
  corr_sum_t    [       NUM_CORR-1:0]                corr_dump_sums;
  dump_flags_t                                       corr_dump_flags;
  logic         [    BLOCK_POS_W-1:0]                corr_dump_pos;

  // Coast and latch
  logic                                              coast_boundary;
  logic                                              code_taken;
  logic         [         CHIP_W-1:0]                snap_chip;
  logic         [    CODE_FRAC_W-1:0]                snap_code_frac;
  logic         [          OVL_W-1:0]                snap_ovl;
  logic         [        EPOCH_W-1:0]                snap_epoch;

  // Dumps and snapshots
  logic                                              dump_valid;
  dump_t                                             dump_data;
  logic                                              snap_valid;
  snapshot_t                                         snap_data;

  // Check the slice index against the shared vectors
  if (SLICE_INDEX >= NUM_SLICES || SLICE_INDEX >= NUM_REQ) begin : g_index_check
    $error(
        "SLICE_INDEX %0d is outside NUM_SLICES %0d or NUM_REQ %0d", SLICE_INDEX, NUM_SLICES, NUM_REQ
    );
  end

  // Register this slice's round fields
  // The scheduler holds them from the rise of restore, and the slice uses them from its load step
  // on, at least four cycles later, so the copy is not seen at the round interface.
  always_ff @(posedge clk) begin
    cfg <= round.cfg[SLICE_INDEX];
    profile <= round.profile[SLICE_INDEX];
    shadow <= round.shadow[SLICE_INDEX];
  end

  // Select the channel and its band
  assign channel = CHAN_W'({SLICE_INDEX[SLICE_W-1:0], round_q});
  assign band_sample = (int'(cfg.band) < NUM_BANDS) ? replay.sample[cfg.band] : '0;

  // Register the replay stream of this slice's band
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_valid <= 1'b0;
      stream_last  <= 1'b0;
    end else begin
      stream_valid <= replay.valid;
      stream_last  <= replay.valid && replay.last;
    end
  end

  always_ff @(posedge clk) begin
    stream_pos    <= replay.pos;
    stream_sample <= band_sample;
    stream_disc   <= replay.discontinuity;
  end

  // Report ready and saved
  assign round.ready[SLICE_INDEX] = ready_q;
  assign round.saved[SLICE_INDEX] = saved_q;

  // Decode the round steps
  assign take_sample = slice_state == ST_STREAM && stream_valid;
  assign restoring = slice_state == ST_IDLE && round.restore;
  assign loading = slice_state == ST_LOAD;
  assign streaming = slice_state == ST_STREAM || slice_state == ST_DRAIN;
  assign closing = slice_state == ST_CLOSE;

  // Sequence the round
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slice_state <= ST_IDLE;
      ready_q <= 1'b0;
      saved_q <= 1'b0;
      fetch_en <= 1'b0;
      code_taken <= 1'b0;
      coast_boundary <= 1'b0;
    end else begin
      saved_q <= 1'b0;

      unique case (slice_state)
        ST_IDLE: begin
          if (round.restore) begin
            round_q <= round.round;
            block_q <= round.block;
            runs_q <= (round.active[SLICE_INDEX] | round.start[SLICE_INDEX]) &
                ~round.stop[SLICE_INDEX];
            start_q <= round.start[SLICE_INDEX];
            coast_q <= 1'b0;
            armed_q <= latch.armed;
            latch_time_q <= latch.time_index;
            calc_step <= '0;
            code_taken <= 1'b0;
            coast_boundary <= 1'b0;
            slice_state <= ST_CALC;
          end
        end

        // Find the block's first sample and the latch position
        // The two shifts form block * 4092 and must change with BLOCK_SAMPLES.
        ST_CALC: begin
          calc_step <= calc_step + 1'b1;
          unique case (calc_step)
            2'd0: block_base <= (TIME_W'(block_q) << 12) - (TIME_W'(block_q) << 2);
            2'd1: latch_diff <= latch_time_q - block_base;
            default: begin
              latch_hit  <= armed_q && latch_diff < TIME_W'(BLOCK_SAMPLES);
              latch_pos  <= latch_diff[BLOCK_POS_W-1:0];
              word_count <= '0;
              if (!runs_q) begin
                slice_state <= ST_WAIT_RUN;
                ready_q <= 1'b1;
              end else if (start_q) begin
                slice_state <= ST_LOAD;
              end else begin
                slice_state <= ST_READ;
              end
            end
          endcase
        end

        // Read the saved context, one word per cycle
        ST_READ: begin
          if (word_count < ($clog2(CTX_WORDS) + 1)'(CTX_WORDS)) begin
            word_count <= word_count + 1'b1;
          end else if (!read_pending) begin
            slice_state <= ST_LOAD;
          end
        end

        ST_LOAD: begin
          fetch_en <= 1'b1;
          slice_state <= ST_PRIME;
        end

        // Fill the tap line up to the block start
        ST_PRIME: begin
          if (nco_pos >= 0 && window_ready) begin
            slice_state <= ST_WAIT_RUN;
            ready_q <= 1'b1;
          end
        end

        // The coast decision arrives with run
        ST_WAIT_RUN: begin
          if (round.run) begin
            ready_q <= 1'b0;
            coast_q <= round.coast[SLICE_INDEX];
            if (!round.coast[SLICE_INDEX]) begin
              slice_state <= ST_STREAM;
            end else if (runs_q) begin
              fetch_en <= 1'b0;
              slice_state <= ST_JUMP;
            end else begin
              slice_state <= ST_CLOSE;
            end
          end
        end

        ST_STREAM: begin
          if (take_sample && stream_last) begin
            slice_state <= runs_q ? ST_DRAIN : ST_DONE;
          end
        end

        ST_DRAIN: begin
          if (!rep_busy && !corr_busy && !corr_snap_valid && !corr_dump_valid) begin
            word_count <= '0;
            fetch_en <= 1'b0;
            slice_state <= ST_SAVE;
          end
        end

        // Jump the NCOs over a coasted block
        ST_JUMP: begin
          if (rep_jump_done) begin
            coast_boundary <= coast_boundary | rep_jump_boundary;
            slice_state <= ST_CARRIER;
          end
        end

        ST_CARRIER: begin
          if (corr_done) begin
            slice_state <= ST_CLOSE;
          end
        end

        ST_CLOSE: begin
          word_count  <= '0;
          slice_state <= runs_q ? ST_SAVE : ST_DONE;
        end

        // Write the context back
        ST_SAVE: begin
          word_count <= word_count + 1'b1;
          if (word_count == ($clog2(CTX_WORDS) + 1)'(CTX_WORDS - 1)) begin
            slice_state <= ST_DONE;
          end
        end

        default: begin
          saved_q <= 1'b1;
          slice_state <= ST_IDLE;
        end
      endcase

      // Note boundaries whose dump would fall in the block, in case it is coasted
      if ((slice_state == ST_PRIME || slice_state == ST_WAIT_RUN) && rep_state.boundary &&
          nco_pos <= 0 && nco_pos >= -$signed(
              POS_W'(profile.tap_prompt)
          )) begin
        coast_boundary <= 1'b1;
      end

      // Take the prompt code phase for the latch
      if (runs_q && latch_hit && !code_taken &&
          (slice_state == ST_PRIME || slice_state == ST_WAIT_RUN || slice_state == ST_STREAM ||
           slice_state == ST_DRAIN) &&
          nco_pos == $signed(
              {2'b00, latch_pos}
          ) - $signed(
              POS_W'(profile.tap_prompt)
          )) begin
        code_taken <= 1'b1;
        snap_chip <= rep_state.chip;
        snap_code_frac <= rep_state.frac;
        snap_ovl <= rep_state.ovl_index;
        snap_epoch <= rep_state.epoch;
      end
    end
  end

  // Load both NCOs
  assign rep_load  = loading;
  assign corr_load = loading;

  // Count NCO steps relative to the block start
  always_ff @(posedge clk) begin
    if (slice_state == ST_LOAD) begin
      nco_pos <= start_q ? -$signed(POS_W'(profile.tap_prompt)) : -$signed(POS_W'(prime_len));
    end else if (rep_step) begin
      nco_pos <= nco_pos + 1'b1;
    end
  end

  // Repeat the decisions of the saving round while priming
  // A start applies nothing.
  assign replay_mode = slice_state == ST_PRIME;

  // Apply carrier words after the first sample
  // The carrier word of the first sample was settled when the context was saved.
  assign carrier_apply = rep_apply && rep_pos != '0;

  // Drive the replica steps
  assign rep_step = (slice_state == ST_PRIME && window_ready && nco_pos < 0) ||
      (take_sample && runs_q);
  assign rep_step_sample = slice_state == ST_STREAM;
  assign rep_step_bundle = 1'b1;
  assign rep_jump = slice_state == ST_WAIT_RUN && round.run && round.coast[SLICE_INDEX] && runs_q;
  assign corr_jump = slice_state == ST_JUMP && rep_jump_done;
  assign corr_end = slice_state == ST_CLOSE && runs_q;

  // Generate the replicas
  bbp_rep #(
      .SLICE_INDEX(SLICE_INDEX)
  ) u_rep (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .profile         (profile),
      .shadow          (shadow),
      .gen             (gen),
      .load            (rep_load),
      .load_start      (start_q),
      .load_state      (rep_load_state),
      .load_data_ovl   (load_data_ovl),
      .load_set        (load_set),
      .load_set_ovl    (load_set_ovl),
      .fetch_en        (fetch_en),
      .replay_mode     (replay_mode),
      .replay_apply    (replay_apply),
      .replay_seq      (replay_seq),
      .replay_rate_int (replay_rate_int),
      .replay_rate_rem (replay_rate_rem),
      .replay_ovl_set  (replay_ovl_set),
      .replay_ovl_index(replay_ovl_index),
      .state           (rep_state),
      .data_ovl_index  (rep_data_ovl),
      .window_ready    (window_ready),
      .step            (rep_step),
      .step_sample     (rep_step_sample),
      .step_bundle     (rep_step_bundle),
      .step_iq         (stream_sample),
      .step_disc       (stream_disc),
      .step_pos        (stream_pos),
      .jump            (rep_jump),
      .jump_done       (rep_jump_done),
      .jump_boundary   (rep_jump_boundary),
      .busy            (rep_busy),
      .out_valid       (rep_valid),
      .out_iq          (rep_iq),
      .out_disc        (rep_disc),
      .out_late        (rep_late),
      .out_apply       (rep_apply),
      .out_boundary    (rep_boundary),
      .out_pos         (rep_pos),
      .out_replica     (rep_replica),
      .code            (code)
  );

  // Correlate
  bbp_corr u_corr (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (rep_valid),
      .in_iq         (rep_iq),
      .in_disc       (rep_disc),
      .in_late       (rep_late),
      .in_apply      (carrier_apply),
      .in_boundary   (rep_boundary),
      .in_pos        (rep_pos),
      .in_replica    (rep_replica),
      .apply_fcw     (shadow.carr_fcw),
      .load          (corr_load),
      .load_state    (corr_load_state),
      .state         (corr_state),
      .coast_jump    (corr_jump),
      .coast_end     (corr_end),
      .coast_boundary(coast_boundary),
      .coast_done    (corr_done),
      .latch_hit     (latch_hit && runs_q && !coast_q),
      .latch_pos     (latch_pos),
      .snap_valid    (corr_snap_valid),
      .snap_cycles   (corr_snap_cycles),
      .snap_frac     (corr_snap_frac),
      .snap_fcw      (corr_snap_fcw),
      .snap_disc     (corr_snap_disc),
      .dump_valid    (corr_dump_valid),
      .dump_sums     (corr_dump_sums),
      .dump_flags    (corr_dump_flags),
      .dump_pos      (corr_dump_pos),
      .busy          (corr_busy)
  );

  // Save and restore the context
  assign context_read = slice_state == ST_READ && word_count < ($clog2(CTX_WORDS) + 1)'(CTX_WORDS);
  assign context_save = slice_state == ST_SAVE;
  assign checkpoint_step = nco_pos == POS_W'(BLOCK_SAMPLES) - POS_W'(profile.tap_very_late);

  bbp_slice_context u_context (
      .clk             (clk),
      .rst_n           (rst_n),
      .round           (round_q),
      .channel         (channel),
      .start           (start_q),
      .shadow          (shadow),
      .tap_very_late   (profile.tap_very_late),
      .runs            (runs_q),
      .restore         (restoring),
      .load            (loading),
      .stream          (streaming),
      .checkpoint_step (checkpoint_step),
      .close           (closing),
      .rep_state       (rep_state),
      .rep_data_ovl    (rep_data_ovl),
      .corr_state      (corr_state),
      .read            (context_read),
      .save            (context_save),
      .word            (word_count[$clog2(CTX_WORDS)-1:0]),
      .read_pending    (read_pending),
      .gen             (gen),
      .prime_len       (prime_len),
      .load_code       (rep_load_state),
      .load_data_ovl   (load_data_ovl),
      .load_corr       (corr_load_state),
      .load_set        (load_set),
      .load_set_ovl    (load_set_ovl),
      .replay_apply    (replay_apply),
      .replay_seq      (replay_seq),
      .replay_rate_int (replay_rate_int),
      .replay_rate_rem (replay_rate_rem),
      .replay_ovl_set  (replay_ovl_set),
      .replay_ovl_index(replay_ovl_index)
  );

  // Pass dumps and snapshots on
  bbp_slice_output u_output (
      .clk             (clk),
      .rst_n           (rst_n),
      .channel         (channel),
      .gen             (gen),
      .block_base      (block_base),
      .runs            (runs_q),
      .close           (closing),
      .coast_boundary  (coast_boundary),
      .rep_seq         (rep_state.seq),
      .rep_epoch       (rep_state.epoch),
      .rep_ovl         (rep_state.ovl_index),
      .close_flags     (corr_state.flags),
      .take_sample     (take_sample),
      .sample_pos      (stream_pos),
      .latch_hit       (latch_hit),
      .latch_pos       (latch_pos),
      .code_taken      (code_taken),
      .code_chip       (snap_chip),
      .code_frac       (snap_code_frac),
      .code_ovl        (snap_ovl),
      .code_epoch      (snap_epoch),
      .corr_dump_valid (corr_dump_valid),
      .corr_dump_sums  (corr_dump_sums),
      .corr_dump_flags (corr_dump_flags),
      .corr_dump_pos   (corr_dump_pos),
      .corr_snap_valid (corr_snap_valid),
      .corr_snap_cycles(corr_snap_cycles),
      .corr_snap_frac  (corr_snap_frac),
      .corr_snap_fcw   (corr_snap_fcw),
      .corr_snap_disc  (corr_snap_disc),
      .dump_valid      (dump_valid),
      .dump_data       (dump_data),
      .dump_ready      (dump.ready[SLICE_INDEX]),
      .snap_valid      (snap_valid),
      .snap_data       (snap_data),
      .snap_ready      (latch.ready[SLICE_INDEX])
  );

  // Drive the dump and latch ports
  assign dump.valid[SLICE_INDEX]  = dump_valid;
  assign dump.dump[SLICE_INDEX]   = dump_data;
  assign latch.valid[SLICE_INDEX] = snap_valid;
  assign latch.snap[SLICE_INDEX]  = snap_data;

endmodule
