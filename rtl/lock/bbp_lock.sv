// Lock engine

module bbp_lock
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16
) (
    input logic              clk,
    input logic              rst_n,
          bbp_regbus_if.unit regs,
          bbp_lock_if.lock   lock,
          bbp_lockq_if.lock  query
);

  localparam int unsigned NUM_CH = NUM_SLICES * CH_PER_SLICE;
  localparam int unsigned CH_IDX_W = $clog2(NUM_CH);
  localparam int unsigned AVG_W = LOOP_MAG_W + 4;
  localparam int unsigned AVG_PH_W = LOOP_PHASE_W + 5;
  localparam int unsigned MUL_W = 18;
  localparam int unsigned POWER_W = 2 * MUL_W;
  localparam int unsigned LOG_W = 16;
  localparam int unsigned EXP_W = 6;
  localparam logic [MUL_W-1:0] NOISE_RMS_Q14 = 18'd18487;
  localparam logic [MUL_W-1:0] DB_PER_OCTAVE = 18'd771;

  typedef struct packed {
    logic        valid;
    logic [7:0]  slips;
    lock_state_t state;
  } lock_result_t;

  typedef struct packed {
    logic [AVG_W-1:0]    avg_prompt;
    logic [AVG_W-1:0]    avg_noise;
    logic [AVG_PH_W-1:0] avg_phase;
    logic [15:0]         updates;
    logic [7:0]          lates;
    logic [7:0]          slips;
    logic [EPOCH_W-1:0]  sym_epoch;
    logic [OVL_W-1:0]    sym_index;
    lock_result_t        newest;
  } lock_chan_t;

  typedef struct packed {
    logic [15:0]        updates;
    logic [7:0]         lates;
    logic [7:0]         slips;
    logic [EPOCH_W-1:0] sym_epoch;
    logic [OVL_W-1:0]   sym_index;
    lock_result_t       newer;
    lock_result_t       older;
  } lock_pair_t;

  localparam int unsigned CHAN_STATE_W = $bits(lock_chan_t);
  localparam int unsigned PAIR_W = $bits(lock_pair_t);
  localparam int unsigned SYNC_W = $bits(sync_state_t);
  localparam int unsigned CFG_W = $bits(sync_cfg_t);

  typedef enum logic [4:0] {
    L_IDLE,
    L_CLEAR,
    L_LOAD,
    L_DIFF,
    L_SHIFT,
    L_AVERAGE,
    L_MAX,
    L_NORM,
    L_SCALE,
    L_MUL_NOISE,
    L_MUL_PROMPT,
    L_NOISE_RMS,
    L_POWER_PROMPT,
    L_MUL_WAIT,
    L_POWER_NOISE,
    L_POWER_DIFF,
    L_LOG_EXP,
    L_LOG_TABLE,
    L_SNR,
    L_MUL_SNR,
    L_SNR_WAIT,
    L_OFFSET,
    L_DECIDE,
    L_WRITE
  } lock_state_e;

  typedef enum logic [2:0] {
    B_IDLE,
    B_DECODE,
    B_READ,
    B_DATA,
    B_ACK
  } bus_state_e;

  lock_state_e                          state;
  bus_state_e                           bus_state;

  // Latched update
  logic        [     CH_IDX_W-1:0]      in_channel;
  logic        [       TIME_W-1:0]      in_time;
  logic signed [ LOOP_PHASE_W-1:0]      in_phase;
  logic signed [ LOOP_PHASE_W-1:0]      in_dphase;
  logic                                 in_dphase_valid;
  logic        [   LOOP_MAG_W-1:0]      in_mag_prompt;
  logic        [   LOOP_MAG_W-1:0]      in_mag_noise;
  logic                                 in_late;
  logic        [              3:0]      in_avg_shift;
  logic signed [        CN0_W-1:0]      in_cn0_offset;
  logic        [        CN0_W-1:0]      in_cn0_threshold;
  logic        [        PLI_W-1:0]      in_pli_threshold;
  logic        [ LOOP_PHASE_W-1:0]      in_slip_threshold;
  logic        [      EPOCH_W-1:0]      in_epoch;
  logic        [        OVL_W-1:0]      in_ovl_index;
  logic                                 in_sign_p;
  logic                                 in_sign_dp;
  logic                                 in_bit_en;
  logic                                 in_sym_en;

  lock_chan_t                           chan;
  logic                                 first;
  logic signed [          AVG_W:0]      diff_prompt;
  logic signed [          AVG_W:0]      diff_noise;
  logic signed [       AVG_PH_W:0]      diff_phase;
  logic        [        AVG_W-1:0]      peak;
  logic        [        EXP_W-1:0]      norm_shift;
  logic        [        MUL_W-1:0]      amp_prompt;
  logic        [        MUL_W-1:0]      amp_noise;
  logic signed [        MUL_W-1:0]      mul_x;
  logic signed [        MUL_W-1:0]      mul_y;
  logic signed [      POWER_W-1:0]      product;
  logic        [      POWER_W-1:0]      power_prompt;
  logic        [      POWER_W-1:0]      power_noise;
  logic signed [        POWER_W:0]      power_diff;
  logic        [        EXP_W-1:0]      exp_diff;
  logic        [        EXP_W-1:0]      exp_noise;
  logic signed [        LOG_W-1:0]      log_diff;
  logic signed [        LOG_W-1:0]      log_noise;
  logic signed [        LOG_W-1:0]      snr;
  logic signed [        POWER_W:0]      cn0_wide;
  logic        [        CN0_W-1:0]      cn0;
  logic        [        PLI_W-1:0]      pli;
  logic                                 phase_lock;
  logic                                 code_lock;
  logic                                 slip_now;
  logic        [   LOOP_PHASE_W:0]      abs_phase;
  logic        [   LOOP_PHASE_W:0]      abs_dphase;

  logic        [       NUM_CH-1:0]      started;
  logic        [       NUM_CH-1:0][7:0] reported_slips;
  logic        [              7:0]      answer_slips;

  // RAM ports
  logic                                 state_en;
  logic                                 state_we;
  lock_chan_t                           state_wdata;
  logic        [ CHAN_STATE_W-1:0]      state_rdata;
  lock_chan_t                           state_loaded;
  logic                                 pair_we;
  lock_pair_t                           pair_wdata;
  logic                                 pair_re;
  logic        [     CH_IDX_W-1:0]      pair_raddr;
  logic        [       PAIR_W-1:0]      pair_rdata;
  lock_pair_t                           pair;
  logic        [       SYNC_W-1:0]      sync_rdata;
  sync_state_t                          sync_wdata;
  logic                                 cfg_re;
  logic        [     CH_IDX_W-1:0]      cfg_raddr;
  logic        [        CFG_W-1:0]      cfg_rdata;
  logic                                 cfg_we;
  sync_cfg_t                            cfg_wdata;
  sync_cfg_t                            cfg;

  // Synchronization
  logic        [       NUM_CH-1:0]      bit_en;
  logic        [       NUM_CH-1:0]      sym_en;
  sync_state_t                          sync_state;
  logic                                 sync_bit_sync;
  logic        [SYNC_OFFSET_W-1:0]      sync_bit_offset;
  logic                                 sync_sym_lock;
  logic        [SYNC_OFFSET_W-1:0]      sync_sym_offset;
  logic        [      EPOCH_W-1:0]      sync_sym_epoch;
  logic        [        OVL_W-1:0]      sync_sym_index;
  logic                                 sync_done;
  logic                                 sync_ready;

  // Drained block hand-over
  logic                                 done_in_valid;
  logic        [  BLOCK_NUM_W-1:0]      done_in_block;
  logic                                 done_arrive;
  logic                                 done_busy;
  logic                                 done_finish;
  logic                                 done_held;
  logic        [  BLOCK_NUM_W-1:0]      done_held_block;

  // Query
  logic                                 query_read;
  logic                                 query_compare;
  logic        [     CH_IDX_W-1:0]      query_channel;
  logic                                 query_accept;
  logic                                 query_pick_valid;
  lock_state_t                          query_pick;
  logic        [              7:0]      query_pick_slips;
  logic        [       TIME_W-1:0]      query_time;

  // Register bus
  logic        [   REG_ADDR_W-1:2]      bus_addr;
  logic                                 bus_we;
  logic        [              3:0]      bus_wstrb;
  logic        [   REG_DATA_W-1:0]      bus_wdata;
  logic                                 bus_status;
  logic                                 bus_setting;
  logic                                 bus_read_go;
  logic                                 bus_err;
  logic        [       CHAN_W-1:0]      bus_channel;
  logic        [     CH_IDX_W-1:0]      bus_index;
  logic        [             31:0]      time_high;
  logic        [              8:2]      bus_offset;
  logic                                 bus_hit;

  logic                                 accept;

  function automatic logic [EXP_W-1:0] bit_length(input logic [AVG_W-1:0] value);
    logic [EXP_W-1:0] length;
    length = '0;
    for (int index = 0; index < AVG_W; index++) begin
      if (value[index]) begin
        length = EXP_W'(index + 1);
      end
    end
    return length;
  endfunction

  function automatic logic [7:0] log_fraction(input logic [4:0] index);
    unique case (index)
      5'd0: return 8'd0;
      5'd1: return 8'd11;
      5'd2: return 8'd22;
      5'd3: return 8'd33;
      5'd4: return 8'd44;
      5'd5: return 8'd54;
      5'd6: return 8'd63;
      5'd7: return 8'd73;
      5'd8: return 8'd82;
      5'd9: return 8'd92;
      5'd10: return 8'd100;
      5'd11: return 8'd109;
      5'd12: return 8'd118;
      5'd13: return 8'd126;
      5'd14: return 8'd134;
      5'd15: return 8'd142;
      5'd16: return 8'd150;
      5'd17: return 8'd157;
      5'd18: return 8'd165;
      5'd19: return 8'd172;
      5'd20: return 8'd179;
      5'd21: return 8'd186;
      5'd22: return 8'd193;
      5'd23: return 8'd200;
      5'd24: return 8'd207;
      5'd25: return 8'd213;
      5'd26: return 8'd220;
      5'd27: return 8'd226;
      5'd28: return 8'd232;
      5'd29: return 8'd238;
      5'd30: return 8'd244;
      default: return 8'd250;
    endcase
  endfunction

  // Take the log of a positive power with its leading-one position
  function automatic logic signed [LOG_W-1:0] log2_q8(input logic [POWER_W-1:0] value,
                                                      input logic [EXP_W-1:0] exponent);
    logic [4:0] aligned;
    if (exponent >= EXP_W'(5)) begin
      aligned = 5'(value >> (exponent - EXP_W'(5)));
    end else begin
      aligned = 5'(value << (EXP_W'(5) - exponent));
    end
    return LOG_W'({exponent, 8'd0}) + LOG_W'(log_fraction(aligned[4:0]));
  endfunction

  assign accept = lock.valid && lock.ready;
  assign lock.ready = rst_n && (state == L_IDLE);

  // Latch the update
  always_ff @(posedge clk) begin
    if (accept) begin
      in_channel <= CH_IDX_W'(lock.channel);
      in_time <= lock.boundary_time;
      in_phase <= lock.phase;
      in_dphase <= lock.dphase;
      in_dphase_valid <= lock.dphase_valid;
      in_mag_prompt <= lock.mag_prompt;
      in_mag_noise <= lock.mag_noise;
      in_late <= lock.late;
      in_avg_shift <= lock.avg_shift;
      in_cn0_offset <= lock.cn0_offset;
      in_cn0_threshold <= lock.cn0_threshold;
      in_pli_threshold <= lock.pli_threshold;
      in_slip_threshold <= lock.slip_threshold;
      in_epoch <= lock.epoch;
      in_ovl_index <= lock.ovl_index;
      in_sign_p <= lock.sign_p;
      in_sign_dp <= lock.sign_dp;
      in_bit_en <= bit_en[CH_IDX_W'(lock.channel)];
      in_sym_en <= sym_en[CH_IDX_W'(lock.channel)];
    end
  end

  // Sequence an update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= L_IDLE;
    end else begin
      unique case (state)
        L_IDLE: begin
          if (accept) begin
            state <= lock.clear ? L_CLEAR : L_LOAD;
          end
        end
        L_CLEAR: state <= L_IDLE;
        L_LOAD: state <= L_DIFF;
        L_DIFF: state <= L_SHIFT;
        L_SHIFT: state <= L_AVERAGE;
        L_AVERAGE: state <= L_MAX;
        L_MAX: state <= L_NORM;
        L_NORM: state <= L_SCALE;
        L_SCALE: state <= L_MUL_NOISE;
        L_MUL_NOISE: state <= L_MUL_PROMPT;
        L_MUL_PROMPT: state <= L_NOISE_RMS;
        L_NOISE_RMS: state <= L_POWER_PROMPT;
        L_POWER_PROMPT: state <= L_MUL_WAIT;
        L_MUL_WAIT: state <= L_POWER_NOISE;
        L_POWER_NOISE: state <= L_POWER_DIFF;
        L_POWER_DIFF: state <= L_LOG_EXP;
        L_LOG_EXP: state <= L_LOG_TABLE;
        L_LOG_TABLE: state <= L_SNR;
        L_SNR: state <= L_MUL_SNR;
        L_MUL_SNR: state <= L_SNR_WAIT;
        L_SNR_WAIT: state <= L_OFFSET;
        L_OFFSET: state <= L_DECIDE;
        L_DECIDE: state <= L_WRITE;
        L_WRITE: state <= L_IDLE;
        default: state <= L_IDLE;
      endcase
    end
  end

  // Multiply, one product per cycle
  always_ff @(posedge clk) begin
    product <= mul_x * mul_y;
  end

  always_ff @(posedge clk) begin
    mul_x <= '0;
    mul_y <= '0;
    unique case (state)
      L_MUL_NOISE: begin
        mul_x <= $signed(amp_noise);
        mul_y <= $signed(NOISE_RMS_Q14);
      end
      L_MUL_PROMPT: begin
        mul_x <= $signed(amp_prompt);
        mul_y <= $signed(amp_prompt);
      end
      L_POWER_PROMPT: begin
        mul_x <= $signed(amp_noise);
        mul_y <= $signed(amp_noise);
      end
      L_MUL_SNR: begin
        mul_x <= MUL_W'(snr);
        mul_y <= $signed(DB_PER_OCTAVE);
      end
      default: ;
    endcase
  end

  assign abs_phase = in_phase[LOOP_PHASE_W-1] ? (LOOP_PHASE_W + 1)'(-in_phase) :
      (LOOP_PHASE_W + 1)'(in_phase);
  assign abs_dphase = in_dphase[LOOP_PHASE_W-1] ? (LOOP_PHASE_W + 1)'(-in_dphase) :
      (LOOP_PHASE_W + 1)'(in_dphase);

  // Run the estimator datapath
  always_ff @(posedge clk) begin
    unique case (state)
      L_LOAD: begin
        chan  <= state_loaded;
        first <= !state_loaded.newest.valid;
      end
      L_DIFF: begin
        diff_prompt <= $signed({1'b0, in_mag_prompt, 4'd0}) - $signed({1'b0, chan.avg_prompt});
        diff_noise  <= $signed({1'b0, in_mag_noise, 4'd0}) - $signed({1'b0, chan.avg_noise});
        diff_phase  <= $signed({1'b0, abs_phase, 4'd0}) - $signed({1'b0, chan.avg_phase});
      end
      L_SHIFT: begin
        diff_prompt <= diff_prompt >>> in_avg_shift;
        diff_noise  <= diff_noise >>> in_avg_shift;
        diff_phase  <= diff_phase >>> in_avg_shift;
      end
      L_AVERAGE: begin
        if (first) begin
          chan.avg_prompt <= {in_mag_prompt, 4'd0};
          chan.avg_noise  <= {in_mag_noise, 4'd0};
          chan.avg_phase  <= {abs_phase, 4'd0};
        end else begin
          chan.avg_prompt <= chan.avg_prompt + AVG_W'(diff_prompt);
          chan.avg_noise  <= chan.avg_noise + AVG_W'(diff_noise);
          chan.avg_phase  <= chan.avg_phase + AVG_PH_W'(diff_phase);
        end
      end
      L_MAX: peak <= (chan.avg_prompt > chan.avg_noise) ? chan.avg_prompt : chan.avg_noise;
      L_NORM: begin
        norm_shift <= (bit_length(peak) > EXP_W'(16)) ? bit_length(peak) - EXP_W'(16) : '0;
      end
      L_SCALE: begin
        amp_prompt <= MUL_W'(chan.avg_prompt >> norm_shift);
        amp_noise  <= MUL_W'(chan.avg_noise >> norm_shift);
      end
      L_NOISE_RMS: amp_noise <= MUL_W'(product >>> 14);
      L_POWER_PROMPT: power_prompt <= POWER_W'(product);
      L_POWER_NOISE: power_noise <= POWER_W'(product);
      L_POWER_DIFF: power_diff <= $signed({1'b0, power_prompt}) - $signed({1'b0, power_noise});
      L_LOG_EXP: begin
        exp_diff  <= bit_length(AVG_W'(power_diff[POWER_W-1:0])) - 1'b1;
        exp_noise <= bit_length(AVG_W'(power_noise)) - 1'b1;
      end
      L_LOG_TABLE: begin
        log_diff  <= log2_q8(power_diff[POWER_W-1:0], exp_diff);
        log_noise <= log2_q8(power_noise, exp_noise);
      end
      L_SNR: snr <= log_diff - log_noise;
      L_OFFSET: cn0_wide <= (POWER_W + 1)'(product >>> 8) + (POWER_W + 1)'(in_cn0_offset);
      L_DECIDE: begin
        if (power_diff <= 0) begin
          cn0 <= '0;
        end else if (power_noise == '0) begin
          cn0 <= '1;
        end else if (cn0_wide < 0) begin
          cn0 <= '0;
        end else if (cn0_wide > (POWER_W + 1)'(65535)) begin
          cn0 <= '1;
        end else begin
          cn0 <= CN0_W'(cn0_wide);
        end
        pli <= (chan.avg_phase[AVG_PH_W-1:4] > (AVG_PH_W - 4)'(32767)) ? PLI_W'(32767) :
            PLI_W'(chan.avg_phase[AVG_PH_W-1:4]);
      end
      default: ;
    endcase
  end

  // Decide the lock flags of this update
  always_comb begin
    phase_lock = pli < in_pli_threshold;
    code_lock = cn0 >= in_cn0_threshold;
    slip_now = chan.newest.valid && chan.newest.state.phase_lock &&
        (!phase_lock || (in_dphase_valid && (abs_dphase > (LOOP_PHASE_W + 1)'(in_slip_threshold))));
  end

  // Write the channel state and results
  always_comb begin
    state_wdata = chan;
    state_wdata.updates = chan.updates + 1'b1;
    state_wdata.lates = chan.lates + 8'(in_late);
    state_wdata.slips = chan.slips + 8'(slip_now);
    state_wdata.newest.valid = 1'b1;
    state_wdata.newest.state.cn0 = cn0;
    state_wdata.newest.state.pli = pli;
    state_wdata.newest.state.phase_lock = phase_lock;
    state_wdata.newest.state.code_lock = code_lock;
    state_wdata.newest.state.bit_sync = sync_bit_sync;
    state_wdata.newest.state.bit_offset = sync_bit_offset;
    state_wdata.newest.state.sym_lock = sync_sym_lock;
    state_wdata.newest.state.sym_offset = sync_sym_offset;
    state_wdata.sym_epoch = sync_sym_epoch;
    state_wdata.sym_index = sync_sym_index;
    state_wdata.newest.slips = state_wdata.slips;
    state_wdata.newest.state.slip = slip_now;
    state_wdata.newest.state.boundary_time = in_time;
    if (state == L_CLEAR) begin
      state_wdata = '0;
    end
    pair_wdata.updates = state_wdata.updates;
    pair_wdata.lates = state_wdata.lates;
    pair_wdata.slips = state_wdata.slips;
    pair_wdata.sym_epoch = state_wdata.sym_epoch;
    pair_wdata.sym_index = state_wdata.sym_index;
    pair_wdata.newer = state_wdata.newest;
    pair_wdata.older = (state == L_CLEAR) ? '0 : chan.newest;
  end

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

  bbp_ram_1r1w #(
      .DEPTH(NUM_CH),
      .WIDTH(PAIR_W)
  ) u_results (
      .clk  (clk),
      .we   (pair_we),
      .waddr(in_channel),
      .wdata(pair_wdata),
      .wmask('1),
      .re   (pair_re),
      .raddr(pair_raddr),
      .rdata(pair_rdata)
  );

  assign pair = lock_pair_t'(pair_rdata);
  assign state_loaded = lock_chan_t'(state_rdata);

  // Keep the synchronization state beside the channel state
  assign sync_wdata = (state == L_CLEAR) ? '0 : sync_state;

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

  // Read the settings with the state, and between updates for the bus
  assign cfg_re = accept || bus_read_go;
  assign cfg_raddr = accept ? CH_IDX_W'(lock.channel) : bus_index;
  assign cfg = sync_cfg_t'(cfg_rdata);

  bbp_ram_1r1w #(
      .DEPTH(NUM_CH),
      .WIDTH(CFG_W)
  ) u_settings (
      .clk  (clk),
      .we   (cfg_we),
      .waddr(bus_index),
      .wdata(cfg_wdata),
      .wmask('1),
      .re   (cfg_re),
      .raddr(cfg_raddr),
      .rdata(cfg_rdata)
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
      .bit_sync_in  (state_loaded.newest.state.bit_sync),
      .bit_offset_in(state_loaded.newest.state.bit_offset),
      .sym_lock_in  (state_loaded.newest.state.sym_lock),
      .sym_offset_in(state_loaded.newest.state.sym_offset),
      .sym_epoch_in (state_loaded.sym_epoch),
      .sym_index_in (state_loaded.sym_index),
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

  // Pick the newest result at or before the latch time
  always_comb begin
    query_pick_valid = 1'b0;
    query_pick = pair.older.state;
    query_pick_slips = pair.older.slips;
    if (started[query_channel]) begin
      if (pair.newer.valid && (pair.newer.state.boundary_time <= query_time)) begin
        query_pick_valid = 1'b1;
        query_pick = pair.newer.state;
        query_pick_slips = pair.newer.slips;
      end else if (pair.older.valid && (pair.older.state.boundary_time <= query_time)) begin
        query_pick_valid = 1'b1;
      end
    end
  end

  // Keep started channels and reported slip counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= '0;
      reported_slips <= '0;
    end else begin
      if (query_compare && query_pick_valid) begin
        reported_slips[query_channel] <= query_pick_slips;
      end
      if (state == L_CLEAR) begin
        started[in_channel] <= 1'b1;
        reported_slips[in_channel] <= '0;
      end
    end
  end

  // Answer queries, ignoring req until the answer has been taken
  assign query_accept = query.req && !query_compare && !query.ack;
  assign query_read = query_accept;
  assign pair_re = query_read || (bus_state == B_READ);
  assign pair_raddr = query_read ? CH_IDX_W'(query.channel) : bus_index;
  assign answer_slips = reported_slips[query_channel];

  always_ff @(posedge clk) begin
    if (query_accept) begin
      query_channel <= CH_IDX_W'(query.channel);
      query_time <= query.time_index;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      query_compare <= 1'b0;
      query.ack <= 1'b0;
      query.state <= '0;
    end else begin
      query_compare <= query_accept;
      query.ack <= query_compare;
      if (query_compare) begin
        query.state <= '0;
        if (query_pick_valid) begin
          query.state <= query_pick;
          query.state.slip <= (query_pick_slips != answer_slips);
        end
      end
    end
  end

  // Pass a drained block on once the update in progress is written
  assign done_arrive = lock.done_valid && (!done_in_valid || (lock.done_block != done_in_block));
  assign done_busy   = (state != L_IDLE) || accept;
  assign done_finish = (state == L_WRITE) || (state == L_CLEAR);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_in_valid <= 1'b0;
      done_in_block <= '0;
      done_held <= 1'b0;
      done_held_block <= '0;
      query.done_valid <= 1'b0;
      query.done_block <= '0;
    end else begin
      done_in_valid <= lock.done_valid;
      done_in_block <= lock.done_block;
      if (done_arrive && (!done_busy || done_finish)) begin
        done_held <= 1'b0;
        query.done_valid <= 1'b1;
        query.done_block <= lock.done_block;
      end else if (done_arrive) begin
        done_held <= 1'b1;
        done_held_block <= lock.done_block;
      end else if (done_held && done_finish) begin
        done_held <= 1'b0;
        query.done_valid <= 1'b1;
        query.done_block <= done_held_block;
      end
    end
  end

  // Hold the high half of the boundary time read with its low half
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_high <= '0;
    end else if ((bus_state == B_DATA) && (bus_offset == 7'h64)) begin
      time_high <= started[bus_index] ? pair.newer.state.boundary_time[63:32] : '0;
    end
  end

  // Keep the enables, the only settings with a reset value
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bit_en <= '0;
      sym_en <= '0;
    end else if (cfg_we && (bus_offset == 7'h68)) begin
      bit_en[bus_index] <= bus_wdata[0];
      sym_en[bus_index] <= bus_wdata[2];
    end
  end

  // Merge a settings write into the channel's word
  always_comb begin
    cfg_wdata = cfg;
    unique case (bus_offset)
      7'h68: begin
        cfg_wdata.bit_source = bus_wdata[1];
        cfg_wdata.sym_source = bus_wdata[3];
        cfg_wdata.sym_length = bus_wdata[12:8];
      end
      7'h69:   cfg_wdata.pattern = bus_wdata;
      7'h6A: begin
        cfg_wdata.bit_window = bus_wdata[10:0];
        cfg_wdata.bit_min = bus_wdata[22:16];
        cfg_wdata.bit_margin = bus_wdata[30:24];
      end
      7'h6B:   cfg_wdata.sym_window = bus_wdata[10:0];
      7'h6C: begin
        cfg_wdata.sym_min = bus_wdata[10:0];
        cfg_wdata.sym_margin = bus_wdata[26:16];
      end
      default: ;
    endcase
  end

  assign cfg_we = (bus_state == B_DATA) && bus_we && !bus_err;

  // Serve status registers
  assign bus_channel = bus_addr[15:9];
  assign bus_index = CH_IDX_W'(bus_channel);
  assign bus_offset = bus_addr[8:2];
  assign bus_status = ((bus_offset >= 7'h60) && (bus_offset <= 7'h65)) ||
      ((bus_offset >= 7'h6D) && (bus_offset <= 7'h6F));
  assign bus_setting = (bus_offset >= 7'h68) && (bus_offset <= 7'h6C);
  assign bus_hit = (bus_addr[REG_ADDR_W-1:16] == REG_CHAN_BASE[REG_ADDR_W-1:16]) &&
      (int'(bus_channel) < NUM_CH) && (bus_status || bus_setting);
  assign bus_read_go = (bus_state == B_READ) && !query_read && !accept;

  always_ff @(posedge clk) begin
    if ((bus_state == B_IDLE) && regs.req) begin
      bus_addr  <= regs.addr[REG_ADDR_W-1:2];
      bus_we    <= regs.we;
      bus_wstrb <= regs.wstrb;
      bus_wdata <= regs.wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_state <= B_IDLE;
      bus_err <= 1'b0;
      regs.ack <= 1'b0;
      regs.err <= 1'b0;
      regs.rdata <= '0;
    end else begin
      regs.ack   <= 1'b0;
      regs.err   <= 1'b0;
      regs.rdata <= '0;
      unique case (bus_state)
        B_IDLE: begin
          if (regs.req) begin
            bus_state <= B_DECODE;
          end
        end
        B_DECODE: begin
          bus_err <= !bus_hit || (bus_we && (!bus_setting || (bus_wstrb != 4'hF)));
          bus_state <= (!bus_hit || (bus_we && (!bus_setting || (bus_wstrb != 4'hF)))) ? B_ACK :
              B_READ;
        end
        B_READ: begin
          if (bus_read_go) begin
            bus_state <= B_DATA;
          end
        end
        B_DATA: begin
          bus_state <= B_ACK;
          if (started[bus_index]) begin
            unique case (bus_offset)
              7'h60:   regs.rdata <= 32'(pair.newer.state.cn0);
              7'h61: begin
                regs.rdata <= {
                  28'd0,
                  pair.newer.valid,
                  pair.newer.slips != reported_slips[bus_index],
                  pair.newer.state.code_lock,
                  pair.newer.state.phase_lock
                };
              end
              7'h62:   regs.rdata <= 32'(pair.newer.state.pli);
              7'h63:   regs.rdata <= {pair.slips, pair.lates, pair.updates};
              7'h64:   regs.rdata <= pair.newer.state.boundary_time[31:0];
              7'h6D: begin
                regs.rdata <= {
                  11'd0,
                  pair.newer.state.sym_offset,
                  3'd0,
                  pair.newer.state.bit_offset,
                  6'd0,
                  pair.newer.state.sym_lock,
                  pair.newer.state.bit_sync
                };
              end
              7'h6E:   regs.rdata <= pair.sym_epoch;
              7'h6F:   regs.rdata <= 32'(pair.sym_index);
              default: ;
            endcase
          end
          unique case (bus_offset)
            7'h68: begin
              regs.rdata <= {
                19'd0,
                cfg.sym_length,
                4'd0,
                cfg.sym_source,
                sym_en[bus_index],
                cfg.bit_source,
                bit_en[bus_index]
              };
            end
            7'h69:   regs.rdata <= cfg.pattern;
            7'h6A: begin
              regs.rdata <= {1'b0, cfg.bit_margin, 1'b0, cfg.bit_min, 5'd0, cfg.bit_window};
            end
            7'h6B:   regs.rdata <= 32'(cfg.sym_window);
            7'h6C:   regs.rdata <= {5'd0, cfg.sym_margin, 5'd0, cfg.sym_min};
            default: ;
          endcase
          if (bus_offset == 7'h65) begin
            regs.rdata <= time_high;
          end
        end
        B_ACK: begin
          regs.ack <= 1'b1;
          regs.err <= bus_err;
          if (bus_err) begin
            regs.rdata <= '0;
          end else begin
            regs.rdata <= regs.rdata;
          end
          bus_state <= B_IDLE;
        end
        default: bus_state <= B_IDLE;
      endcase
    end
  end

endmodule
