// Slice context store

module bbp_slice_context
  import bbp_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic        [          ROUND_W-1:0] round,
    input  logic        [           CHAN_W-1:0] channel,
    input  logic                                start,
    // The start block is not part of the context
    /* verilator lint_off UNUSEDSIGNAL */
    input  shadow_t                             shadow,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [            TAP_W-1:0] tap_very_late,
    input  logic                                runs,
    input  logic                                restore,
    input  logic                                load,
    input  logic                                stream,
    input  logic                                checkpoint_step,
    input  logic                                close,
    input  code_state_t                         rep_state,
    input  logic        [            OVL_W-1:0] rep_data_ovl,
    input  corr_state_t                         corr_state,
    input  logic                                read,
    input  logic                                save,
    input  logic        [$clog2(CTX_WORDS)-1:0] word,
    output logic                                read_pending,
    output logic        [            GEN_W-1:0] gen,
    output logic        [            TAP_W-1:0] prime_len,
    output code_state_t                         load_code,
    output logic        [            OVL_W-1:0] load_data_ovl,
    output corr_state_t                         load_corr,
    output logic                                load_set,
    output logic        [            OVL_W-1:0] load_set_ovl,
    output logic                                replay_apply,
    output logic        [            SEQ_W-1:0] replay_seq,
    output logic        [      CODE_FRAC_W-1:0] replay_rate_int,
    output logic        [       CODE_DIV_W-1:0] replay_rate_rem,
    output logic                                replay_ovl_set,
    output logic        [            OVL_W-1:0] replay_ovl_index
);

  localparam int unsigned WORD_W = $clog2(CTX_WORDS);
  localparam int unsigned CTX_ADDR_W = ROUND_W + WORD_W;
  localparam int unsigned CTX_BITS = CTX_WORDS * CTX_WORD_W;
  localparam int unsigned CODE_STATE_BITS = $bits(code_state_t);
  localparam int unsigned CORR_STATE_BITS = $bits(corr_state_t);
  localparam int unsigned WINDOW_BITS = 1 + SEQ_W + CODE_FRAC_W + CODE_DIV_W;
  localparam int unsigned CTX_USED = WINDOW_BITS + GEN_W + TAP_W + CODE_STATE_BITS + CORR_STATE_BITS;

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

  // Restored context
  // The spare bits above the context are never read
  /* verilator lint_off UNUSEDSIGNAL */
  context_t                       ctx_in;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           read_issued;
  logic        [      WORD_W-1:0] read_word;
  logic                           read_data_valid;
  logic        [      WORD_W-1:0] read_data_word;
  logic        [  CTX_WORD_W-1:0] read_data;
  logic                           saved_ovl_set       [CH_PER_SLICE];
  logic        [       OVL_W-1:0] saved_ovl_index     [CH_PER_SLICE];
  logic        [       OVL_W-1:0] saved_data_ovl      [CH_PER_SLICE];

  // Context to save
  context_t                       ctx_out;
  logic        [       GEN_W-1:0] gen_q;
  logic        [       TAP_W-1:0] prime_len_q;
  code_state_t                    checkpoint;
  logic        [       OVL_W-1:0] checkpoint_data_ovl;
  logic                           checkpoint_taken;
  logic                           window_apply;
  logic        [       SEQ_W-1:0] window_seq;
  logic        [ CODE_FRAC_W-1:0] window_rate_int;
  logic        [  CODE_DIV_W-1:0] window_rate_rem;
  logic        [CODE_BLOCK_W-1:0] window_block_int;
  logic        [  CODE_DIV_W-1:0] window_block_rem;
  logic                           window_ovl_set;
  logic        [       OVL_W-1:0] window_ovl_index;

  // Context RAM port
  logic                           ram_en;
  logic                           ram_we;
  logic        [  CTX_ADDR_W-1:0] ram_addr;
  logic        [  CTX_WORD_W-1:0] ram_wdata;
  logic        [  CTX_WORD_W-1:0] ram_rdata;

  // Take the checkpoint and any window apply of this round
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checkpoint_taken <= 1'b0;
      window_apply <= 1'b0;
    end else begin
      if (restore) begin
        checkpoint_taken <= 1'b0;
        window_apply <= 1'b0;
        window_ovl_set <= 1'b0;
      end

      // Take the checkpoint for the next round's priming
      if (runs && !checkpoint_taken && stream && checkpoint_step) begin
        checkpoint_taken <= 1'b1;
        checkpoint <= rep_state;
        checkpoint_data_ovl <= rep_data_ovl;
        prime_len_q <= tap_very_late;
      end
      if (close && runs) begin
        checkpoint <= rep_state;
        checkpoint_data_ovl <= rep_data_ovl;
        prime_len_q <= '0;
        window_apply <= 1'b0;
        window_ovl_set <= 1'b0;
      end

      // Keep an apply that falls between the checkpoint and the block end
      if (checkpoint_taken && !window_apply && rep_state.apply && stream && !checkpoint_step) begin
        window_apply <= 1'b1;
        window_seq <= rep_state.seq;
        window_rate_int <= rep_state.rate_int;
        window_rate_rem <= rep_state.rate_rem;
        window_block_int <= rep_state.block_int;
        window_block_rem <= rep_state.block_rem;
        window_ovl_set <= shadow.kind == SH_UPDATE && shadow.ovl_set;
        window_ovl_index <= shadow.ovl_index;
      end
    end
  end

  // Unpack the context, or build it from the shadow entry at a start
  always_comb begin
    load_code = ctx_in.code;
    load_corr = ctx_in.corr;
    if (start) begin
      load_code = '0;
      load_code.chip = shadow.code_chip;
      load_code.frac = shadow.code_frac;
      load_code.rate_int = shadow.code_rate_int;
      load_code.rate_rem = shadow.code_rate_rem;
      load_code.block_int = shadow.code_block_int;
      load_code.block_rem = shadow.code_block_rem;
      load_code.seq = shadow.seq;
      load_code.ovl_index = shadow.ovl_index;
      load_corr = '0;
      load_corr.carr_fcw = shadow.carr_fcw;
      // Seed the noise sequence from the channel number
      load_corr.lfsr = 32'h5EED_0000 + LFSR_W'(channel);
      load_corr.flags.start = 1'b1;
    end
  end

  // Keep the channel generation
  always_ff @(posedge clk) begin
    if (load) begin
      gen_q <= start ? shadow.gen : ctx_in.gen;
    end
  end

  assign gen = gen_q;
  assign prime_len = ctx_in.prime_len;
  assign load_data_ovl = saved_data_ovl[round];

  // Name the overlay index that a boundary of this round may set
  always_comb begin
    load_set = 1'b0;
    load_set_ovl = shadow.ovl_index;
    if (!start && ctx_in.window_apply) begin
      load_set = saved_ovl_set[round];
      load_set_ovl = saved_ovl_index[round];
    end else if (!start) begin
      load_set = shadow.kind == SH_UPDATE && shadow.ovl_set && shadow.seq != ctx_in.code.seq &&
          shadow.gen == ctx_in.gen;
    end
  end

  // Replay the window apply of the round that saved the context
  assign replay_apply = ctx_in.window_apply && !start;
  assign replay_seq = ctx_in.window_seq;
  assign replay_rate_int = ctx_in.window_rate_int;
  assign replay_rate_rem = ctx_in.window_rate_rem;
  assign replay_ovl_set = saved_ovl_set[round];
  assign replay_ovl_index = saved_ovl_index[round];

  // Pack the context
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
  end

  // Access the context RAM one word per cycle
  assign ram_en = read || save;
  assign ram_we = save;
  assign ram_addr = {round, word};
  assign ram_wdata = ctx_out[word*CTX_WORD_W+:CTX_WORD_W];

  bbp_ram_sp #(
      .DEPTH(CH_PER_SLICE * CTX_WORDS),
      .WIDTH(CTX_WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Collect the words read for the restore
  // The RAM output is registered before it is placed in the context, because the macro's read
  // delay leaves too little of the cycle for the word select behind it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_issued <= 1'b0;
      read_data_valid <= 1'b0;
    end else begin
      read_issued <= read;
      read_data_valid <= read_issued;
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      read_word <= word;
    end
    if (read_issued) begin
      read_data_word <= read_word;
      read_data <= ram_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (read_data_valid) begin
      ctx_in[read_data_word*CTX_WORD_W+:CTX_WORD_W] <= read_data;
    end
  end

  assign read_pending = read_issued || read_data_valid;

  // Keep the window overlay and data indices beside the RAM
  // The context words have no room left for them.
  always_ff @(posedge clk) begin
    if (save && word == '0) begin
      saved_ovl_set[round]   <= window_apply && window_ovl_set;
      saved_ovl_index[round] <= window_ovl_index;
      saved_data_ovl[round]  <= checkpoint_data_ovl;
    end
  end

endmodule
