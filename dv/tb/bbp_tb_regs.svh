// Register addresses used by the testbench

// Global
localparam logic [19:0] R_ID = 20'h00000;
localparam logic [19:0] R_VERSION = 20'h00004;
localparam logic [19:0] R_BUILD = 20'h00008;
localparam logic [19:0] R_SCRATCH = 20'h0000C;
localparam logic [31:0] ID_VALUE = 32'h424F_4252;
localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

// Time base, measurements, PPS and time mark
localparam logic [19:0] R_TIME_LO = 20'h02000;
localparam logic [19:0] R_TIME_HI = 20'h02004;
localparam logic [19:0] R_MEAS_STATUS = 20'h02008;
localparam logic [19:0] R_MEAS_CTRL = 20'h02010;
localparam logic [19:0] R_MEAS_PERIOD = 20'h02014;
localparam logic [19:0] R_MEAS_OFFSET = 20'h02018;
localparam logic [19:0] R_LATCH_LO = 20'h0201C;
localparam logic [19:0] R_LATCH_HI = 20'h02020;
localparam logic [19:0] R_SETS = 20'h02024;
localparam logic [19:0] R_PPS_CTRL = 20'h02030;
localparam logic [19:0] R_PPS_START_LO = 20'h02034;
localparam logic [19:0] R_PPS_START_HI = 20'h02038;
localparam logic [19:0] R_PPS_PERIOD = 20'h0203C;
localparam logic [19:0] R_PPS_WIDTH = 20'h02040;
localparam logic [19:0] R_MARK_LO = 20'h02050;
localparam logic [19:0] R_MARK_HI = 20'h02054;
localparam logic [19:0] R_MARK_PHASE = 20'h02058;

localparam int unsigned MEAS_DISC = 0;
localparam int unsigned MEAS_PPS_LATE = 2;
localparam int unsigned MEAS_MARK_VALID = 3;
localparam int unsigned MEAS_MARK_MISSED = 4;
localparam int unsigned MEAS_ARMED = 8;
localparam int unsigned MEAS_BUSY = 9;

// DMA and interrupts
localparam logic [19:0] R_DMA_CTRL = 20'h06000;
localparam logic [19:0] R_DMA_STATUS = 20'h06004;
localparam logic [19:0] R_DMA_BASE_LO = 20'h06008;
localparam logic [19:0] R_DMA_BASE_HI = 20'h0600C;
localparam logic [19:0] R_DMA_SIZE = 20'h06010;
localparam logic [19:0] R_DMA_RD_INDEX = 20'h06014;
localparam logic [19:0] R_DMA_WR_INDEX = 20'h06018;
localparam logic [19:0] R_FIFO_LEVEL = 20'h0601C;
localparam logic [19:0] R_RECORDS = 20'h06020;
localparam logic [19:0] R_DROP_FIFO = 20'h06040;
localparam logic [19:0] R_DROP_BUFFER = 20'h06060;
localparam logic [19:0] R_IRQ_STATUS = 20'h06080;
localparam logic [19:0] R_IRQ_ENABLE = 20'h06084;
localparam logic [19:0] R_IRQ_COAL_COUNT = 20'h06088;

localparam int unsigned DMA_ERROR = 0;
localparam int unsigned DMA_STOPPED = 1;

// Channel pages
localparam logic [19:0] R_CHAN = 20'h10000;
localparam int unsigned CHAN_PAGE = 512;
localparam int unsigned CHAN_STATUS = 'h180;

// Code store window
localparam logic [19:0] R_CODE_WIN = 20'h80000;

// Signal kinds of the model's generator
localparam int SIG_BPSK1 = 0;
localparam int SIG_BPSK10 = 1;
localparam int SIG_BOC11 = 2;
localparam int SIG_CBOC = 3;
localparam int SIG_TMBOC = 4;
localparam int SIG_L2CM = 5;

// Loop engine counters and channel command page
localparam logic [19:0] R_LOOP_UPDATE_COUNT = 20'h04020;
localparam logic [19:0] R_LOOP_STALE_COUNT = 20'h04024;
localparam logic [19:0] R_LOOP_LATE_COUNT = 20'h04028;
localparam logic [19:0] R_LOOP_UPDATE_CYCLES = 20'h04030;
localparam logic [19:0] R_LOOP_QUEUE_PEAK = 20'h04034;
localparam logic [19:0] R_CMD = 20'h00140;
localparam logic [19:0] R_CMD_STATUS = 20'h00144;
localparam logic [19:0] R_CHAN_CTRL = 20'h00148;
localparam logic [19:0] R_ARG_CODE = 20'h00104;
localparam logic [19:0] R_ARG_CONFIG = 20'h00118;
localparam logic [19:0] R_ARG_EPOCH = 20'h0011C;
localparam logic [19:0] R_ARG_OVERLAY = 20'h00120;
localparam logic [19:0] R_CMD_EPOCH = 20'h0014C;
localparam logic [19:0] R_SYNC_CTRL = 20'h001A0;
localparam logic [19:0] R_SYNC_PATTERN = 20'h001A4;
localparam logic [19:0] R_SYNC_BIT = 20'h001A8;
localparam logic [19:0] R_SYNC_SYM_WINDOW = 20'h001AC;
localparam logic [19:0] R_SYNC_SYM_THRESH = 20'h001B0;
localparam logic [19:0] R_SYNC_STATUS = 20'h001B4;
localparam logic [19:0] R_SYM_EPOCH = 20'h001B8;
localparam logic [19:0] R_SYM_INDEX = 20'h001BC;
localparam logic [19:0] R_LOOP_PROF_CBOC = 20'h04200;
localparam int unsigned OP_START = 1;
localparam int unsigned OP_STOP = 2;
localparam int unsigned OP_RETUNE = 3;
localparam int unsigned OP_SECONDARY = 4;
localparam int unsigned OP_PROFILE = 5;

