// Clocks, resets, RF and side pins seen by the testbench

// The classes drive and read these signals through virtual interfaces, which lint cannot see.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface bbp_tb_pins_if;
  import bbp_pkg::*;

  localparam int unsigned FE_TRACE_SAMPLES = 1 << 20;
  localparam int unsigned UPDATE_KEEP = 64;

  logic clk;
  logic clk_sample;
  logic rst_n;
  logic rst_sample_n;
  logic [MAX_BANDS-1:0][RF_W-1:0] rf_i;
  logic [MAX_BANDS-1:0][RF_W-1:0] rf_q;
  logic irq;
  logic pps_out;
  logic time_mark_in;
  longint unsigned cycle;
  longint unsigned sample_edge;
  realtime sample_edge_time;
  real sample_period_scale = 1.0;

  // Front-end samples of one band
  int unsigned fe_trace_band;
  longint unsigned fe_trace_from;
  longint unsigned fe_index;
  logic [SAMPLE_BITS-1:0] fe_trace[FE_TRACE_SAMPLES];

  // Coasted rounds
  int unsigned coasts;
  int unsigned coast_round[256];
  longint unsigned coast_block[256];
  logic [MAX_SLICES-1:0] coast_slices[256];

  // Rounds run
  localparam int unsigned RUN_KEEP = 2048;
  int unsigned runs;
  int unsigned run_round[RUN_KEEP];
  longint unsigned run_block[RUN_KEEP];
  bit run_coasted[RUN_KEEP];

  // Restores, starts and stops
  int unsigned restores;
  int unsigned restore_round;
  longint unsigned restore_block;
  int unsigned starts[MAX_CHANNELS];
  longint unsigned start_block[MAX_CHANNELS];
  int unsigned stop_events;
  int unsigned stop_channel[256];
  longint unsigned stop_block[256];

  // Dumps, stop entries and coasts
  int unsigned dumps;
  longint unsigned dump_cycle[4];
  int unsigned stop_entries;
  int unsigned stop_entry_channel;
  bit coasting;

  // Lock engine updates
  int unsigned updates[MAX_CHANNELS];
  longint unsigned update_time[MAX_CHANNELS][UPDATE_KEEP];
endinterface
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
