// Top-level functional coverage

class tb_coverage;
  static tb_coverage current;

  virtual bbp_tb_pins_if pins;
  virtual bbp_tb_axil_if axil;
  virtual bbp_tb_axi_if axi;

  // Band IF words
  static longint band_fcw[MAX_BANDS];

  // Per-channel state carried between samples
  int signal_of[MAX_CHANNELS];
  int doppler_sign[MAX_CHANNELS];
  bit bit_sync_seen[MAX_CHANNELS];
  bit sym_lock_seen[MAX_CHANNELS];
  bit meas_seen[MAX_CHANNELS];
  longint unsigned coast_block;
  int unsigned coast_rounds;

  // Traffic seen before a reset
  longint unsigned last_record_cycle;
  bit core_low;
  bit sample_low;
  int unsigned core_release_cycles;
  int unsigned sample_release_cycles;

  typedef enum int {
    SIGNAL_NONE,
    SIGNAL_L1CA,
    SIGNAL_E1_CBOC,
    SIGNAL_L1C_TMBOC,
    SIGNAL_L5,
    SIGNAL_L2CM,
    SIGNAL_L2_OTHER
  } signal_e;

  typedef enum int {
    RESET_CORE,
    RESET_SAMPLE
  } domain_e;

  // Signals at their channel start
  covergroup cg_signal_start with function sample (int signal);
    cp_signal: coverpoint signal {
      bins l1ca = {SIGNAL_L1CA};
      bins e1_cboc_tm6 = {SIGNAL_E1_CBOC};
      bins l1c_tmboc = {SIGNAL_L1C_TMBOC};
      bins l5_nh10_nh20 = {SIGNAL_L5};
      bins l2cm = {SIGNAL_L2CM};
      bins l2_other = {SIGNAL_L2_OTHER};
    }
  endgroup

  // Matched records
  covergroup cg_signal_record with function sample (int signal, bit b61_seen, bit noise_floor);
    cp_signal: coverpoint signal {
      bins l1ca = {SIGNAL_L1CA};
      bins e1_cboc_tm6 = {SIGNAL_E1_CBOC};
      bins l1c_tmboc = {SIGNAL_L1C_TMBOC};
      bins l5_nh10_nh20 = {SIGNAL_L5};
      bins l2cm = {SIGNAL_L2CM};
      bins l2_other = {SIGNAL_L2_OTHER};
    }
    cp_b61_prompt: coverpoint b61_seen {bins boc61_above_noise = {1};}
    cp_noise: coverpoint noise_floor {bins noise_below_prompt = {1};}
  endgroup

  // Record types and flags
  covergroup cg_record with function sample (int unsigned rec_type);
    cp_type: coverpoint rec_type {
      bins correlation = {1};
      bins meas_header = {2};
      bins meas_channel = {3};
      bins acq_result = {4};
      bins acq_surface = {5};
    }
  endgroup

  covergroup cg_corr_flags with function sample (int unsigned flag);
    cp_flag: coverpoint flag {
      bins start = {0};
      bins overrun = {1};
      bins discontinuity = {2};
      bins late_code = {3};
      bins late_update = {4};
      bins command = {5};
    }
  endgroup

  covergroup cg_command_record with function sample (int unsigned opcode, int unsigned result);
    cp_opcode: coverpoint opcode {
      bins stop = {2}; bins retune = {3}; bins secondary = {4}; bins profile = {5};
    }
    cp_result: coverpoint result {bins done = {1}; bins refused = {3};}
  endgroup

  covergroup cg_sync with function sample (int unsigned event_kind);
    cp_event: coverpoint event_kind {
      bins bit_sync_found = {0};
      bins bit_sync_lost = {1};
      bins sym_lock_found = {2};
      bins sym_lock_lost = {3};
    }
  endgroup

  // Scheduler events
  covergroup cg_round with function sample (int unsigned event_kind);
    cp_event: coverpoint event_kind {
      bins coasted_round = {0}; bins coasted_block = {1}; bins doppler_through_zero = {2};
    }
  endgroup

  // Memory port
  covergroup cg_dma with function sample (int unsigned event_kind);
    cp_event: coverpoint event_kind {
      bins aw_backpressure = {0};
      bins w_backpressure = {1};
      bins b_delayed = {2};
      bins error_response = {3};
    }
  endgroup

  // Resets in traffic
  covergroup cg_reset with function sample (int unsigned event_kind);
    cp_event: coverpoint event_kind {
      bins core_mid_traffic = {0}; bins sample_mid_traffic = {1}; bins core_burst_open = {2};
    }
  endgroup

  covergroup cg_first_access with function sample (domain_e domain);
    cp_domain: coverpoint domain {bins core = {RESET_CORE}; bins sample = {RESET_SAMPLE};}
  endgroup

  function new(virtual bbp_tb_pins_if pins_vif, virtual bbp_tb_axil_if axil_vif,
               virtual bbp_tb_axi_if axi_vif);
    pins = pins_vif;
    axil = axil_vif;
    axi = axi_vif;
    cg_signal_start = new();
    cg_signal_record = new();
    cg_record = new();
    cg_corr_flags = new();
    cg_command_record = new();
    cg_sync = new();
    cg_round = new();
    cg_dma = new();
    cg_reset = new();
    cg_first_access = new();
    foreach (signal_of[c]) signal_of[c] = SIGNAL_NONE;
    coast_block = '1;
    core_release_cycles = 1000;
    sample_release_cycles = 1000;
    current = this;
  endfunction

  // Name a channel's signal
  static function int signal_class(chan_cfg_t cfg, rep_profile_t profile);
    if (cfg.band == 2'd2) begin
      return profile.prompt.mode == SC_HALF_GATE ? SIGNAL_L2CM : SIGNAL_L2_OTHER;
    end
    if (profile.prompt.mode == SC_TMUX && profile.tm_period == 6'd33) return SIGNAL_L1C_TMBOC;
    if (profile.data.mode == SC_CBOC && profile.early_late.mode == SC_TMUX) return SIGNAL_E1_CBOC;
    if (cfg.band == 2'd1 && cfg.ovl_pilot_len == 12'd20 && cfg.ovl_data_len == 12'd10 &&
        cfg.data_en) begin
      return SIGNAL_L5;
    end
    if (cfg.band == 2'd0 && cfg.code_len == 14'd1023 && profile.prompt.mode == SC_NONE) begin
      return SIGNAL_L1CA;
    end
    return SIGNAL_NONE;
  endfunction

  // Take a start
  function void start_seen(int unsigned channel, chan_cfg_t cfg, rep_profile_t profile);
    signal_of[channel] = signal_class(cfg, profile);
    doppler_sign[channel] = 0;
    bit_sync_seen[channel] = 1'b0;
    sym_lock_seen[channel] = 1'b0;
    meas_seen[channel] = 1'b0;
    if (signal_of[channel] != SIGNAL_NONE) cg_signal_start.sample(signal_of[channel]);
  endfunction

  // Follow the Doppler signs
  function void entry_seen(int unsigned channel, int unsigned band, longint carr_fcw);
    longint doppler = carr_fcw - band_fcw[band];
    int sign = doppler > 0 ? 1 : (doppler < 0 ? -1 : 0);
    if (sign != 0 && doppler_sign[channel] != 0 && sign != doppler_sign[channel]) begin
      cg_round.sample(2);
    end
    if (sign != 0) doppler_sign[channel] = sign;
  endfunction

  // Count coasted rounds
  function void coast_seen(longint unsigned block);
    cg_round.sample(0);
    if (block != coast_block) begin
      coast_block  = block;
      coast_rounds = 0;
    end
    coast_rounds++;
    if (coast_rounds == CH_PER_SLICE) cg_round.sample(1);
  endfunction

  // Take one record
  function void record_seen(logic [AXI_DATA_W-1:0] beats[$]);
    logic [AXI_DATA_W-1:0] header = beats[0];
    int unsigned rec_type = header[7:0];
    int unsigned channel = header[23:16];
    last_record_cycle = pins.cycle;
    cg_record.sample(rec_type);
    if (rec_type == REC_CORR) begin
      for (int unsigned flag = 0; flag < 6; flag++) begin
        if (header[24+flag]) cg_corr_flags.sample(flag);
      end
      if (beats.size() > 5 && beats[5][26:24] != 3'd0) begin
        cg_command_record.sample(beats[5][26:24], beats[5][29:28]);
      end
    end
    if (rec_type == REC_MEAS_CHANNEL && channel < MAX_CHANNELS) begin
      bit bit_sync = header[28];
      bit sym_lock = header[30];
      if (meas_seen[channel]) begin
        if (bit_sync && !bit_sync_seen[channel]) cg_sync.sample(0);
        if (!bit_sync && bit_sync_seen[channel]) cg_sync.sample(1);
        if (sym_lock && !sym_lock_seen[channel]) cg_sync.sample(2);
        if (!sym_lock && sym_lock_seen[channel]) cg_sync.sample(3);
      end
      meas_seen[channel] = 1'b1;
      bit_sync_seen[channel] = bit_sync;
      sym_lock_seen[channel] = sym_lock;
    end
  endfunction

  static function real power_of(logic [AXI_DATA_W-1:0] beats[$], int unsigned correlator);
    logic [AXI_DATA_W-1:0] beat = beats[1+correlator/2];
    int unsigned base = 64 * (correlator % 2);
    real i = real'($signed(beat[base+:32]));
    real q = real'($signed(beat[base+32+:32]));
    return i * i + q * q;
  endfunction

  // Take a matched record
  function void corr_matched(int unsigned channel, logic [AXI_DATA_W-1:0] beats[$]);
    real prompt;
    real b61;
    real noise;
    int  signal;
    if (channel >= MAX_CHANNELS || beats.size() < 6 || beats[0][30]) return;
    signal = signal_of[channel];
    if (signal == SIGNAL_NONE) return;
    prompt = power_of(beats, CORR_P);
    b61 = power_of(beats, CORR_B61);
    noise = power_of(beats, CORR_N);

    // BOC(6,1) power bin
    // Four times the noise power keeps a channel without a BOC(6,1) part below the bin.
    cg_signal_record.sample(signal,
                            (signal == SIGNAL_E1_CBOC || signal == SIGNAL_L1C_TMBOC) &&
                            b61 > 4.0 * noise && noise > 0.0,
                            noise > 0.0 && 16.0 * noise < prompt);
  endfunction

  // Watch the memory port
  task run();
    bit outstanding;
    bit flowing;
    forever begin
      @(negedge pins.clk);
      if (pins.rst_n === 1'b1) begin
        if (axi.awvalid === 1'b1 && axi.awready !== 1'b1) cg_dma.sample(0);
        if (axi.wvalid === 1'b1 && axi.wready !== 1'b1) cg_dma.sample(1);
        if (axi.bvalid !== 1'b1 && outstanding) cg_dma.sample(2);
        if (axi.bvalid === 1'b1 && axi.bready === 1'b1 && axi.bresp !== 2'b00) cg_dma.sample(3);
        if (axi.awvalid === 1'b1 && axi.awready === 1'b1) outstanding = 1'b1;
        if (axi.bvalid === 1'b1 && axi.bready === 1'b1) outstanding = 1'b0;
      end

      // Resets in traffic
      flowing = last_record_cycle != 0 && last_record_cycle + 73_656 > pins.cycle;
      if (pins.rst_n === 1'b0 && !core_low) begin
        if (flowing) cg_reset.sample(0);
        if (axi.wvalid === 1'b1 || outstanding) cg_reset.sample(2);
        outstanding = 1'b0;
      end
      if (pins.rst_sample_n === 1'b0 && !sample_low && pins.rst_n === 1'b1 && flowing) begin
        cg_reset.sample(1);
      end

      // Early access
      if (pins.rst_n === 1'b1 && core_low) core_release_cycles = 0;
      if (pins.rst_sample_n === 1'b1 && sample_low) sample_release_cycles = 0;
      if (axil.arvalid === 1'b1 || axil.awvalid === 1'b1) begin
        if (core_release_cycles < 2) cg_first_access.sample(RESET_CORE);
        if (sample_release_cycles < 2) cg_first_access.sample(RESET_SAMPLE);
      end
      if (core_release_cycles < 1000) core_release_cycles++;
      if (sample_release_cycles < 1000) sample_release_cycles++;
      core_low   = pins.rst_n === 1'b0;
      sample_low = pins.rst_sample_n === 1'b0;
    end
  endtask
endclass
