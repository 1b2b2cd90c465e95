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
  localparam int unsigned CTX_ADDR_W = ROUND_W + $clog2(CTX_WORDS);
  localparam int unsigned CTX_BITS = CTX_WORDS * CTX_WORD_W;
  localparam int unsigned CODE_STATE_BITS = $bits(code_state_t);
  localparam int unsigned CORR_STATE_BITS = $bits(corr_state_t);
  localparam int unsigned WINDOW_BITS = 1 + SEQ_W + CODE_FRAC_W + CODE_DIV_W;
  localparam int unsigned CTX_USED = WINDOW_BITS + GEN_W + TAP_W + CODE_STATE_BITS + CORR_STATE_BITS;
  localparam int unsigned POS_W = BLOCK_POS_W + 2;
  localparam int unsigned DUMP_DEPTH = 2;
  localparam int unsigned DROP_W = 16;

  typedef struct packed {
    logic [CTX_BITS-CTX_USED-1:0] spare;
    logic                         window_apply;
    logic [SEQ_W-1:0]             window_seq;
    logic [CODE_FRAC_W-1:0]       window_rate_int;
    logic [CODE_DIV_W-1:0]        window_rate_rem;
    logic [GEN_W-1:0]             gen;
    logic [TAP_W-1:0]             prime_len;
    code_state_t                  code;
    corr_state_t                  corr;
  } context_t;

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

  slice_state_e                                         slice_state;

  // Round inputs of this slice
  chan_cfg_t                                            cfg;
  rep_profile_t                                         profile;
  shadow_t                                              shadow;
  logic         [            CHAN_W-1:0]                channel;
  sample_t                                              band_sample;

  // Round registers
  logic         [           ROUND_W-1:0]                round_q;
  logic         [       BLOCK_NUM_W-1:0]                block_q;
  logic                                                 runs_q;
  logic                                                 start_q;
  logic                                                 coast_q;
  logic                                                 armed_q;
  logic         [            TIME_W-1:0]                latch_time_q;
  logic         [            TIME_W-1:0]                block_base;
  logic         [            TIME_W-1:0]                latch_diff;
  logic                                                 latch_hit;
  logic         [       BLOCK_POS_W-1:0]                latch_pos;
  logic         [                   1:0]                calc_step;
  logic         [   $clog2(CTX_WORDS):0]                word_count;
  logic                                                 ready_q;
  logic                                                 saved_q;

  // Context
  // The spare bits above the context are never read
  /* verilator lint_off UNUSEDSIGNAL */
  context_t                                             ctx_in;
  /* verilator lint_on UNUSEDSIGNAL */
  context_t                                             ctx_out;
  logic                                                 ram_en;
  logic                                                 ram_we;
  logic         [        CTX_ADDR_W-1:0]                ram_addr;
  logic         [        CTX_WORD_W-1:0]                ram_wdata;
  logic         [        CTX_WORD_W-1:0]                ram_rdata;
  logic                                                 read_pending;
  logic         [ $clog2(CTX_WORDS)-1:0]                read_word;
  logic         [             GEN_W-1:0]                gen_q;
  logic         [             TAP_W-1:0]                prime_len_q;
  code_state_t                                          checkpoint;
  logic                                                 checkpoint_taken;
  logic                                                 window_apply;
  logic         [             SEQ_W-1:0]                window_seq;
  logic         [       CODE_FRAC_W-1:0]                window_rate_int;
  logic         [        CODE_DIV_W-1:0]                window_rate_rem;
  logic         [      CODE_BLOCK_W-1:0]                window_block_int;
  logic         [        CODE_DIV_W-1:0]                window_block_rem;
  logic                                                 window_ovl_set;
  logic         [             OVL_W-1:0]                window_ovl_index;
  logic                                                 saved_ovl_set     [CH_PER_SLICE];
  logic         [             OVL_W-1:0]                saved_ovl_index   [CH_PER_SLICE];
  logic                                                 load_set;
  logic         [             OVL_W-1:0]                load_set_ovl;
  logic                                                 replay_mode;

  // Replica generator
  logic                                                 rep_load;
  code_state_t                                          rep_load_state;
  code_state_t                                          rep_state;
  logic                                                 window_ready;
  logic                                                 rep_step;
  logic                                                 rep_step_sample;
  logic                                                 rep_step_bundle;
  logic                                                 rep_jump;
  logic                                                 rep_jump_done;
  logic                                                 rep_jump_boundary;
  logic                                                 rep_busy;
  logic                                                 rep_valid;
  sample_t                                              rep_iq;
  logic                                                 rep_disc;
  logic                                                 rep_late;
  logic                                                 rep_apply;
  logic                                                 rep_boundary;
  logic         [       BLOCK_POS_W-1:0]                rep_pos;
  logic         [      NUM_REPLICAS-1:0][REPLICA_W-1:0] rep_replica;
  logic signed  [             POS_W-1:0]                nco_pos;
  logic                                                 fetch_en;

  // Correlators
  logic                                                 corr_load;
  corr_state_t                                          corr_load_state;
  corr_state_t                                          corr_state;
  logic                                                 corr_jump;
  logic                                                 carrier_apply;
  logic                                                 corr_end;
  logic                                                 corr_done;
  logic                                                 corr_busy;
  logic                                                 corr_snap_valid;
  logic         [        CARR_INT_W-1:0]                corr_snap_cycles;
  logic         [       CARR_FRAC_W-1:0]                corr_snap_frac;
  logic signed  [             FCW_W-1:0]                corr_snap_fcw;
  logic                                                 corr_snap_disc;
  logic                                                 corr_dump_valid;
  corr_sum_t    [          NUM_CORR-1:0]                corr_dump_sums;
  dump_flags_t                                          corr_dump_flags;
  logic         [       BLOCK_POS_W-1:0]                corr_dump_pos;

  // Coast and latch
  logic                                                 coast_boundary;
  logic                                                 code_taken;
  logic         [            CHIP_W-1:0]                snap_chip;
  logic         [       CODE_FRAC_W-1:0]                snap_code_frac;
  logic         [             OVL_W-1:0]                snap_ovl;
  logic         [           EPOCH_W-1:0]                snap_epoch;

  // Dump buffer and snapshot register
  logic                                                 dump_push;
  logic                                                 dump_accept;
  logic                                                 dump_pop;
  dump_t                                                dump_entry;
  dump_t                                                dump_buffer       [  DUMP_DEPTH];
  logic         [$clog2(DUMP_DEPTH)-1:0]                dump_wr_ptr;
  logic         [$clog2(DUMP_DEPTH)-1:0]                dump_rd_ptr;
  logic         [  $clog2(DUMP_DEPTH):0]                dump_count;
  logic         [            DROP_W-1:0]                dump_drops;
  logic                                                 snap_push;
  snapshot_t                                            snap_entry;
  logic                                                 snap_valid_q;
  snapshot_t                                            snap_q;
  logic         [            DROP_W-1:0]                snap_drops;

  logic                                                 take_sample;

  // Check the slice index against the shared vectors
  if (SLICE_INDEX >= NUM_SLICES || SLICE_INDEX >= NUM_REQ) begin : g_index_check
    $error(
        "SLICE_INDEX %0d is outside NUM_SLICES %0d or NUM_REQ %0d", SLICE_INDEX, NUM_SLICES, NUM_REQ
    );
  end

  // Select this slice's inputs
  assign cfg = round.cfg[SLICE_INDEX];
  assign profile = round.profile[SLICE_INDEX];
  assign shadow = round.shadow[SLICE_INDEX];
  assign channel = CHAN_W'({SLICE_INDEX[SLICE_W-1:0], round_q});
  assign band_sample = (int'(cfg.band) < NUM_BANDS) ? replay.sample[cfg.band] : '0;

  assign round.ready[SLICE_INDEX] = ready_q;
  assign round.saved[SLICE_INDEX] = saved_q;

  assign take_sample = slice_state == ST_STREAM && replay.valid;

  // Sequence the round
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slice_state <= ST_IDLE;
      ready_q <= 1'b0;
      saved_q <= 1'b0;
      read_pending <= 1'b0;
      fetch_en <= 1'b0;
      checkpoint_taken <= 1'b0;
      window_apply <= 1'b0;
      code_taken <= 1'b0;
      coast_boundary <= 1'b0;
    end else begin
      saved_q <= 1'b0;
      read_pending <= 1'b0;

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
            checkpoint_taken <= 1'b0;
            window_apply <= 1'b0;
            window_ovl_set <= 1'b0;
            code_taken <= 1'b0;
            coast_boundary <= 1'b0;
            slice_state <= ST_CALC;
          end
        end

        // Find the block's first sample and the latch position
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
            read_pending <= 1'b1;
            read_word <= word_count[$clog2(CTX_WORDS)-1:0];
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
          if (take_sample && replay.last) begin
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

        // Coast: jump the code and carrier NCOs by one block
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

      // Take the checkpoint for the next round's priming
      if (runs_q && !checkpoint_taken &&
          (slice_state == ST_STREAM || slice_state == ST_DRAIN) &&
          nco_pos == POS_W'(BLOCK_SAMPLES) - POS_W'(profile.tap_very_late)) begin
        checkpoint_taken <= 1'b1;
        checkpoint <= rep_state;
        prime_len_q <= profile.tap_very_late;
      end
      if (slice_state == ST_CLOSE && runs_q) begin
        checkpoint <= rep_state;
        prime_len_q <= '0;
        window_apply <= 1'b0;
        window_ovl_set <= 1'b0;
      end

      // Keep an apply that falls between the checkpoint and the block end
      if (checkpoint_taken && !window_apply && rep_state.apply &&
          (slice_state == ST_STREAM || slice_state == ST_DRAIN) &&
          nco_pos != POS_W'(BLOCK_SAMPLES) - POS_W'(profile.tap_very_late)) begin
        window_apply <= 1'b1;
        window_seq <= rep_state.seq;
        window_rate_int <= rep_state.rate_int;
        window_rate_rem <= rep_state.rate_rem;
        window_block_int <= rep_state.block_int;
        window_block_rem <= rep_state.block_rem;
        window_ovl_set <= shadow.kind == SH_UPDATE && shadow.ovl_set;
        window_ovl_index <= shadow.ovl_index;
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

  // Build or unpack the context
  always_comb begin
    rep_load_state  = ctx_in.code;
    corr_load_state = ctx_in.corr;
    if (start_q) begin
      rep_load_state = '0;
      rep_load_state.chip = shadow.code_chip;
      rep_load_state.frac = shadow.code_frac;
      rep_load_state.rate_int = shadow.code_rate_int;
      rep_load_state.rate_rem = shadow.code_rate_rem;
      rep_load_state.block_int = shadow.code_block_int;
      rep_load_state.block_rem = shadow.code_block_rem;
      rep_load_state.seq = shadow.seq;
      rep_load_state.ovl_index = shadow.ovl_index;
      corr_load_state = '0;
      corr_load_state.carr_fcw = shadow.carr_fcw;
      corr_load_state.lfsr = 32'h5EED_0000 + LFSR_W'(channel);
      corr_load_state.flags.start = 1'b1;
    end
  end

  assign rep_load  = slice_state == ST_LOAD;
  assign corr_load = slice_state == ST_LOAD;

  // Name the overlay index that a boundary of this round may set
  always_comb begin
    load_set = 1'b0;
    load_set_ovl = shadow.ovl_index;
    if (!start_q && ctx_in.window_apply) begin
      load_set = saved_ovl_set[round_q];
      load_set_ovl = saved_ovl_index[round_q];
    end else if (!start_q) begin
      load_set = shadow.kind == SH_UPDATE && shadow.ovl_set && shadow.seq != ctx_in.code.seq &&
          shadow.gen == ctx_in.gen;
    end
  end

  always_ff @(posedge clk) begin
    if (slice_state == ST_LOAD) begin
      gen_q <= start_q ? shadow.gen : ctx_in.gen;
    end
  end

  // Count NCO steps relative to the block start
  always_ff @(posedge clk) begin
    if (slice_state == ST_LOAD) begin
      nco_pos <= start_q ? -$signed(POS_W'(profile.tap_prompt)) :
          -$signed(POS_W'(ctx_in.prime_len));
    end else if (rep_step) begin
      nco_pos <= nco_pos + 1'b1;
    end
  end

  // Priming repeats the decisions of the round that saved the context, and a start applies nothing
  assign replay_mode = slice_state == ST_PRIME;

  // The first sample's carrier word was settled when the context was saved
  assign carrier_apply = rep_apply && rep_pos != '0;

  // Drive the replica steps
  assign rep_step = (slice_state == ST_PRIME && window_ready && nco_pos < 0) ||
      (take_sample && runs_q);
  assign rep_step_sample = slice_state == ST_STREAM;
  assign rep_step_bundle = 1'b1;
  assign rep_jump = slice_state == ST_WAIT_RUN && round.run && round.coast[SLICE_INDEX] && runs_q;
  assign corr_jump = slice_state == ST_JUMP && rep_jump_done;
  assign corr_end = slice_state == ST_CLOSE && runs_q;

  bbp_rep #(
      .SLICE_INDEX(SLICE_INDEX)
  ) u_rep (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .profile         (profile),
      .shadow          (shadow),
      .gen             (gen_q),
      .load            (rep_load),
      .load_state      (rep_load_state),
      .load_set        (load_set),
      .load_set_ovl    (load_set_ovl),
      .fetch_en        (fetch_en),
      .replay_mode     (replay_mode),
      .replay_apply    (ctx_in.window_apply && !start_q),
      .replay_seq      (ctx_in.window_seq),
      .replay_rate_int (ctx_in.window_rate_int),
      .replay_rate_rem (ctx_in.window_rate_rem),
      .replay_ovl_set  (saved_ovl_set[round_q]),
      .replay_ovl_index(saved_ovl_index[round_q]),
      .state           (rep_state),
      .window_ready    (window_ready),
      .step            (rep_step),
      .step_sample     (rep_step_sample),
      .step_bundle     (rep_step_bundle),
      .step_iq         (band_sample),
      .step_disc       (replay.discontinuity),
      .step_pos        (replay.pos),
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

  // Context RAM, eight channels of sixteen words
  always_comb begin
    ctx_out = '0;
    ctx_out.gen = gen_q;
    ctx_out.prime_len = prime_len_q;
    ctx_out.code = checkpoint;
    ctx_out.corr = corr_state;

    // An entry applied at the step of the next block's first sample sets that sample's carrier
    // word now, because the next round may present a newer entry.
    if (rep_state.apply) begin
      ctx_out.corr.carr_fcw = shadow.carr_fcw;
    end
    ctx_out.window_apply = window_apply;
    if (window_apply) begin
      ctx_out.code.block_int = window_block_int;
      ctx_out.code.block_rem = window_block_rem;
      ctx_out.window_seq = window_seq;
      ctx_out.window_rate_int = window_rate_int;
      ctx_out.window_rate_rem = window_rate_rem;
    end
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = {round_q, word_count[$clog2(CTX_WORDS)-1:0]};
    ram_wdata = ctx_out[word_count[$clog2(CTX_WORDS)-1:0]*CTX_WORD_W+:CTX_WORD_W];
    if (slice_state == ST_READ && word_count < ($clog2(CTX_WORDS) + 1)'(CTX_WORDS)) begin
      ram_en = 1'b1;
    end else if (slice_state == ST_SAVE) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
    end
  end

  bbp_ram_sp #(
      .DEPTH(CH_PER_SLICE * CTX_WORDS),
      .WIDTH(CTX_WORD_W)
  ) u_context (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (read_pending) begin
      ctx_in[read_word*CTX_WORD_W+:CTX_WORD_W] <= ram_rdata;
    end
  end

  // Keep the overlay index of a window apply beside the RAM, whose words are full
  always_ff @(posedge clk) begin
    if (slice_state == ST_SAVE && word_count == '0) begin
      saved_ovl_set[round_q]   <= window_apply && window_ovl_set;
      saved_ovl_index[round_q] <= window_ovl_index;
    end
  end

  // Form dumps from the correlators or from a coast
  always_comb begin
    dump_push = 1'b0;
    dump_entry.channel = channel;
    dump_entry.gen = gen_q;
    dump_entry.seq = rep_state.seq;
    dump_entry.epoch = rep_state.epoch;
    dump_entry.ovl_index = rep_state.ovl_index;
    dump_entry.boundary_time = block_base + TIME_W'(corr_dump_pos);
    dump_entry.flags = corr_dump_flags;
    dump_entry.sums = corr_dump_sums;
    if (corr_dump_valid) begin
      dump_push = 1'b1;
    end else if (slice_state == ST_CLOSE && runs_q && coast_boundary) begin
      dump_push = 1'b1;
      dump_entry.boundary_time = block_base;
      dump_entry.flags = corr_state.flags;
      dump_entry.flags.overrun = 1'b1;
      dump_entry.sums = '0;
    end
  end

  // Keep the two-entry dump buffer
  assign dump_pop = dump_count != '0 && dump.ready[SLICE_INDEX];
  assign dump_accept = dump_push && (dump_count != ($clog2(
      DUMP_DEPTH
  ) + 1)'(DUMP_DEPTH) || dump_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dump_wr_ptr <= '0;
      dump_rd_ptr <= '0;
      dump_count  <= '0;
      dump_drops  <= '0;
    end else begin
      if (dump_push && !dump_accept) begin
        dump_drops <= dump_drops + 1'b1;
      end
      if (dump_accept) begin
        dump_wr_ptr <= dump_wr_ptr + 1'b1;
      end
      if (dump_pop) begin
        dump_rd_ptr <= dump_rd_ptr + 1'b1;
      end
      dump_count <= dump_count + dump_accept - dump_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (dump_accept) begin
      dump_buffer[dump_wr_ptr] <= dump_entry;
    end
  end

  assign dump.valid[SLICE_INDEX] = dump_count != '0;
  assign dump.dump[SLICE_INDEX]  = dump_buffer[dump_rd_ptr];

  // Form snapshots
  always_comb begin
    snap_push = 1'b0;
    snap_entry = '0;
    snap_entry.channel = channel;
    if (corr_snap_valid) begin
      snap_push = 1'b1;
      snap_entry.gen = gen_q;
      snap_entry.active = 1'b1;
      if (code_taken) begin
        snap_entry.discontinuity = corr_snap_disc;
        snap_entry.carr_cycles = corr_snap_cycles;
        snap_entry.carr_frac = corr_snap_frac;
        snap_entry.carr_fcw = corr_snap_fcw;
        snap_entry.code_chip = snap_chip;
        snap_entry.code_frac = snap_code_frac;
        snap_entry.ovl_index = snap_ovl;
        snap_entry.epoch = snap_epoch;
      end else begin
        snap_entry.overrun = 1'b1;
      end
    end else if (slice_state == ST_CLOSE && latch_hit) begin
      snap_push = 1'b1;
      if (runs_q) begin
        snap_entry.gen = gen_q;
        snap_entry.active = 1'b1;
        snap_entry.overrun = 1'b1;
      end
    end else if (take_sample && !runs_q && latch_hit && replay.pos == latch_pos) begin
      snap_push = 1'b1;
    end
  end

  // Hold one snapshot until it is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_valid_q <= 1'b0;
      snap_drops   <= '0;
    end else begin
      if (snap_push) begin
        if (snap_valid_q && !latch.ready[SLICE_INDEX]) begin
          snap_drops <= snap_drops + 1'b1;
        end else begin
          snap_valid_q <= 1'b1;
        end
      end else if (latch.ready[SLICE_INDEX]) begin
        snap_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (snap_push && (!snap_valid_q || latch.ready[SLICE_INDEX])) begin
      snap_q <= snap_entry;
    end
  end

  assign latch.valid[SLICE_INDEX] = snap_valid_q;
  assign latch.snap[SLICE_INDEX]  = snap_q;

endmodule
