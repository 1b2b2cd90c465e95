/* Bobr-BBP analytic correlator mode */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "bbp_model_internal.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

/* Chip grid and spectrum size
 * Chip waveforms change only on twelfths of a chip, so the cross-correlation on this grid is exact
 * and piecewise linear between points. */
#define GRID 960
#define LAGS (2 * GRID + 1)
#define FFT_SIZE 16384

/* Chip waveform basis */
#define BASIS 4

typedef struct {
  double freq;
  double signal[BASIS];
  double data[BASIS];
  double replica[BBP_NUM_CORR][BASIS];
} chip_class;

typedef struct {
  int count;
  chip_class classes[4];
} chip_mix;

static double basis_corr[BASIS][BASIS][LAGS];
static int basis_ready;

static double basis_value(int basis, int j) {
  double x = (j + 0.5) / GRID;
  switch (basis) {
    case 0:
      return 1.0;
    case 1:
      return x < 0.5 ? 1.0 : -1.0;
    case 2:
      return (((int)floor(x * 12.0)) & 1) ? -1.0 : 1.0;
    default:
      return x < 0.5 ? 1.0 : 0.0;
  }
}

/* Tabulate the basis correlations
 * C[a][b](m) = (1/GRID) sum_j g_a[j] g_b[j-m] for lags -GRID..GRID. */
static void build_basis(void) {
  static double wave[BASIS][GRID];
  if (basis_ready) return;
  for (int a = 0; a < BASIS; a++) {
    for (int j = 0; j < GRID; j++) wave[a][j] = basis_value(a, j);
  }
  for (int a = 0; a < BASIS; a++) {
    for (int b = 0; b < BASIS; b++) {
      for (int m = -GRID; m <= GRID; m++) {
        double sum = 0.0;
        for (int j = 0; j < GRID; j++) {
          int k = j - m;
          if (k >= 0 && k < GRID) sum += wave[a][j] * wave[b][k];
        }
        basis_corr[a][b][m + GRID] = sum / GRID;
      }
    }
  }
  basis_ready = 1;
}

/* Radix-2 FFT in place */
static void fft(double *re, double *im, int n) {
  for (int i = 1, j = 0; i < n; i++) {
    int bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) {
      double t = re[i];
      re[i] = re[j];
      re[j] = t;
      t = im[i];
      im[i] = im[j];
      im[j] = t;
    }
  }
  for (int len = 2; len <= n; len <<= 1) {
    double angle = -2.0 * M_PI / len;
    for (int i = 0; i < n; i += len) {
      for (int k = 0; k < len / 2; k++) {
        double wr = cos(angle * k), wi = sin(angle * k);
        double xr = re[i + k + len / 2], xi = im[i + k + len / 2];
        double tr = xr * wr - xi * wi, ti = xr * wi + xi * wr;
        re[i + k + len / 2] = re[i + k] - tr;
        im[i + k + len / 2] = im[i + k] - ti;
        re[i + k] += tr;
        im[i + k] += ti;
      }
    }
  }
}

/* Band-limited cross-correlation */
typedef struct {
  double grid[LAGS];
  int bins;
  double spec_re[FFT_SIZE / 2];
  double spec_im[FFT_SIZE / 2];
} corr_func;

static void corr_combine(corr_func *out, const chip_mix *mix, int signal_is_data, int corr_a,
                         int corr_b, double cutoff_cycles_per_chip) {
  memset(out, 0, sizeof(*out));
  for (int c = 0; c < mix->count; c++) {
    const chip_class *cls = &mix->classes[c];
    const double *wa;
    if (corr_a < 0) wa = signal_is_data ? cls->data : cls->signal;
    else wa = cls->replica[corr_a];
    const double *wb = cls->replica[corr_b];
    for (int a = 0; a < BASIS; a++) {
      for (int b = 0; b < BASIS; b++) {
        double w = cls->freq * wa[a] * wb[b];
        if (w == 0.0) continue;
        for (int m = 0; m < LAGS; m++) out->grid[m] += w * basis_corr[a][b][m];
      }
    }
  }

  out->bins = 0;
  if (cutoff_cycles_per_chip <= 0.0) return;

  /* Keep the spectrum inside the cutoff */
  static double re[FFT_SIZE], im[FFT_SIZE];
  memset(re, 0, sizeof(re));
  memset(im, 0, sizeof(im));
  for (int m = -GRID; m <= GRID; m++) re[(m + FFT_SIZE) % FFT_SIZE] = out->grid[m + GRID];
  fft(re, im, FFT_SIZE);
  int bins = (int)floor(cutoff_cycles_per_chip * FFT_SIZE / GRID);
  if (bins >= FFT_SIZE / 2) bins = FFT_SIZE / 2 - 1;
  for (int k = 0; k <= bins; k++) {
    out->spec_re[k] = re[k];
    out->spec_im[k] = im[k];
  }
  out->bins = bins + 1;
}

