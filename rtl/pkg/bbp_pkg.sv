// Bobr-BBP shared definitions

// Every unit and the testbench share these constants, and no one build uses all of them.
/* verilator lint_off UNUSEDPARAM */
package bbp_pkg;

  // Rates and replay
  localparam int unsigned CYCLES_PER_SAMPLE = 9;
  localparam int unsigned MIN_CYCLES_PER_SAMPLE = 8;
  localparam int unsigned BLOCK_SAMPLES = 4092;
  localparam int unsigned BLOCK_POS_W = 12;
  localparam int unsigned ROUNDS = 8;
  localparam int unsigned ROUND_W = 3;
  localparam int unsigned CH_PER_SLICE = 8;
  localparam int unsigned BLOCKS_PER_MS = 10;

  // Build limits
  localparam int unsigned MAX_BANDS = 3;
  localparam int unsigned MAX_SLICES = 16;
  localparam int unsigned MAX_CHANNELS = MAX_SLICES * CH_PER_SLICE;
  localparam int unsigned BAND_W = 2;
  localparam int unsigned SLICE_W = 4;
  localparam int unsigned CHAN_W = 7;

  // Band numbering
  localparam logic [BAND_W-1:0] BAND_L1E1 = 2'd0;
  localparam logic [BAND_W-1:0] BAND_L5E5A = 2'd1;
  localparam logic [BAND_W-1:0] BAND_L2 = 2'd2;

  // Carrier-to-10.23 MHz ratio K per band
  localparam int unsigned BAND_K_L1E1 = 154;
  localparam int unsigned BAND_K_L5E5A = 115;
  localparam int unsigned BAND_K_L2 = 120;

  // Samples
  localparam int unsigned RF_W = 4;
  localparam int unsigned SAMPLE_W = 3;

  typedef struct packed {
    logic signed [RF_W-1:0] i;
    logic signed [RF_W-1:0] q;
  } rf_sample_t;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] i;
    logic signed [SAMPLE_W-1:0] q;
  } sample_t;

  localparam int unsigned SAMPLE_BITS = $bits(sample_t);

  // Ring
  localparam int unsigned RING_BLOCKS = 3;
  localparam int unsigned RING_WORDS = 2048;
  localparam int unsigned RING_ADDR_W = 11;
  localparam int unsigned RING_SAMPLES_PER_WORD = 6;
  localparam int unsigned RING_BLOCK_WORDS = BLOCK_SAMPLES / RING_SAMPLES_PER_WORD;
  localparam int unsigned RING_MARK_W = 3;
  localparam logic [RING_MARK_W-1:0] RING_MARK_NONE = 3'd0;
  localparam logic [RING_MARK_W-1:0] RING_MARK_MANY = 3'd7;

  // A mark from 1 to 6 places the one break of the word at sample mark - 1.
  typedef struct packed {
    logic [RING_MARK_W-1:0]              mark;
    sample_t [RING_SAMPLES_PER_WORD-1:0] samples;
  } ring_word_t;

  localparam int unsigned RING_WORD_W = $bits(ring_word_t);

  // Time base
  localparam int unsigned TIME_W = 64;
  localparam int unsigned BLOCK_NUM_W = 32;

  // Carrier NCO
  localparam int unsigned CARR_FRAC_W = 48;
  localparam int unsigned CARR_INT_W = 32;
  localparam int unsigned FCW_W = 48;

  // Code NCO
  localparam int unsigned CHIP_W = 14;
  localparam int unsigned CODE_FRAC_W = 48;
  localparam int unsigned CODE_DIV_W = 12;
  localparam int unsigned CODE_LEN_MAX = 10230;
  localparam int unsigned OVL_W = 11;
  localparam int unsigned OVL_LEN_W = 12;
  localparam int unsigned OVL_LEN_MAX = 2048;
  localparam int unsigned EPOCH_W = 32;
  localparam int unsigned INT_PERIODS_W = 8;
  localparam int unsigned CODE_BLOCK_W = CODE_FRAC_W + BLOCK_POS_W;

  // Replica profiles and tap line
  localparam int unsigned REP_PROFILES = 8;
  localparam int unsigned REP_PROFILE_W = 3;
  localparam int unsigned TAP_W = 7;
  localparam int unsigned TM_SLOTS = 33;
  localparam int unsigned TM_PERIOD_W = 6;
  localparam int unsigned CBOC_WEIGHT_W = 4;

  typedef enum logic [2:0] {
    SC_NONE = 3'd0,
    SC_BOC11 = 3'd1,
    SC_BOC61 = 3'd2,
    SC_TMUX = 3'd3,
    SC_CBOC = 3'd4,
    SC_HALF_GATE = 3'd5
  } subcarrier_e;

  typedef struct packed {
    subcarrier_e mode;
    logic        boc61_neg;
  } group_mode_t;

  typedef struct packed {
    group_mode_t              early_late;
    group_mode_t              prompt;
    group_mode_t              data;
    logic [TM_SLOTS-1:0]      tm_mask;
    logic [TM_PERIOD_W-1:0]   tm_period;
    logic [CBOC_WEIGHT_W-1:0] cboc_v;
    logic [CBOC_WEIGHT_W-1:0] cboc_w;
    logic [TAP_W-1:0]         tap_early;
    logic [TAP_W-1:0]         tap_prompt;
    logic [TAP_W-1:0]         tap_late;
    logic [TAP_W-1:0]         tap_very_late;
  } rep_profile_t;

  // Correlators
  localparam int unsigned NUM_CORR = 8;
  localparam int unsigned ACC_W = 32;

  typedef enum logic [2:0] {
    CORR_VE  = 3'd0,
    CORR_E   = 3'd1,
    CORR_P   = 3'd2,
    CORR_L   = 3'd3,
    CORR_VL  = 3'd4,
    CORR_DP  = 3'd5,
    CORR_B61 = 3'd6,
    CORR_N   = 3'd7
  } corr_e;

  typedef struct packed {
    logic signed [ACC_W-1:0] i;
    logic signed [ACC_W-1:0] q;
  } corr_sum_t;

  // Code store
  localparam int unsigned CODE_SLOTS = 48;
  localparam int unsigned SLOT_W = 6;
  localparam int unsigned CODE_WORD_W = 32;
  localparam int unsigned SLOT_WORDS = 1024;
  localparam int unsigned SLOT_WORD_W = 10;
  localparam int unsigned CODE_ADDR_W = SLOT_W + SLOT_WORD_W;
  localparam int unsigned CODE_PILOT_BASE = 0;
  localparam int unsigned CODE_DATA_BASE = 320;
  localparam int unsigned CODE_OVL_BASE = 640;
  localparam int unsigned CODE_USED_WORDS = 704;
  localparam int unsigned CODE_RD_LAT = 2;

  // Shadow entries and channel generations
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned GEN_W = 4;

  typedef enum logic [1:0] {
    SH_NONE   = 2'd0,
    SH_START  = 2'd1,
    SH_UPDATE = 2'd2,
    SH_STOP   = 2'd3
  } shadow_kind_e;

  typedef struct packed {
    shadow_kind_e            kind;
    logic [SEQ_W-1:0]        seq;
    logic [GEN_W-1:0]        gen;
    logic [BLOCK_NUM_W-1:0]  start_block;
    logic [CHIP_W-1:0]       code_chip;
    logic [CODE_FRAC_W-1:0]  code_frac;
    logic                    ovl_set;
    logic [OVL_W-1:0]        ovl_index;
    logic signed [FCW_W-1:0] carr_fcw;
    logic [CODE_FRAC_W-1:0]  code_rate_int;
    logic [CODE_DIV_W-1:0]   code_rate_rem;
    logic [CODE_BLOCK_W-1:0] code_block_int;
    logic [CODE_DIV_W-1:0]   code_block_rem;
  } shadow_t;

  // Channel configuration
  typedef struct packed {
    logic [BAND_W-1:0]        band;
    logic [SLOT_W-1:0]        slot;
    logic [CHIP_W-1:0]        code_len;
    logic                     data_en;
    logic [OVL_LEN_W-1:0]     ovl_pilot_len;
    logic [OVL_LEN_W-1:0]     ovl_data_len;
    logic [OVL_W-1:0]         ovl_data_base;
    logic [CODE_DIV_W-1:0]    code_div;
    logic [REP_PROFILE_W-1:0] rep_profile;
    logic [INT_PERIODS_W-1:0] int_periods;
  } chan_cfg_t;

  // Dumps
  typedef struct packed {
    logic start;
    logic overrun;
    logic discontinuity;
    logic late_code;
  } dump_flags_t;

  typedef struct packed {
    logic [CHAN_W-1:0]        channel;
    logic [GEN_W-1:0]         gen;
    logic [SEQ_W-1:0]         seq;
    logic [TIME_W-1:0]        boundary_time;
    logic [EPOCH_W-1:0]       epoch;
    logic [OVL_W-1:0]         ovl_index;
    dump_flags_t              flags;
    corr_sum_t [NUM_CORR-1:0] sums;
  } dump_t;

  // Slice context
  localparam int unsigned REPLICA_W = 6;
  localparam int unsigned LFSR_W = 32;
  localparam int unsigned CTX_WORDS = 16;
  localparam int unsigned CTX_WORD_W = 64;

  typedef struct packed {
    logic [CHIP_W-1:0]        chip;
    logic [CODE_FRAC_W-1:0]   frac;
    logic [CODE_DIV_W-1:0]    rem;
    logic [CODE_FRAC_W-1:0]   rate_int;
    logic [CODE_DIV_W-1:0]    rate_rem;
    logic [CODE_BLOCK_W-1:0]  block_int;
    logic [CODE_DIV_W-1:0]    block_rem;
    logic [SEQ_W-1:0]         seq;
    logic [EPOCH_W-1:0]       epoch;
    logic [OVL_W-1:0]         ovl_index;
    logic [INT_PERIODS_W-1:0] periods;
    logic                     boundary;
    logic                     apply;
  } code_state_t;

  typedef struct packed {
    logic [CARR_FRAC_W-1:0]   carr_frac;
    logic [CARR_INT_W-1:0]    carr_cycles;
    logic signed [FCW_W-1:0]  carr_fcw;
    corr_sum_t [NUM_CORR-1:0] sums;
    logic [LFSR_W-1:0]        lfsr;
    dump_flags_t              flags;
  } corr_state_t;

  // Measurement latch
  typedef struct packed {
    logic [CHAN_W-1:0]       channel;
    logic [GEN_W-1:0]        gen;
    logic                    active;
    logic                    overrun;
    logic                    discontinuity;
    logic [CARR_INT_W-1:0]   carr_cycles;
    logic [CARR_FRAC_W-1:0]  carr_frac;
    logic signed [FCW_W-1:0] carr_fcw;
    logic [CHIP_W-1:0]       code_chip;
    logic [CODE_FRAC_W-1:0]  code_frac;
    logic [OVL_W-1:0]        ovl_index;
    logic [EPOCH_W-1:0]      epoch;
  } snapshot_t;

  // Lock state
  localparam int unsigned CN0_W = 16;
  localparam int unsigned PLI_W = 16;
  localparam int unsigned LOOP_PHASE_W = 16;
  localparam int unsigned LOOP_MAG_W = 36;
  localparam int unsigned LOOP_PROFILES = 8;
  localparam int unsigned LOOP_PROFILE_W = 3;
  localparam int unsigned LOOP_COEF_W = 16;
  localparam int unsigned LOOP_SHIFT_W = 5;

  // Bit and symbol synchronization
  localparam int unsigned BIT_BINS = 20;
  localparam int unsigned BIT_BIN_W = 7;
  localparam int unsigned SYM_MAX_LEN = 32;
  localparam int unsigned SYNC_OFFSET_W = 5;
  localparam int unsigned SYNC_WINDOW_W = 11;
  localparam int unsigned SYM_SUM_W = 7;
  localparam int unsigned SYM_SCORE_W = 11;

  // Loop profiles
  typedef struct packed {
    logic signed [LOOP_COEF_W-1:0] coef;
    logic [LOOP_SHIFT_W-1:0]       shift;
  } loop_coef_t;

  typedef struct packed {
    logic                          arctan;
    logic                          prompt_pll;
    logic                          prompt_cn0;
    logic signed [LOOP_COEF_W-1:0] cboc_v;
    logic signed [LOOP_COEF_W-1:0] cboc_w;
    loop_coef_t                    pll_p;
    loop_coef_t                    pll_i;
    loop_coef_t                    pll_a;
    loop_coef_t                    fll;
    loop_coef_t                    dll;
    logic [3:0]                    avg_shift;
    logic signed [CN0_W-1:0]       cn0_offset;
    logic [CN0_W-1:0]              cn0_threshold;
    logic [PLI_W-1:0]              pli_threshold;
    logic [LOOP_PHASE_W-1:0]       slip_threshold;
  } loop_profile_t;

  // Loop engine steps and jobs
  typedef enum logic [5:0] {
    E_IDLE,
    E_ARG,
    E_ARG_LAST,
    E_START_CHECK,
    E_STOP_WAIT,
    E_DUMP_WAIT,
    E_STATE_WAIT,
    E_CORDIC_P,
    E_FILTER0,
    E_FILTER1,
    E_FILTER2,
    E_FILTER3,
    E_FILTER4,
    E_FILTER5,
    E_FILTER6,
    E_FILTER7,
    E_FILTER8,
    E_FILTER9,
    E_AID0,
    E_AID1,
    E_AID2,
    E_DIV_CODE,
    E_DLL0,
    E_DLL1,
    E_DLL2,
    E_DLL_DIV,
    E_DLL3,
    E_DLL4,
    E_DLL5,
    E_DLL6,
    E_BLOCK0,
    E_BLOCK1,
    E_BLOCK2,
    E_BLOCK3,
    E_SHADOW,
    E_COMMIT,
    E_LOCK,
    E_RECORD
  } loop_step_e;

  typedef enum logic [1:0] {
    JOB_DUMP,
    JOB_START,
    JOB_STOP
  } loop_job_e;

  // Channel command states, operations and results
  localparam logic [1:0] CH_STOPPED = 2'd0;
  localparam logic [1:0] CH_STARTING = 2'd1;
  localparam logic [1:0] CH_RUNNING = 2'd2;
  localparam logic [2:0] OP_START = 3'd1;
  localparam logic [2:0] OP_STOP = 3'd2;
  localparam logic [2:0] OP_RETUNE = 3'd3;
  localparam logic [2:0] OP_SECONDARY = 3'd4;
  localparam logic [2:0] OP_PROFILE = 3'd5;
  localparam logic [1:0] RESULT_DONE = 2'd1;
  localparam logic [1:0] RESULT_REJECTED = 2'd2;
  localparam logic [1:0] RESULT_REFUSED = 2'd3;

  // Command arguments captured by the loop engine
  typedef struct packed {
    logic [BLOCK_NUM_W-1:0]    start_block;
    logic [CHIP_W-1:0]         chip;
    logic [OVL_W-1:0]          ovl;
    logic [CODE_FRAC_W-1:0]    frac;
    logic signed [FCW_W-1:0]   fcw;
    logic [CODE_DIV_W-1:0]     div;
    logic [BAND_W-1:0]         band;
    logic [LOOP_PROFILE_W-1:0] profile;
  } loop_args_t;

  // Lock results
  typedef struct packed {
    logic [CN0_W-1:0]         cn0;
    logic signed [PLI_W-1:0]  pli;
    logic                     phase_lock;
    logic                     code_lock;
    logic                     bit_sync;
    logic [SYNC_OFFSET_W-1:0] bit_offset;
    logic                     sym_lock;
    logic [SYNC_OFFSET_W-1:0] sym_offset;
    logic                     slip;
    logic [TIME_W-1:0]        boundary_time;
  } lock_state_t;

  // Cycles from a lock query's first req to its ack
  localparam int unsigned LOCK_QUERY_LATENCY = 4;

  // Synchronization settings and state
  typedef struct packed {
    logic [SYM_MAX_LEN-1:0]   pattern;
    logic                     bit_source;
    logic                     sym_source;
    logic [SYNC_OFFSET_W-1:0] sym_length;
    logic [SYNC_WINDOW_W-1:0] bit_window;
    logic [BIT_BIN_W-1:0]     bit_min;
    logic [BIT_BIN_W-1:0]     bit_margin;
    logic [SYNC_WINDOW_W-1:0] sym_window;
    logic [SYM_SCORE_W-1:0]   sym_min;
    logic [SYM_SCORE_W-1:0]   sym_margin;
  } sync_cfg_t;

  typedef struct packed {
    logic                                    prev_valid;
    logic                                    prev_sign;
    logic [EPOCH_W-1:0]                      prev_epoch;
    logic [BIT_BINS-1:0][BIT_BIN_W-1:0]      histogram;
    logic [SYNC_WINDOW_W-1:0]                bit_count;
    logic [SYM_MAX_LEN-1:0][SYM_SUM_W-1:0]   sums;
    logic [SYM_MAX_LEN-1:0][SYM_SCORE_W-1:0] scores;
    logic [SYNC_WINDOW_W-1:0]                sym_count;
  } sync_state_t;

  // Records
  localparam int unsigned REC_W = 128;
  localparam int unsigned REC_LEN_W = 8;

  typedef enum logic [7:0] {
    REC_CORR = 8'h01,
    REC_MEAS_HEADER = 8'h02,
    REC_MEAS_CHANNEL = 8'h03,
    REC_ACQ_RESULT = 8'h04,
    REC_ACQ_SURFACE = 8'h05
  } rec_type_e;

  localparam int unsigned REC_TYPES = 5;

  // Register space
  localparam int unsigned REG_ADDR_W = 20;
  localparam int unsigned REG_DATA_W = 32;
  localparam logic [REG_ADDR_W-1:0] REG_GLOBAL_BASE = 20'h0_0000;
  localparam logic [REG_ADDR_W-1:0] REG_BAND_BASE = 20'h0_1000;
  localparam logic [REG_ADDR_W-1:0] REG_TIME_BASE = 20'h0_2000;
  localparam logic [REG_ADDR_W-1:0] REG_SCHED_BASE = 20'h0_3000;
  localparam logic [REG_ADDR_W-1:0] REG_LOOP_BASE = 20'h0_4000;
  localparam logic [REG_ADDR_W-1:0] REG_ACQ_BASE = 20'h0_5000;
  localparam logic [REG_ADDR_W-1:0] REG_DMA_BASE = 20'h0_6000;
  localparam logic [REG_ADDR_W-1:0] REG_CODE_CTRL_BASE = 20'h0_7000;
  localparam logic [REG_ADDR_W-1:0] REG_CHAN_BASE = 20'h1_0000;
  localparam logic [REG_ADDR_W-1:0] REG_CODE_WIN_BASE = 20'h8_0000;
  localparam int unsigned REG_REGION_BYTES = 4096;
  localparam int unsigned REG_CHAN_PAGE_BYTES = 512;
  localparam int unsigned REG_CHAN_CFG_OFFSET = 0;
  localparam int unsigned REG_CHAN_CMD_OFFSET = 256;
  localparam int unsigned REG_CHAN_STATUS_OFFSET = 384;
  localparam int unsigned REGBUS_TIMEOUT = 32;

  // Interrupt causes
  typedef enum int unsigned {
    IRQ_RECORDS = 0,
    IRQ_DMA_ERROR = 1,
    IRQ_DMA_DROP = 2,
    IRQ_SAMPLE_DISC = 3,
    IRQ_RING_OVERRUN = 4,
    IRQ_CMD_DONE = 5,
    IRQ_START_LATE = 6,
    IRQ_MEAS_SET = 7,
    IRQ_PPS = 8,
    IRQ_TIME_MARK = 9,
    IRQ_ACQ_DONE = 10,
    IRQ_LOOP_LATE = 11
  } irq_cause_e;

  localparam int unsigned IRQ_CAUSES = 12;

  // AXI
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

endpackage
/* verilator lint_on UNUSEDPARAM */
