/* Bobr-BBP engine model */

#ifndef BBP_ENGINE_H
#define BBP_ENGINE_H

#include "bbp_model_internal.h"

#ifdef __cplusplus
extern "C" {
#endif

#define BBP_MASK48 0xffffffffffffull
#define BBP_TAP_LINE 128
#define BBP_WORD_SAMPLES 6
#define BBP_DUMP_KEEP 64
/* Lock results for measurement sets
 * A set waits while any update waits for a command choice, and other channels' updates go on, so
 * the answer at its latch can be many updates old. */
#define BBP_RESULTS_KEEP 64
/* Lock results for direct queries */
#define BBP_RESULTS_DESIGN 2
#define BBP_COAST_KEEP 64
#define BBP_RUN_LIMIT (1ll << 25)
#define BBP_SNAP_KEEP 64
#define BBP_TRAIL_SAMPLES (3 * 4092)
#define BBP_LOOP_QUEUE 16

#define BBP_STOP_KEEP 4
#define BBP_REPORT_KEEP 256

/* Command write slack
 * A record check or a measurement set can take the model up to two blocks past the time base. */
#define BBP_COMMAND_LEAD (2 * 4092)
#define BBP_DECISIONS 64

/* Last command updates
 * A correlation record of one of them, checked after the next command write, must not count as that
 * command's choice. */
#define BBP_SERVED_KEEP 8
#define BBP_SYNC_MAX 32

/* Shadow entry kinds */
enum { BBP_SH_NONE = 0, BBP_SH_START = 1, BBP_SH_UPDATE = 2, BBP_SH_STOP = 3 };

/* Loop channel states */
enum { BBP_LOOP_STOPPED = 0, BBP_LOOP_STARTING = 1, BBP_LOOP_RUNNING = 2 };

/* Command opcodes */
enum { BBP_CMD_START = 1, BBP_CMD_STOP = 2, BBP_CMD_RETUNE = 3, BBP_CMD_SECONDARY = 4,
       BBP_CMD_PROFILE = 5 };

typedef struct {
  int kind;
  int seq;
  int gen;
  long long start_block;
  int code_chip;
  uint64_t code_frac;
  int ovl_index;
  int64_t carr_fcw;
  uint64_t rate_int;
  int rate_rem;
  uint64_t block_int;
  int block_rem;
  int ovl_set;
} bbp_shadow;

typedef struct {
  int mode;
  int c_pll_p, s_pll_p;
  int c_pll_i, s_pll_i;
  int c_pll_a, s_pll_a;
  int c_fll, s_fll;
  int c_dll, s_dll;
  int cn0_shift;
  int cn0_offset;
  int cn0_threshold;
  int pli_threshold;
  int slip_threshold;
  int prompt_pll;
  int prompt_cn0;
  int cboc_v;
  int cboc_w;
} bbp_loop_profile;

typedef struct {
  int valid;
  long long boundary_time;
  int cn0;
  int pli;
  int phase_lock;
  int code_lock;
  int bit_sync;
  int bit_offset;
  int sym_lock;
  int sym_offset;
  int slip;
  int slip_count;
} bbp_lock_result;

typedef struct {
  int phase_lock;
  int code_lock;
  int slip;
  int dph_valid;
  int dph;
  int ph;
  uint64_t mag_p;
  uint64_t mag_n;
  uint32_t epoch;
  int ovl_index;
  int sign_p;
  int sign_dp;
} bbp_lock_input;

/* Synchronization settings */
typedef struct {
  int bit_en;
  int bit_source;
  int sym_en;
  int sym_source;
  int sym_length;
  uint32_t pattern;
  int bit_window;
  int bit_min;
  int bit_margin;
  int sym_window;
  int sym_min;
  int sym_margin;
} bbp_sync_settings;

/* Bit and symbol synchronization state */
typedef struct {
  int prev_valid;
  uint32_t prev_epoch;
  int prev_sign[2];
  int bins[20];
  int bit_count;
  int bit_sync;
  int bit_offset;
  int period_sum[BBP_SYNC_MAX];
  int score[BBP_SYNC_MAX];
  int sym_count;
  int sym_lock;
  int sym_offset;
  uint32_t sym_epoch;
  int sym_index;
} bbp_sync_state;

/* Pending command outcome */
typedef struct {
  int valid;
  int gen;
  uint32_t epoch;
  int opcode;
} bbp_decision;

typedef struct {
  int valid;
  long long latch;
  int active;
  int gen;
  int overrun;
  int discontinuity;
  uint64_t carr_frac;
  uint32_t carr_cycles;
  int64_t carr_fcw;
  uint64_t code_frac;
  int code_chip;
  int ovl_index;
  uint32_t epoch;
  bbp_lock_result lock;
} bbp_snapshot;

typedef struct {
  /* Configuration */
  bbp_chan_cfg cfg;
  int corr_rec_en;

  /* Loop engine */
  int loop_state;
  int loop_gen;
  int loop_seq;
  int64_t w;
  int64_t v;
  int prev_valid;
  int prev_phi;
  int loop_band;
  int loop_div;
  int loop_profile;
  int next_profile_pending;
  int late_next;
  int cmd_pending;
  int cmd_kind;
  long long cmd_time;
  int64_t cmd_fcw;
  int cmd_profile;
  int cmd_last_op;
  int cmd_last_result;
  int cmd_last_by_update;
  int cmd_last_seq;
  uint32_t cmd_last_epoch;
  int cmd_undecided;
  uint32_t cmd_epoch_arg;
  int cmd_index;
  int cmd_ovl_len;
  int cmd_periods;
  bbp_decision decisions[BBP_DECISIONS];
  int decision_next;
  bbp_decision served[BBP_SERVED_KEEP];
  int served_next;
  int taken_valid;
  int taken_gen;
  uint32_t taken_epoch;
  int report_valid;
  int report_gen;
  uint32_t report_epoch;
  int started;
  long long updates;
  int late_updates;

  /* Lock engine */
  int lock_first;
  uint64_t avg_p;
  uint64_t avg_n;
  uint64_t avg_ph;
  int last_phase_lock;
  int slip_count;
  int slip_answered;
  bbp_lock_result results[BBP_RESULTS_KEEP];
  bbp_sync_settings sync_cfg;
  bbp_sync_state sync;

  /* Shadow entry presented to the slice */
  bbp_shadow shadow;
  int shadow_valid;

  /* Slice: run state */
  int start_pending;
  int active;
  int slice_gen;
  long long start_sample;
  long long stop_block;
  long long stop_expect[BBP_STOP_KEEP];
  int stop_expect_count;
  long long stop_seen;
  long long stop_open;
  long long stop_open_write;
  int last_seq;
  long long time;
  int first_integration;
  int integ_disc;
  int integ_overrun;
  long long coast_end;
  long long coast_blocks[BBP_COAST_KEEP];
  int coast_count;
  long long snap_next;
  bbp_snapshot snaps[BBP_SNAP_KEEP];

  /* Slice: carrier NCO */
  uint64_t carr_frac;
  uint32_t carr_cycles;
  int64_t fcw;

  /* Slice: code NCO and counters */
  long long step;
  long long first_step;
  int chip;
  uint64_t code_frac;
  int rem;
  uint64_t rate_int;
  int rate_rem;
  int div;
  uint64_t block_int;
  int block_rem;
  uint32_t epoch;
  int ovl_index;
  int ovl_data_index;
  int periods;
  uint16_t tap_bits[BBP_TAP_LINE];
  int8_t tap_value[BBP_TAP_LINE][4];
  int tap_chip[BBP_TAP_LINE];
  uint64_t tap_frac[BBP_TAP_LINE];
  uint32_t tap_epoch[BBP_TAP_LINE];
  int tap_ovl[BBP_TAP_LINE];

  /* Slice: correlators */
  int32_t sum_i[BBP_NUM_CORR];
  int32_t sum_q[BBP_NUM_CORR];
  uint32_t lfsr;

  /* Boundary waiting for the prompt */
  int boundary_pending;
  long long boundary_time;
  uint32_t boundary_epoch;
  int boundary_ovl;
  int boundary_seq;

  /* Waiting dumps */
  bbp_dump loop_queue[BBP_LOOP_QUEUE];
  int loop_count;
  int loop_blocked;
  long long design_done;

  /* Unpaired update boundaries */
  long long reported[BBP_REPORT_KEEP];
  int reported_count;
  long long made[BBP_REPORT_KEEP];
  int made_count;

  /* Dumps kept for the API */
  bbp_dump dumps[BBP_DUMP_KEEP];
  int dump_head;
  int dump_count;
} bbp_channel;

typedef struct {
  int dc_shift;
  int thresholds[4];
  long long regs[32];
} bbp_fe_state;

struct bbp_engine {
  bbp_model *model;
  long long time;
  int64_t fcw_if[BBP_MAX_BANDS];
  bbp_rep_profile profiles[BBP_REP_PROFILES];
  bbp_loop_profile loop_profiles[BBP_LOOP_PROFILES];
  bbp_channel channels[BBP_CHANNELS];
  void *fe;
  uint8_t *fe_buf[BBP_MAX_BANDS];
  long long fe_time;
  int fe_word_breaks;
  long long restore_block;
  int design_reports;
  int meas_waiting;

  /* Measurement latch */
  int meas_enable;
  long long meas_enable_time;
  int meas_stopping;
  long long meas_period_ms;
  long long meas_offset_blocks;
  long long meas_offset_sample;
  long long meas_first;
  long long meas_step;
  long long meas_emitted;
  long long meas_last;
  long long meas_sets;
  long long meas_prev_latch;

  /* Expected records and the current dump */
  bbp_record *records_head;
  bbp_record *records_tail;
  bbp_dump current_dump;
  int current_valid;
  bbp_lock_result lock_answer;
  int loop_only;
  char error[1024];
};

/* Engine */
int bbp_engine_fe_set(bbp_engine *engine, int band, const char *field, long long value);
int bbp_engine_profile_set(bbp_engine *engine, int profile, const char *field, long long value);
int bbp_engine_loop_profile_set(bbp_engine *engine, int profile, const char *field,
                                long long value);
int bbp_engine_channel_set(bbp_engine *engine, int channel, const char *field, long long value);
int bbp_engine_start(bbp_engine *engine, int channel, long long time_index, long long start_block,
                     int code_chip, long long code_frac, int ovl_index, long long carr_fcw);
int bbp_engine_command(bbp_engine *engine, int channel, long long time_index, const char *kind,
                       long long value, long long value2);
int bbp_engine_meas_set(bbp_engine *engine, const char *field, long long value);
int bbp_engine_run_to(bbp_engine *engine, long long time_index);
int bbp_engine_channel_to(bbp_engine *engine, int channel, long long time_index);
int bbp_engine_waiting(const bbp_engine *engine);
void bbp_engine_settle(bbp_engine *engine, int channel);
int bbp_engine_prepare(bbp_engine *engine, int type, int channel, long long sample_time);
bbp_record *bbp_engine_take(bbp_engine *engine, int type, int channel);
const bbp_record *bbp_engine_peek(bbp_engine *engine, int type, int channel);
int bbp_engine_pending(bbp_engine *engine, int type, int channel);
int bbp_engine_dump_next(bbp_engine *engine, int channel);
long long bbp_engine_dump_get(bbp_engine *engine, const char *field, int corr);
void bbp_engine_push_record(bbp_engine *engine, bbp_record *record);
void bbp_engine_withdraw(bbp_engine *engine, int channel, long long first);
void bbp_engine_unlatch(bbp_engine *engine, int channel, long long first);
void bbp_record_put(bbp_record *record, int beat, int low_bit, int width, uint64_t value);

/* Loop and lock */
void bbp_loop_start(bbp_engine *engine, int channel, long long time_index, long long start_block,
                    int code_chip, uint64_t code_frac, int ovl_index, int64_t carr_fcw);
int bbp_loop_command(bbp_engine *engine, int channel, long long time_index, int opcode,
                     int64_t fcw, int profile, long long epoch, int index);
int bbp_loop_dump(bbp_engine *engine, int channel, const bbp_dump *dump);
int bbp_loop_stop_at_once(bbp_engine *engine, int channel, long long time_index);
int bbp_loop_stopped(bbp_engine *engine, int channel, long long block);
long long bbp_loop_stop_open(const bbp_engine *engine, int channel);
long long bbp_loop_stop_unseen(const bbp_engine *engine, int channel);
void bbp_loop_decision(bbp_engine *engine, int channel, int gen, uint32_t epoch, int opcode);
int bbp_loop_report(bbp_engine *engine, int channel, long long status, long long epoch);
void bbp_engine_error(bbp_engine *engine, const char *text);
void bbp_engine_update_made(bbp_engine *engine, int channel, long long boundary_time);
void bbp_engine_stop_running(bbp_engine *engine, int channel, long long time_index);
void bbp_code_rate(int64_t fcw, int64_t fcw_if, int band, int div, int64_t dll, bbp_shadow *entry);
void bbp_cordic(int64_t i, int64_t q, uint64_t *magnitude, int *phase);
int bbp_lock_cn0(uint64_t avg_p, uint64_t avg_n, int cn0_offset);
int bbp_log2_256(uint64_t x);
bbp_lock_result bbp_lock_query(bbp_engine *engine, int channel, long long time_index, int depth);
long long bbp_loop_status(bbp_engine *engine, int channel, const char *field);
void bbp_sync_clear(bbp_sync_state *state);
void bbp_sync_update(const bbp_sync_settings *cfg, bbp_sync_state *state, const bbp_lock_input *in,
                     bbp_lock_result *result);
int bbp_sync_set(bbp_sync_settings *cfg, const char *field, long long value);

/* Front end */
void *bbp_fe_create(int num_bands);
void bbp_fe_free(void *fe);
int bbp_fe_set(void *fe, int band, const char *field, long long value);
void bbp_fe_step(void *fe, int band, int rf_i, int rf_q, int *out_i, int *out_q);
long long bbp_fe_windows(void *fe, int band);
long long bbp_fe_get(void *fe, int band, const char *field);
long long bbp_fe_stat(void *fe, int band, long long window, const char *field);
long long bbp_engine_fe_time(const bbp_engine *engine);
int bbp_engine_fe_sample(bbp_engine *engine, int band, long long t);
int bbp_engine_fe_stat(bbp_engine *engine, int band, long long window, const char *field,
                       long long *value);

#ifdef __cplusplus
}
#endif

#endif