static double corr_eval(const corr_func *f, double tau) {
  if (f->bins == 0) {
    double x = tau * GRID;
    if (x <= -GRID || x >= GRID) return 0.0;
    double base = floor(x);
    int m = (int)base + GRID;
    double frac = x - base;
    double next = (m + 1 < LAGS) ? f->grid[m + 1] : 0.0;
    return f->grid[m] * (1.0 - frac) + next * frac;
  }
  double sum = f->spec_re[0];
  for (int k = 1; k < f->bins; k++) {
    double angle = 2.0 * M_PI * k * (double)GRID / FFT_SIZE * tau;
    sum += 2.0 * (f->spec_re[k] * cos(angle) - f->spec_im[k] * sin(angle));
  }
  return sum / FFT_SIZE;
}

/* Mixes per kind */

static void set_all(double *w, double rect, double b11, double b61, double gate) {
  w[0] = rect;
  w[1] = b11;
  w[2] = b61;
  w[3] = gate;
}

static void build_mix(const bbp_analytic *an, chip_mix *mix) {
  memset(mix, 0, sizeof(*mix));
  double v = an->cboc_v, w = an->cboc_w;
  double norm = sqrt(v * v + w * w);
  if (norm > 0.0) {
    v /= norm;
    w /= norm;
  }

  switch (an->kind) {
    case BBP_SIG_CBOC: {
      /* Pilot tap mixes
       * Early and late take TM6(alpha) with the pilot's negative BOC(6,1), prompt BOC(1,1). B61 has
       * no group sign, as in the slice, so it sees the pilot's BOC(6,1) negated. */
      mix->count = 2;
      for (int c = 0; c < 2; c++) {
        chip_class *cls = &mix->classes[c];
        int tm6 = (c == 1);
        cls->freq = tm6 ? an->alpha : 1.0 - an->alpha;
        set_all(cls->signal, 0, v, -w, 0);
        set_all(cls->data, 0, v, w, 0);
        for (int k = 0; k < BBP_NUM_CORR; k++) {
          if (tm6) set_all(cls->replica[k], 0, 0, -1, 0);
          else set_all(cls->replica[k], 0, 1, 0, 0);
        }
        set_all(cls->replica[BBP_CORR_P], 0, 1, 0, 0);
        set_all(cls->replica[BBP_CORR_DP], 0, v, w, 0);
        set_all(cls->replica[BBP_CORR_B61], 0, 0, 1, 0);
        set_all(cls->replica[BBP_CORR_N], 0, 0, 0, 0);
      }
      break;
    }
    case BBP_SIG_TMBOC: {
      /* Match the pilot pattern */
      mix->count = 2;
      for (int c = 0; c < 2; c++) {
        chip_class *cls = &mix->classes[c];
        int slot61 = (c == 1);
        cls->freq = slot61 ? an->alpha : 1.0 - an->alpha;
        if (slot61) set_all(cls->signal, 0, 0, 1, 0);
        else set_all(cls->signal, 0, 1, 0, 0);
        set_all(cls->data, 0, 1, 0, 0);
        for (int k = 0; k < BBP_NUM_CORR; k++) {
          memcpy(cls->replica[k], cls->signal, sizeof(cls->signal));
        }
        set_all(cls->replica[BBP_CORR_DP], 0, 1, 0, 0);
        set_all(cls->replica[BBP_CORR_B61], 0, 0, 1, 0);
        set_all(cls->replica[BBP_CORR_N], 0, 0, 0, 0);
      }
      break;
    }
    default: {
      chip_class *cls = &mix->classes[0];
      mix->count = 1;
      cls->freq = 1.0;
      if (an->kind == BBP_SIG_BOC11) set_all(cls->signal, 0, 1, 0, 0);
      else if (an->kind == BBP_SIG_L2CM) set_all(cls->signal, 0, 0, 0, 1);
      else set_all(cls->signal, 1, 0, 0, 0);
      memcpy(cls->data, cls->signal, sizeof(cls->signal));
      for (int k = 0; k < BBP_NUM_CORR; k++) {
        memcpy(cls->replica[k], cls->signal, sizeof(cls->signal));
      }
      set_all(cls->replica[BBP_CORR_B61], 0, 0, 1, 0);
      set_all(cls->replica[BBP_CORR_N], 0, 0, 0, 0);
      if (an->kind == BBP_SIG_L2CM) set_all(cls->replica[BBP_CORR_DP], 0, 0, 0, 0);
      break;
    }
  }
}

