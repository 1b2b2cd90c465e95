// Lock engine types

package bbp_lock_pkg;
  import bbp_pkg::*;

  localparam int unsigned AVG_W = LOOP_MAG_W + 4;
  localparam int unsigned AVG_PH_W = LOOP_PHASE_W + 5;

  typedef struct packed {
    logic        valid;
    logic [7:0]  slips;
    lock_state_t state;
  } lock_result_t;

  // Averages of the C/N0 and PLI estimators
  typedef struct packed {
    logic [AVG_W-1:0]    prompt;
    logic [AVG_W-1:0]    noise;
    logic [AVG_PH_W-1:0] phase;
  } lock_avg_t;

  // Counters, symbol position and newest result
  typedef struct packed {
    logic [15:0]        updates;
    logic [7:0]         lates;
    logic [7:0]         slips;
    logic [EPOCH_W-1:0] sym_epoch;
    logic [OVL_W-1:0]   sym_index;
    lock_result_t       newest;
  } lock_tally_t;

  typedef struct packed {
    lock_avg_t   average;
    lock_tally_t tally;
  } lock_chan_t;

  // Counters with the newest and the previous result
  typedef struct packed {
    lock_tally_t  tally;
    lock_result_t older;
  } lock_pair_t;

  // Steps of one update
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

endpackage
