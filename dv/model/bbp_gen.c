/* Bobr-BBP signal generator */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "bbp_model_internal.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

/* Random numbers */

uint64_t bbp_splitmix64(uint64_t *state) {
  uint64_t z = (*state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

uint64_t bbp_hash64(uint64_t a, uint64_t b, uint64_t c) {
  uint64_t state = a;
  uint64_t x = bbp_splitmix64(&state);
  state = x ^ b;
  x = bbp_splitmix64(&state);
  state = x ^ c;
  return bbp_splitmix64(&state);
}

void bbp_rng_seed(bbp_rng *rng, uint64_t seed, uint64_t stream) {
  uint64_t state = bbp_hash64(seed, stream, 0x5eedull);
  for (int k = 0; k < 4; k++) rng->s[k] = bbp_splitmix64(&state);
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

uint64_t bbp_rng_next(bbp_rng *rng) {
  uint64_t *s = rng->s;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

double bbp_rng_uniform(bbp_rng *rng) {
  return (double)(bbp_rng_next(rng) >> 11) * (1.0 / 9007199254740992.0);
}

/* Draw a Gaussian pair
 * Box-Muller is used without caching so that a stream is consumed two words per draw. */
double bbp_rng_gauss(bbp_rng *rng) {
  double u1 = bbp_rng_uniform(rng);
  double u2 = bbp_rng_uniform(rng);
  if (u1 < 1e-300) u1 = 1e-300;
  return sqrt(-2.0 * log(u1)) * cos(2.0 * M_PI * u2);
}

/* Bands and presets */

int bbp_band_k(int band) {
  static const int k[BBP_MAX_BANDS] = {154, 115, 120};
  return (band >= 0 && band < BBP_MAX_BANDS) ? k[band] : 154;
}

/* Place L1C BOC(6,1) slots
 * Slots 0, 4, 6 and 29 of every 33 chips. */
#define BBP_TMBOC_MASK ((1ull << 0) | (1ull << 4) | (1ull << 6) | (1ull << 29))

void bbp_gen_sat_defaults(bbp_sat *sat, int band, int kind) {
  int k = bbp_band_k(band);
  memset(sat, 0, sizeof(*sat));
  sat->band = band;
  sat->kind = kind;
  sat->cn0_dbhz = 45.0;
  sat->cboc_v = sqrt(10.0 / 11.0);
  sat->cboc_w = sqrt(1.0 / 11.0);
  sat->pilot_share = 0.5;
  sat->tm_mask = BBP_TMBOC_MASK;
  sat->tm_period = 33;
  sat->data_bits = 1;
  sat->symbol_epochs = 1;
  sat->chip_div = k * 10.0;

  switch (kind) {
    case BBP_SIG_BPSK1:
      sat->pilot_share = 1.0;
      sat->symbol_epochs = 20;
      break;
    case BBP_SIG_BPSK10:
      sat->chip_div = k;
      sat->data_phase = 0.25;
      sat->symbol_epochs = 10;
      break;
    case BBP_SIG_TMBOC:
      sat->pilot_share = 0.75;
      break;
    case BBP_SIG_L2CM:
      sat->chip_div = k * 20.0;
      sat->pilot_share = 1.0;
      break;
    default:
      break;
  }
}

/* Band-limiting filter */

/* Design the band-limiting filter
 * A 31-tap Hamming-windowed sinc with unit gain at DC, applied zero-phase so that it adds no
 * delay. */
void bbp_gen_design_fir(double *taps, double cutoff_hz) {
  double fc = cutoff_hz / BBP_SAMPLE_RATE;
  double sum = 0.0;

  for (int k = 0; k < BBP_FIR_TAPS; k++) {
    int n = k - BBP_FIR_HALF;
    double ideal = (n == 0) ? 2.0 * fc : sin(2.0 * M_PI * fc * n) / (M_PI * n);
    double window = 0.54 - 0.46 * cos(2.0 * M_PI * k / (BBP_FIR_TAPS - 1));
    taps[k] = ideal * window;
    sum += taps[k];
  }

  for (int k = 0; k < BBP_FIR_TAPS; k++) taps[k] /= sum;
}

/* Signal envelope */

static double floor_mod(double x, double m) {
  double r = fmod(x, m);
  return (r < 0.0) ? r + m : r;
}

static long long floor_div(long long a, long long b) {
  long long q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return q;
}

static int code_value(const uint8_t *code, int len, long long chip) {
  if (len <= 0) return 1;
  long long index = chip % len;
  if (index < 0) index += len;
  return code[index] ? -1 : 1;
}

static int overlay_value(const bbp_slot *slot, int base, int len, long long index) {
  if (len <= 0) return 1;
  long long bit = index % len;
  if (bit < 0) bit += len;
  return slot->ovl[(base + bit) % BBP_OVL_MAX] ? -1 : 1;
}

static double boc11(double frac) { return (frac < 0.5) ? 1.0 : -1.0; }

static double boc61(double frac) { return (((int)floor(frac * 12.0)) & 1) ? -1.0 : 1.0; }

/* Envelope of one path */
static void path_envelope(const bbp_model *model, const bbp_sat *sat, double t, double extra_delay,
                          double *re, double *im) {
  const bbp_slot *slot = model->slots[sat->slot];
  double f_carrier = bbp_band_k(sat->band) * BBP_F0;
  double f_chip = f_carrier / sat->chip_div;
  double range = sat->doppler_hz * t + 0.5 * sat->doppler_rate * t * t;
  double x = sat->code_phase + f_chip * t + range / sat->chip_div - extra_delay;

  *re = 0.0;
  *im = 0.0;
  if (slot == NULL || !slot->valid) return;

  /* Locate chip, epoch and overlay */
  double chip_floor = floor(x);
  long long chip = (long long)chip_floor;
  double frac = x - chip_floor;
  int len = slot->pilot_len > 0 ? slot->pilot_len : 1;
  long long epoch = floor_div(chip, len);
  long long chip_in_epoch = chip - epoch * len;
  long long ovl = (long long)sat->ovl_index + epoch;

  int pilot_chip = code_value(slot->pilot, slot->pilot_len, chip_in_epoch);
  int data_chip = code_value(slot->data, slot->data_len, chip_in_epoch);
  int pilot_ovl = overlay_value(slot, 0, slot->ovl_pilot_len, ovl);
  int data_ovl = overlay_value(slot, slot->ovl_data_base, slot->ovl_data_len, ovl);
  int symbol = 1;
  if (sat->data_bits) {
    long long sym_index = floor_div(ovl, sat->symbol_epochs > 0 ? sat->symbol_epochs : 1);
    symbol = (bbp_hash64(model->seed ^ 0xda7aull, (uint64_t)(sat - model->sats),
                         (uint64_t)sym_index) & 1)
                 ? -1
                 : 1;
  }

  double pilot = 0.0;
  double data = 0.0;
  double ps = sat->pilot_share;

  /* Form each component */
  switch (sat->kind) {
    case BBP_SIG_BPSK1:
      pilot = pilot_chip * pilot_ovl * symbol;
      break;
    case BBP_SIG_BPSK10:
      pilot = pilot_chip * pilot_ovl;
      data = data_chip * data_ovl * symbol;
      break;
    case BBP_SIG_BOC11:
      pilot = pilot_chip * pilot_ovl * boc11(frac);
      data = data_chip * data_ovl * symbol * boc11(frac);
      break;
    case BBP_SIG_CBOC:
      pilot = pilot_chip * pilot_ovl * (sat->cboc_v * boc11(frac) - sat->cboc_w * boc61(frac));
      data = data_chip * data_ovl * symbol *
             (sat->cboc_v * boc11(frac) + sat->cboc_w * boc61(frac));
      break;
    case BBP_SIG_TMBOC: {
      int period = (sat->tm_period >= 1 && sat->tm_period <= 33) ? sat->tm_period : 33;
      int tm_slot = (int)(chip_in_epoch % period);
      double sub = ((sat->tm_mask >> tm_slot) & 1) ? boc61(frac) : boc11(frac);
      pilot = pilot_chip * pilot_ovl * sub;
      data = data_chip * data_ovl * symbol * boc11(frac);
      break;
    }
    case BBP_SIG_L2CM:
      if (frac < 0.5) {
        pilot = pilot_chip * pilot_ovl * symbol;
      } else {
        uint64_t cl = bbp_hash64(model->seed ^ 0xc1ull, (uint64_t)sat->slot, (uint64_t)chip);
        pilot = (cl & 1) ? -1.0 : 1.0;
      }
      break;
    default:
      break;
  }

  double pilot_gain = sqrt(ps);
  double data_gain = sqrt(1.0 - ps);
  double data_angle = 2.0 * M_PI * sat->data_phase;
  *re = pilot_gain * pilot + data_gain * data * cos(data_angle);
  *im = data_gain * data * sin(data_angle);
}

/* Envelope of both paths */
void bbp_gen_envelope(const bbp_model *model, const bbp_sat *sat, double t, double *re,
                      double *im) {
  path_envelope(model, sat, t, 0.0, re, im);
  if (sat->mp_amp != 0.0) {
    double mre, mim;
    double angle = 2.0 * M_PI * sat->mp_phase;
    double c = cos(angle) * sat->mp_amp;
    double s = sin(angle) * sat->mp_amp;
    path_envelope(model, sat, t, sat->mp_delay, &mre, &mim);
    *re += mre * c - mim * s;
    *im += mre * s + mim * c;
  }
}

/* Scale to the C/N0 */
double bbp_gen_amplitude(const bbp_model *model, const bbp_sat *sat) {
  double sigma = model->bands[sat->band].noise_rms;
  double cn0 = pow(10.0, sat->cn0_dbhz / 10.0);
  return sigma * sqrt(2.0 * cn0 / BBP_SAMPLE_RATE);
}

/* Sample generation */

void bbp_gen_init(bbp_model *model) {
  for (int b = 0; b < BBP_MAX_BANDS; b++) {
    bbp_gen_band *band = &model->bands[b];
    memset(band, 0, sizeof(*band));
    band->noise_rms = 2.0;
    band->noise_on = 1;
    band->cutoff_hz = 12.0e6;
    bbp_rng_seed(&band->noise_rng, model->seed, 0x100 + b);
    bbp_rng_seed(&band->pulse_rng, model->seed, 0x200 + b);
    if (b < model->num_bands) band->hist = (uint8_t *)calloc(BBP_HIST_SIZE, 1);
  }
  model->gen_count = 0;
  model->rf_cursor = 0;
}

void bbp_gen_free(bbp_model *model) {
  for (int b = 0; b < BBP_MAX_BANDS; b++) {
    free(model->bands[b].hist);
    model->bands[b].hist = NULL;
  }
}

/* Sum a band's satellites
 * Each sample is averaged over four sub-samples. */
static void clean_signal(const bbp_model *model, int band, long long n, double *re, double *im) {
  const bbp_gen_band *gb = &model->bands[band];
  double sum_re = 0.0;
  double sum_im = 0.0;

  for (int s = 0; s < model->num_sats; s++) {
    const bbp_sat *sat = &model->sats[s];
    if (sat->band != band) continue;
    double amp = bbp_gen_amplitude(model, sat) / BBP_OVERSAMPLE;
    double f = gb->if_hz + sat->doppler_hz;

    for (int k = 0; k < BBP_OVERSAMPLE; k++) {
      double t = ((double)n + (k + 0.5) / BBP_OVERSAMPLE - 0.5) / BBP_SAMPLE_RATE;
      double env_re, env_im;
      bbp_gen_envelope(model, sat, t, &env_re, &env_im);
      double cycles = sat->carrier_phase + f * t + 0.5 * sat->doppler_rate * t * t;
      double angle = 2.0 * M_PI * floor_mod(cycles, 1.0);
      double c = cos(angle);
      double si = sin(angle);
      sum_re += amp * (env_re * c - env_im * si);
      sum_im += amp * (env_re * si + env_im * c);
    }
  }

  *re = sum_re;
  *im = sum_im;
}

static int quantize(double x) {
  double r = floor(x + 0.5);
  if (r > 7.0) r = 7.0;
  if (r < -8.0) r = -8.0;
  return (int)r;
}

/* Produce the next sample */
static void generate_one(bbp_model *model) {
  long long n = model->gen_count;

  for (int b = 0; b < model->num_bands; b++) {
    bbp_gen_band *gb = &model->bands[b];

    /* Fill the lookahead ring */
    if (!gb->fir_ready) {
      bbp_gen_design_fir(gb->fir, gb->cutoff_hz > 0.0 ? gb->cutoff_hz : BBP_SAMPLE_RATE / 2);
      gb->fir_ready = 1;
    }
    while (gb->sig_count <= n + BBP_FIR_HALF) {
      long long m = gb->sig_count;
      double re = 0.0, im = 0.0;
      if (m >= 0) clean_signal(model, b, m, &re, &im);
      gb->sig_re[m & (BBP_SIG_RING - 1)] = re;
      gb->sig_im[m & (BBP_SIG_RING - 1)] = im;
      gb->sig_count++;
    }

    /* Band-limit */
    double re = 0.0, im = 0.0;
    if (gb->cutoff_hz > 0.0) {
      for (int k = 0; k < BBP_FIR_TAPS; k++) {
        long long m = n + BBP_FIR_HALF - k;
        if (m < 0) continue;
        re += gb->fir[k] * gb->sig_re[m & (BBP_SIG_RING - 1)];
        im += gb->fir[k] * gb->sig_im[m & (BBP_SIG_RING - 1)];
      }
    } else {
      re = gb->sig_re[n & (BBP_SIG_RING - 1)];
      im = gb->sig_im[n & (BBP_SIG_RING - 1)];
    }

    /* Add noise, jammer and pulses */
    double noise_re = bbp_rng_gauss(&gb->noise_rng);
    double noise_im = bbp_rng_gauss(&gb->noise_rng);
    if (gb->noise_on) {
      re += gb->noise_rms * noise_re;
      im += gb->noise_rms * noise_im;
    }
    if (gb->jammer_amp != 0.0) {
      double cycles = floor_mod(gb->jammer_hz * ((double)n / BBP_SAMPLE_RATE), 1.0);
      re += gb->jammer_amp * cos(2.0 * M_PI * cycles);
      im += gb->jammer_amp * sin(2.0 * M_PI * cycles);
    }
    if (gb->jammer2_amp != 0.0) {
      double cycles = floor_mod(gb->jammer2_hz * ((double)n / BBP_SAMPLE_RATE), 1.0);
      re += gb->jammer2_amp * cos(2.0 * M_PI * cycles);
      im += gb->jammer2_amp * sin(2.0 * M_PI * cycles);
    }
    if (gb->pulse_period > 0 && gb->pulse_width > 0 && n >= gb->pulse_first) {
      long long phase = (n - gb->pulse_first) % gb->pulse_period;
      if (phase < gb->pulse_width) {
        re += gb->pulse_amp * bbp_rng_gauss(&gb->pulse_rng);
        im += gb->pulse_amp * bbp_rng_gauss(&gb->pulse_rng);
      }
    }

    /* Quantize to 4-bit two's complement */
    int qi = quantize(re);
    int qq = quantize(im);
    gb->hist[n & (BBP_HIST_SIZE - 1)] = (uint8_t)(((qi & 0xf) << 4) | (qq & 0xf));
  }

  model->gen_count++;
}

/* Refuse to overrun the history */
int bbp_gen_ensure(bbp_model *model, long long gen_index) {
  if (gen_index < model->gen_count - (long long)BBP_HIST_SIZE) return -1;
  long long limit = model->rf_cursor + (long long)BBP_HIST_SIZE - 1;
  if (model->rf_cursor > 0 && gen_index >= limit) return -1;
  while (model->gen_count <= gen_index) generate_one(model);
  return 0;
}

int bbp_gen_sample(bbp_model *model, int band, long long gen_index, int *i, int *q) {
  if (band < 0 || band >= model->num_bands) return -1;
  if (bbp_gen_ensure(model, gen_index) < 0) return -1;
  uint8_t packed = model->bands[band].hist[gen_index & (BBP_HIST_SIZE - 1)];
  int vi = packed >> 4;
  int vq = packed & 0xf;
  *i = (vi >= 8) ? vi - 16 : vi;
  *q = (vq >= 8) ? vq - 16 : vq;
  return 0;
}

long long bbp_gen_of_time(const bbp_model *model, long long time_index) {
  long long gen = time_index;
  for (int k = 0; k < model->map_count; k++) {
    if (model->map_time[k] <= time_index) {
      gen = model->map_gen[k] + (time_index - model->map_time[k]);
    }
  }
  return gen;
}