/* Parameters */

void bbp_analytic_init(bbp_analytic *an, uint64_t seed) {
  memset(an, 0, sizeof(*an));
  an->kind = BBP_SIG_CBOC;
  an->cn0_dbhz = 45.0;
  an->samples = 40920.0;
  an->noise_rms = 2.0;
  an->cboc_v = sqrt(10.0 / 11.0);
  an->cboc_w = sqrt(1.0 / 11.0);
  an->pilot_share = 0.5;
  an->alpha = 0.5;
  an->spacing = 0.05;
  an->very_spacing = 0.5;
  an->cutoff_hz = 12.0e6;
  an->noise = 1;
  an->scale = 1.0;
  bbp_rng_seed(&an->rng, seed, 0xa0a0);
}

static double chip_rate(const bbp_analytic *an) {
  switch (an->kind) {
    case BBP_SIG_BPSK10:
      return 10.23e6;
    case BBP_SIG_L2CM:
      return 0.5115e6;
    default:
      return 1.023e6;
  }
}

int bbp_model_analytic_set(void *handle, const char *field, double value) {
  bbp_model *model = (bbp_model *)handle;
  if (model == NULL || field == NULL) return -1;
  bbp_analytic *an = &model->analytic;

  if (!strcmp(field, "kind")) {
    if (value < BBP_SIG_BPSK1 || value > BBP_SIG_L2CM) return -1;
    an->kind = (int)value;
  } else if (!strcmp(field, "cn0_dbhz")) an->cn0_dbhz = value;
  else if (!strcmp(field, "samples")) an->samples = value;
  else if (!strcmp(field, "noise_rms")) an->noise_rms = value;
  else if (!strcmp(field, "phase_cycles")) an->phase = value;
  else if (!strcmp(field, "freq_hz")) an->freq = value;
  else if (!strcmp(field, "code_chips")) an->code = value;
  else if (!strcmp(field, "mp_amp")) an->mp_amp = value;
  else if (!strcmp(field, "mp_delay_chips")) an->mp_delay = value;
  else if (!strcmp(field, "mp_phase_cycles")) an->mp_phase = value;
  else if (!strcmp(field, "cboc_v")) an->cboc_v = value;
  else if (!strcmp(field, "cboc_w")) an->cboc_w = value;
  else if (!strcmp(field, "pilot_share")) an->pilot_share = value;
  else if (!strcmp(field, "alpha")) an->alpha = value;
  else if (!strcmp(field, "spacing_chips")) an->spacing = value;
  else if (!strcmp(field, "very_spacing_chips")) an->very_spacing = value;
  else if (!strcmp(field, "cutoff_hz")) an->cutoff_hz = value;
  else if (!strcmp(field, "noise")) an->noise = value != 0.0;
  else if (!strcmp(field, "data_bits")) an->data_bits = value != 0.0;
  else if (!strcmp(field, "scale")) an->scale = value;
  else if (!strcmp(field, "seed")) bbp_rng_seed(&an->rng, (uint64_t)value, 0xa0a0);
  else return -1;

  if (an->alpha < 0.0 || an->alpha > 1.0) return -1;
  if (an->pilot_share < 0.0 || an->pilot_share > 1.0) return -1;
  return 0;
}

/* Correlator values */