// Band, scheduler and code store registers
localparam logic [19:0] R_BAND_CTRL = 20'h01000;
localparam logic [19:0] R_BAND_THRESH = 20'h01004;
localparam logic [19:0] R_BAND_BLANK = 20'h01010;
localparam logic [19:0] R_BAND_BLANKED = 20'h01014;
localparam logic [19:0] R_BAND_AGC_WINDOWS = 20'h01030;
localparam logic [19:0] R_BAND_NOTCH_CTRL = 20'h01040;
localparam logic [19:0] R_BAND_NOTCH_ZERO = 20'h01044;
localparam logic [19:0] R_SP_STATUS = 20'h01F00;
localparam logic [19:0] R_SP_OVERFLOWS = 20'h01F04;
localparam logic [19:0] R_SP_DISCONTINUITIES = 20'h01F08;
localparam logic [19:0] R_SP_SAMPLES = 20'h01F0C;
localparam logic [19:0] R_SP_CONFIG = 20'h01F10;
localparam logic [19:0] R_SP_RESTART_SAMPLE = 20'h01F14;
localparam logic [19:0] R_SP_RESTART_INDEX = 20'h01F18;
localparam logic [19:0] R_SCHED_CTRL = 20'h03000;
localparam logic [19:0] R_SCHED_STATUS = 20'h03004;
localparam logic [19:0] R_SCHED_BLOCK = 20'h03008;
localparam logic [19:0] R_SCHED_BUILD = 20'h0300C;
localparam logic [19:0] R_SCHED_OVERRUN_ROUNDS = 20'h03024;
localparam logic [19:0] R_SCHED_COASTED_BLOCKS = 20'h03028;
localparam logic [19:0] R_SCHED_MAX_OVERHEAD = 20'h0302C;
localparam logic [19:0] R_SCHED_PROFILE = 20'h03100;
localparam logic [19:0] R_CODE_STATUS = 20'h07000;
localparam logic [19:0] R_CHAN_STATE = 20'h00010;
localparam logic [19:0] R_SCHED_OVERHEAD_LO = 20'h03010;
localparam logic [19:0] R_SCHED_IDLE_LO = 20'h03018;
localparam logic [19:0] R_SCHED_ROUNDS = 20'h03020;

// Acquisition engine
localparam logic [19:0] R_ACQ_CONTROL = 20'h05000;
localparam logic [19:0] R_ACQ_STATUS = 20'h05004;
localparam logic [19:0] R_ACQ_CONFIG = 20'h05008;
localparam logic [19:0] R_ACQ_CENTER = 20'h0500C;
localparam logic [19:0] R_ACQ_SEARCH = 20'h05010;
localparam logic [19:0] R_ACQ_SNAP_INDEX_LO = 20'h05014;
localparam logic [19:0] R_ACQ_SNAP_INDEX_HI = 20'h05018;
localparam logic [19:0] R_ACQ_SNAP_PHASE = 20'h0501C;
localparam logic [19:0] R_ACQ_RESULT_POSITION = 20'h05020;
localparam logic [19:0] R_ACQ_RESULT_PEAK = 20'h05024;
localparam logic [19:0] R_ACQ_RESULT_PREVIOUS = 20'h05028;
localparam logic [19:0] R_ACQ_RESULT_NEXT = 20'h0502C;
localparam logic [19:0] R_ACQ_RESULT_SECOND = 20'h05030;
localparam logic [19:0] R_ACQ_RESULT_SECOND_PHASE = 20'h05034;
localparam logic [19:0] R_ACQ_RESULT_SUM_LO = 20'h05038;
localparam logic [19:0] R_ACQ_RESULT_SUM_HI = 20'h0503C;
localparam logic [19:0] R_ACQ_RESULT_CYCLES = 20'h05040;
localparam logic [19:0] R_ACQ_RESULT_REFINED_PHASE = 20'h05044;
localparam logic [19:0] R_ACQ_RESULT_REFINED_DOPPLER = 20'h05048;

localparam int unsigned ACQ_CAPTURING = 0;
localparam int unsigned ACQ_SNAPSHOT = 1;
localparam int unsigned ACQ_SEARCHING = 2;
localparam int unsigned ACQ_QUEUE_FULL = 3;
localparam int unsigned ACQ_DISCONTINUITY = 7;
localparam int unsigned ACQ_IRQ_BIT = 10;

// Acquisition record types and sizes
localparam int unsigned ACQ_REC_RESULT = 4;
localparam int unsigned ACQ_REC_SURFACE = 5;
localparam int unsigned ACQ_FFT_POINTS = 16384;
localparam int unsigned ACQ_MAX_BINS = 81;
localparam real ACQ_BIN_HZ = 250.0;
