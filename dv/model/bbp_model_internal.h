/* Bobr-BBP model internals */

#ifndef BBP_MODEL_INTERNAL_H
#define BBP_MODEL_INTERNAL_H

#include <stddef.h>
#include <stdint.h>

#include "bbp_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define BBP_MAX_BANDS 3
#define BBP_MAX_SATS 64
#define BBP_SLOTS 48
#define BBP_CODE_MAX 10230
#define BBP_OVL_MAX 2048
#define BBP_SLOT_WORDS 1024
#define BBP_PILOT_BASE 0
#define BBP_DATA_BASE 320
#define BBP_OVL_BASE 640
#define BBP_CHANNELS 128
#define BBP_REP_PROFILES 8
#define BBP_LOOP_PROFILES 8
#define BBP_NUM_CORR 8
#define BBP_BLOCK_SAMPLES 4092
#define BBP_SAMPLE_RATE 40.92e6
#define BBP_F0 10.23e6

/* RF history depth per band */
#define BBP_HIST_BITS 23
#define BBP_HIST_SIZE (1u << BBP_HIST_BITS)

/* Filter lookahead */
#define BBP_FIR_TAPS 31
#define BBP_FIR_HALF 15
#define BBP_SIG_RING 64
#define BBP_OVERSAMPLE 4

#define BBP_REC_MAX_BEATS 16

/* Random numbers */
typedef struct {
  uint64_t s[4];
} bbp_rng;

uint64_t bbp_splitmix64(uint64_t *state);
uint64_t bbp_hash64(uint64_t a, uint64_t b, uint64_t c);
void bbp_rng_seed(bbp_rng *rng, uint64_t seed, uint64_t stream);
uint64_t bbp_rng_next(bbp_rng *rng);
double bbp_rng_uniform(bbp_rng *rng);
double bbp_rng_gauss(bbp_rng *rng);

/* Codes of one slot */
typedef struct {
  int valid;
  int pilot_len;
  int data_len;
  int ovl_pilot_len;
  int ovl_data_len;
  int ovl_data_base;
  uint8_t pilot[BBP_CODE_MAX];
  uint8_t data[BBP_CODE_MAX];
  uint8_t ovl[BBP_OVL_MAX];
} bbp_slot;

/* One satellite of the scenario */
typedef struct {
  int band;
  int slot;
  int kind;
  double cn0_dbhz;
  double doppler_hz;
  double doppler_rate;
  double code_phase;
  double ovl_index;
  double carrier_phase;
  double chip_div;
  double cboc_v;
  double cboc_w;
  double pilot_share;
  uint64_t tm_mask;
  int tm_period;
  double data_phase;
  int data_bits;
  int symbol_epochs;
  double mp_amp;
  double mp_delay;
  double mp_phase;
} bbp_sat;

/* Generator state of one band */
typedef struct {
  double noise_rms;
  int noise_on;
  double if_hz;
  double cutoff_hz;
  double jammer_hz;
  double jammer_amp;
  double jammer2_hz;
  double jammer2_amp;
  long long pulse_first;
  long long pulse_period;
  long long pulse_width;
  double pulse_amp;
  double fir[BBP_FIR_TAPS];
  int fir_ready;
  bbp_rng noise_rng;
  bbp_rng pulse_rng;
  double sig_re[BBP_SIG_RING];
  double sig_im[BBP_SIG_RING];
  long long sig_count;
  uint8_t *hist;
} bbp_gen_band;

/* Replica profile */
typedef struct {
  int el_mode;
  int el_neg;
  int p_mode;
  int p_neg;
  int d_mode;
  int d_neg;
  uint64_t tm_mask;
  int tm_period;
  int cboc_v;
  int cboc_w;
  int tap_early;
  int tap_prompt;
  int tap_late;
  int tap_very_late;
} bbp_rep_profile;

/* Channel configuration */
typedef struct {
  int band;
  int slot;
  int code_len;
  int data_en;
  int ovl_pilot_len;
  int ovl_data_len;
  int ovl_data_base;
  int code_div;
  int rep_profile;
  int loop_profile;
  int int_periods;
  int corr_rec_en;
} bbp_chan_cfg;

/* One integration dump */
typedef struct {
  int channel;
  int gen;
  int seq;
  long long boundary_time;
  long long epoch;
  int ovl_index;
  int flags;
  int64_t sum_i[BBP_NUM_CORR];
  int64_t sum_q[BBP_NUM_CORR];
} bbp_dump;

/* Expected record */
typedef struct bbp_record {
  int type;
  int channel;
  int beats;
  uint32_t data[BBP_REC_MAX_BEATS][4];
  struct bbp_record *next;
} bbp_record;

typedef struct bbp_engine bbp_engine;

/* Analytic correlator state */
typedef struct {
  int kind;
  double cn0_dbhz;
  double samples;
  double noise_rms;
  double phase;
  double freq;
  double code;
  double mp_amp;
  double mp_delay;
  double mp_phase;
  double cboc_v;
  double cboc_w;
  double pilot_share;
  double alpha;
  double spacing;
  double very_spacing;
  double cutoff_hz;
  int noise;
  int data_bits;
  double scale;
  double value[BBP_NUM_CORR][2];
  double noisy[BBP_NUM_CORR][2];
  bbp_rng rng;
} bbp_analytic;

/* The model */
typedef struct {
  uint64_t seed;
  int num_bands;
  bbp_slot *slots[BBP_SLOTS];
  bbp_sat sats[BBP_MAX_SATS];
  int num_sats;
  bbp_gen_band bands[BBP_MAX_BANDS];
  long long gen_count;
  long long rf_cursor;
  long long map_time[64];
  long long map_gen[64];
  int map_count;
  bbp_engine *engine;
  int design_reports;
  bbp_analytic analytic;
  uint32_t observed[BBP_REC_MAX_BEATS][4];
  int observed_beats;
  char diff[4096];
  char error_copy[1024];
} bbp_model;

/* Generator */
int bbp_band_k(int band);
void bbp_gen_init(bbp_model *model);
void bbp_gen_free(bbp_model *model);
void bbp_gen_sat_defaults(bbp_sat *sat, int band, int kind);
int bbp_gen_ensure(bbp_model *model, long long gen_index);
int bbp_gen_sample(bbp_model *model, int band, long long gen_index, int *i, int *q);
double bbp_gen_amplitude(const bbp_model *model, const bbp_sat *sat);
void bbp_gen_envelope(const bbp_model *model, const bbp_sat *sat, double t, double *re,
                      double *im);
void bbp_gen_design_fir(double *taps, double cutoff_hz);
long long bbp_gen_of_time(const bbp_model *model, long long time_index);

/* Engine */
bbp_engine *bbp_engine_create(bbp_model *model);
void bbp_engine_free(bbp_engine *engine);

/* Analytic mode */
void bbp_analytic_init(bbp_analytic *analytic, uint64_t seed);

#ifdef __cplusplus
}
#endif

#endif
