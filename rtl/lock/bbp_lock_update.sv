// Lock engine update pipeline

module bbp_lock_update
  import bbp_pkg::*;
  import bbp_lock_pkg::*;
#(
    parameter  int unsigned NUM_SLICES = 16,
    localparam int unsigned NUM_CH     = NUM_SLICES * CH_PER_SLICE,
    localparam int unsigned CH_IDX_W   = $clog2(NUM_CH)
) (
    input logic            clk,
    input logic            rst_n,
          bbp_lock_if.lock lock,

    output logic                       accept,
    output lock_state_e                state,
    output logic        [CH_IDX_W-1:0] channel,

    // synchronization settings
    input sync_cfg_t              cfg,
    input logic      [NUM_CH-1:0] bit_en,
    input logic      [NUM_CH-1:0] sym_en,

    bbp_lock_est_if.update estimate,

    // results write
    output logic       pair_we,
    output lock_pair_t pair_wdata
);

  localparam int unsigned CHAN_STATE_W = $bits(lock_chan_t);
  localparam int unsigned SYNC_W = $bits(sync_state_t);

  // Latched update
  logic        [     CH_IDX_W-1:0] in_channel;
  logic        [       TIME_W-1:0] in_time;
  logic                            in_late;
  logic        [      EPOCH_W-1:0] in_epoch;
  logic        [        OVL_W-1:0] in_ovl_index;
  logic                            in_sign_p;
  logic                            in_sign_dp;
  logic                            in_bit_en;
  logic                            in_sym_en;

  lock_state_e                     state_next;
  logic                            ready_q;
  lock_tally_t                     tally;
  lock_tally_t                     next;

  // RAM ports
  logic                            state_en;
  logic                            state_we;
  lock_chan_t                      state_wdata;
  logic        [ CHAN_STATE_W-1:0] state_rdata;
  lock_chan_t                      state_loaded;
  logic        [       SYNC_W-1:0] sync_rdata;
  sync_state_t                     sync_wdata;

  // Synchronization
  sync_state_t                     sync_state;
  logic                            sync_bit_sync;
  logic        [SYNC_OFFSET_W-1:0] sync_bit_offset;
  logic                            sync_sym_lock;
  logic        [SYNC_OFFSET_W-1:0] sync_sym_offset;
  logic        [      EPOCH_W-1:0] sync_sym_epoch;
  logic        [        OVL_W-1:0] sync_sym_index;
  logic                            sync_done;
  logic                            sync_ready;

  assign accept = lock.valid && ready_q;
  assign lock.ready = ready_q;
  assign channel = in_channel;

  // Latch the update
  always_ff @(posedge clk) begin
    if (accept) begin
      in_channel <= CH_IDX_W'(lock.channel);
      in_time <= lock.boundary_time;
      in_late <= lock.late;
      in_epoch <= lock.epoch;
      in_ovl_index <= lock.ovl_index;
      in_sign_p <= lock.sign_p;
      in_sign_dp <= lock.sign_dp;
      in_bit_en <= bit_en[CH_IDX_W'(lock.channel)];
      in_sym_en <= sym_en[CH_IDX_W'(lock.channel)];
    end
  end

  // Sequence an update
  always_comb begin
    unique case (state)
      L_IDLE: begin
        state_next = L_IDLE;
        if (accept) begin
          state_next = lock.clear ? L_CLEAR : L_LOAD;
        end
      end
      L_CLEAR: state_next = L_IDLE;
      L_LOAD: state_next = L_DIFF;
      L_DIFF: state_next = L_SHIFT;
      L_SHIFT: state_next = L_AVERAGE;
      L_AVERAGE: state_next = L_MAX;
      L_MAX: state_next = L_NORM;
      L_NORM: state_next = L_SCALE;
      L_SCALE: state_next = L_MUL_NOISE;
      L_MUL_NOISE: state_next = L_MUL_PROMPT;
      L_MUL_PROMPT: state_next = L_NOISE_RMS;
      L_NOISE_RMS: state_next = L_POWER_PROMPT;
      L_POWER_PROMPT: state_next = L_MUL_WAIT;
      L_MUL_WAIT: state_next = L_POWER_NOISE;
      L_POWER_NOISE: state_next = L_POWER_DIFF;
      L_POWER_DIFF: state_next = L_LOG_EXP;
      L_LOG_EXP: state_next = L_LOG_TABLE;
      L_LOG_TABLE: state_next = L_SNR;
      L_SNR: state_next = L_MUL_SNR;
      L_MUL_SNR: state_next = L_SNR_WAIT;
      L_SNR_WAIT: state_next = L_OFFSET;
      L_OFFSET: state_next = L_DECIDE;
      L_DECIDE: state_next = L_WRITE;
      L_WRITE: state_next = L_IDLE;
      default: state_next = L_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= L_IDLE;
    end else begin
      state <= state_next;
    end
  end

  // Raise ready with the return to idle. The reset clears it rather than gating it, to keep the
  // port off every input path. The loop engine is reset on the same edge, so nothing is taken.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= (state_next == L_IDLE);
    end
  end

  // Hold the counters and newest result while the estimator runs
  always_ff @(posedge clk) begin
    if (state == L_LOAD) begin
      tally <= state_loaded.tally;
    end
  end

  assign estimate.loaded = state_loaded.average;
  assign estimate.loaded_valid = state_loaded.tally.newest.valid;
  assign estimate.was_locked = tally.newest.valid && tally.newest.state.phase_lock;

  // Write the channel state and results
  always_comb begin
    next = tally;
    next.updates = tally.updates + 1'b1;
    next.lates = tally.lates + 8'(in_late);
    next.slips = tally.slips + 8'(estimate.slip_now);
    next.newest.valid = 1'b1;
    next.newest.state.cn0 = estimate.cn0;
    next.newest.state.pli = estimate.pli;
    next.newest.state.phase_lock = estimate.phase_lock;
    next.newest.state.code_lock = estimate.code_lock;
    next.newest.state.bit_sync = sync_bit_sync;
    next.newest.state.bit_offset = sync_bit_offset;
    next.newest.state.sym_lock = sync_sym_lock;
    next.newest.state.sym_offset = sync_sym_offset;
    next.sym_epoch = sync_sym_epoch;
    next.sym_index = sync_sym_index;
    next.newest.slips = next.slips;
    next.newest.state.slip = estimate.slip_now;
    next.newest.state.boundary_time = in_time;
    state_wdata.average = estimate.average;
    state_wdata.tally = next;
    if (state == L_CLEAR) begin
      state_wdata = '0;
    end
    pair_wdata.tally = state_wdata.tally;
    pair_wdata.older = (state == L_CLEAR) ? '0 : tally.newest;
  end

  // Read on accept and write once the update is done
  assign state_en = (accept && !lock.clear) || (state == L_WRITE) || (state == L_CLEAR);
  assign state_we = (state == L_WRITE) || (state == L_CLEAR);
  assign pair_we  = state_we;

  bbp_ram_sp #(
      .DEPTH(NUM_CH),
      .WIDTH(CHAN_STATE_W)
  ) u_state (
      .clk  (clk),
      .en   (state_en),
      .we   (state_we),
      .addr (accept ? CH_IDX_W'(lock.channel) : in_channel),
      .wdata(state_wdata),
      .rdata(state_rdata)
  );

  assign state_loaded = lock_chan_t'(state_rdata);

  // Keep the synchronization state beside the channel state
  assign sync_wdata   = (state == L_CLEAR) ? '0 : sync_state;

  bbp_ram_sp #(
      .DEPTH(NUM_CH),
      .WIDTH(SYNC_W)
  ) u_sync (
      .clk  (clk),
      .en   (state_en),
      .we   (state_we),
      .addr (accept ? CH_IDX_W'(lock.channel) : in_channel),
      .wdata(sync_wdata),
      .rdata(sync_rdata)
  );

  // Run bit and symbol synchronization beside the estimator
  bbp_lock_sync u_sync_path (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (state == L_LOAD),
      .state_in     (sync_state_t'(sync_rdata)),
      .cfg          (cfg),
      .bit_en       (in_bit_en),
      .sym_en       (in_sym_en),
      .epoch        (in_epoch),
      .ovl_index    (in_ovl_index),
      .sign_p       (in_sign_p),
      .sign_dp      (in_sign_dp),
      .bit_sync_in  (state_loaded.tally.newest.state.bit_sync),
      .bit_offset_in(state_loaded.tally.newest.state.bit_offset),
      .sym_lock_in  (state_loaded.tally.newest.state.sym_lock),
      .sym_offset_in(state_loaded.tally.newest.state.sym_offset),
      .sym_epoch_in (state_loaded.tally.sym_epoch),
      .sym_index_in (state_loaded.tally.sym_index),
      .state_out    (sync_state),
      .bit_sync     (sync_bit_sync),
      .bit_offset   (sync_bit_offset),
      .sym_lock     (sync_sym_lock),
      .sym_offset   (sync_sym_offset),
      .sym_epoch    (sync_sym_epoch),
      .sym_index    (sync_sym_index),
      .done         (sync_done)
  );

  // Note when the synchronization results are in place for the write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_ready <= 1'b0;
    end else if (state == L_LOAD) begin
      sync_ready <= 1'b0;
    end else if (sync_done) begin
      sync_ready <= 1'b1;
    end
  end

endmodule