static double tap_offset(const bbp_analytic *an, int corr) {
  switch (corr) {
    case BBP_CORR_VE:
      return -an->very_spacing / 2.0;
    case BBP_CORR_E:
      return -an->spacing / 2.0;
    case BBP_CORR_L:
      return an->spacing / 2.0;
    case BBP_CORR_VL:
      return an->very_spacing / 2.0;
    default:
      return 0.0;
  }
}

static corr_func signal_funcs[BBP_NUM_CORR];
static double cache_key[5];
static int cache_valid;

/* Build the correlation functions
 * The build is skipped when the shape parameters are those of the last build. */
static void build_signal_funcs(const bbp_analytic *an) {
  double key[5] = {(double)an->kind, an->cboc_v, an->cboc_w, an->alpha, an->cutoff_hz};
  if (cache_valid && !memcmp(key, cache_key, sizeof(key))) return;
  memcpy(cache_key, key, sizeof(key));
  cache_valid = 1;

  chip_mix mix;
  build_basis();
  build_mix(an, &mix);
  double cutoff = an->cutoff_hz / chip_rate(an);
  for (int k = 0; k < BBP_NUM_CORR; k++) {
    corr_combine(&signal_funcs[k], &mix, k == BBP_CORR_DP, -1, k, cutoff);
  }
}

/* Direct plus reflected correlation */
static void correlate(const bbp_analytic *an, int corr, double tau, double *re, double *im) {
  double direct = corr_eval(&signal_funcs[corr], tau);
  *re = direct;
  *im = 0.0;
  if (an->mp_amp != 0.0) {
    double refl = an->mp_amp * corr_eval(&signal_funcs[corr], tau - an->mp_delay);
    *re += refl * cos(2.0 * M_PI * an->mp_phase);
    *im += refl * sin(2.0 * M_PI * an->mp_phase);
  }
}

/* Factor the noise covariance */
static void build_cholesky(const bbp_analytic *an, const int *pilot, double chol[6][6]) {
  static corr_func f;
  chip_mix mix;
  double cov[6][6];
  build_basis();
  build_mix(an, &mix);
  for (int a = 0; a < 6; a++) {
    for (int b = 0; b < 6; b++) {
      corr_combine(&f, &mix, 0, pilot[a], pilot[b], 0.0);
      cov[a][b] = corr_eval(&f, tap_offset(an, pilot[b]) - tap_offset(an, pilot[a]));
    }
  }
  memset(chol, 0, 36 * sizeof(double));
  for (int a = 0; a < 6; a++) {
    for (int b = 0; b <= a; b++) {
      double sum = cov[a][b];
      for (int k = 0; k < b; k++) sum -= chol[a][k] * chol[b][k];
      if (a == b) chol[a][a] = sum > 0.0 ? sqrt(sum) : 0.0;
      else chol[a][b] = chol[b][b] > 0.0 ? sum / chol[b][b] : 0.0;
    }
  }
}

int bbp_model_analytic_run(void *handle) {
  bbp_model *model = (bbp_model *)handle;
  if (model == NULL) return -1;
  bbp_analytic *an = &model->analytic;
  build_signal_funcs(an);

  double seconds = an->samples / BBP_SAMPLE_RATE;
  double amp = an->noise_rms * sqrt(2.0 * pow(10.0, an->cn0_dbhz / 10.0) / BBP_SAMPLE_RATE);
  double x = M_PI * an->freq * seconds;
  double loss = (fabs(x) < 1e-12) ? 1.0 : sin(x) / x;
  double gain = an->scale * an->samples * amp * loss;
  double carrier = 2.0 * M_PI * an->phase;

  /* Draw a data symbol */
  double symbol = 1.0;
  if (an->data_bits) symbol = (bbp_rng_next(&an->rng) >> 63) ? -1.0 : 1.0;
  int data_on_pilot = an->kind == BBP_SIG_BPSK1 || an->kind == BBP_SIG_L2CM;

  /* Noiseless values */
  for (int k = 0; k < BBP_NUM_CORR; k++) {
    double re, im;
    double share = (k == BBP_CORR_DP) ? sqrt(1.0 - an->pilot_share) : sqrt(an->pilot_share);
    if (k == BBP_CORR_N) {
      re = im = 0.0;
    } else {
      correlate(an, k, an->code + tap_offset(an, k), &re, &im);
    }
    double sign = (k == BBP_CORR_DP || data_on_pilot) ? symbol : 1.0;
    an->value[k][0] = sign * gain * share * (re * cos(carrier) - im * sin(carrier));
    an->value[k][1] = sign * gain * share * (re * sin(carrier) + im * cos(carrier));
  }

  /* Correlate the tap noise */
  static const int pilot[6] = {BBP_CORR_VE, BBP_CORR_E, BBP_CORR_P, BBP_CORR_L, BBP_CORR_VL,
                               BBP_CORR_B61};
  static double chol[6][6];
  static double chol_key[7];
  static int chol_valid;
  double key[7] = {(double)an->kind,   an->cboc_v,       an->cboc_w,     an->alpha,
                   an->spacing, an->very_spacing, an->pilot_share};
  if (!chol_valid || memcmp(key, chol_key, sizeof(key)) != 0) {
    memcpy(chol_key, key, sizeof(key));
    chol_valid = 1;
    build_cholesky(an, pilot, chol);
  }

  double sigma = an->scale * an->noise_rms * sqrt(an->samples);
  for (int part = 0; part < 2; part++) {
    double z[6], dp = bbp_rng_gauss(&an->rng), nz = bbp_rng_gauss(&an->rng);
    for (int a = 0; a < 6; a++) z[a] = bbp_rng_gauss(&an->rng);
    for (int a = 0; a < 6; a++) {
      double n = 0.0;
      for (int b = 0; b <= a; b++) n += chol[a][b] * z[b];
      an->noisy[pilot[a]][part] = an->value[pilot[a]][part] + (an->noise ? sigma * n : 0.0);
    }
    an->noisy[BBP_CORR_DP][part] = an->value[BBP_CORR_DP][part] + (an->noise ? sigma * dp : 0.0);
    an->noisy[BBP_CORR_N][part] = an->noise ? sigma * nz : 0.0;
  }
  return 0;
}

int bbp_model_analytic_sum(void *handle, int corr, int q) {
  bbp_model *model = (bbp_model *)handle;
  if (model == NULL || corr < 0 || corr >= BBP_NUM_CORR) return 0;
  double v = model->analytic.noisy[corr][q ? 1 : 0];
  if (v > 2147483647.0) v = 2147483647.0;
  if (v < -2147483648.0) v = -2147483648.0;
  return (int)floor(v + 0.5);
}

double bbp_model_analytic_real(void *handle, int corr, int q) {
  bbp_model *model = (bbp_model *)handle;
  if (model == NULL || corr < 0 || corr >= BBP_NUM_CORR) return 0.0;
  return model->analytic.value[corr][q ? 1 : 0];
}

/* Multipath error envelope */

/* Envelope discriminator
 * |E| - |L| at code error tau, the form the loop engine normalizes. */
static double discriminator(const bbp_analytic *an, double tau) {
  double er, ei, lr, li;
  correlate(an, BBP_CORR_E, tau - an->spacing / 2.0, &er, &ei);
  correlate(an, BBP_CORR_L, tau + an->spacing / 2.0, &lr, &li);
  return hypot(er, ei) - hypot(lr, li);
}

double bbp_model_envelope(void *handle, double delay_chips, double mp_phase_cycles) {
  bbp_model *model = (bbp_model *)handle;
  if (model == NULL) return NAN;
  bbp_analytic an = model->analytic;
  an.mp_delay = delay_chips;
  an.mp_phase = mp_phase_cycles;
  build_signal_funcs(&an);

  /* Find the stable zero crossing */
  double step = an.spacing / 40.0;
  double best = NAN;
  double limit = 0.5;
  double prev_tau = -limit;
  double prev = discriminator(&an, prev_tau);
  for (double tau = -limit + step; tau <= limit + 1e-12; tau += step) {
    double d = discriminator(&an, tau);
    if (prev < 0.0 && d >= 0.0) {
      double lo = prev_tau, hi = tau;
      for (int it = 0; it < 60; it++) {
        double mid = 0.5 * (lo + hi);
        if (discriminator(&an, mid) < 0.0) lo = mid;
        else hi = mid;
      }
      double root = 0.5 * (lo + hi);
      if (isnan(best) || fabs(root) < fabs(best)) best = root;
    }
    prev = d;
    prev_tau = tau;
  }
  return best;
}
