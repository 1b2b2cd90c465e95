/* Bobr-BBP model self-test */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bbp_engine.h"
#include "bbp_model.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#define SEED_SPECTRUM 0x5ec7ull
#define SEED_PEAK 0x9eaull
#define SEED_SUMS 0x5a45ull
#define SEED_RATIO 0x4a710ull
#define SEED_NOISE 0x401eull
#define SEED_ACQ 0xac9ull

static int passed;
static int failed;

static void check(int ok, const char *what) {
  if (ok) {
    passed++;
  } else {
    failed++;
    printf("  FAIL %s\n", what);
  }
}

/* Spectrum */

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
    for (int i = 0; i < n; i += len) {
      for (int k = 0; k < len / 2; k++) {
        double a = -2.0 * M_PI * k / len;
        double wr = cos(a), wi = sin(a);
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

#define NFFT 4096
#define SEGMENTS 40

static int sample_i(int packed) {
  int nibble = (packed >> 4) & 15;
  return (nibble & 8) ? nibble - 16 : nibble;
}
static int sample_q(int packed) { return (packed & 8) ? (packed & 15) - 16 : packed & 15; }

/* Average the band 0 periodogram */
static void spectrum(int kind, double cutoff_hz, double *psd) {
  void *model = bbp_model_create((long long)SEED_SPECTRUM, 1);
  static double re[NFFT], im[NFFT];
  bbp_model_band_set(model, 0, "noise", 0);
  bbp_model_band_set(model, 0, "cutoff_hz", cutoff_hz);
  bbp_model_slot_codes(model, 0, kind == BBP_SIG_BPSK1 ? 1023 : 10230, 10230, 0, 0, 0);
  int sat = bbp_model_sat_add(model, 0, 0, kind, 81.0);
  bbp_model_sat_set(model, sat, "data_bits", 0);
  memset(psd, 0, NFFT * sizeof(double));
  for (int s = 0; s < SEGMENTS; s++) {
    for (int k = 0; k < NFFT; k++) {
      int packed = bbp_model_rf_next(model);
      double w = 0.5 - 0.5 * cos(2.0 * M_PI * k / NFFT);
      re[k] = w * sample_i(packed);
      im[k] = w * sample_q(packed);
    }
    fft(re, im, NFFT);
    for (int k = 0; k < NFFT; k++) psd[k] += re[k] * re[k] + im[k] * im[k];
  }
  bbp_model_destroy(model);
}

/* Sum the PSD in a band */
static double band_power(const double *psd, double f_lo, double f_hi) {
  double sum = 0.0;
  double bin = BBP_SAMPLE_RATE / NFFT;
  for (int k = 0; k < NFFT; k++) {
    double f = (k < NFFT / 2 ? k : k - NFFT) * bin;
    if (fabs(f) >= f_lo && fabs(f) <= f_hi) sum += psd[k];
  }
  return sum;
}

static void test_spectrum(void) {
  static double psd[NFFT];
  printf("spectrum: BPSK(1), BOC(1,1), CBOC, BPSK(10) shapes\n");

  /* Null of BPSK(1) at the chip rate */
  spectrum(BBP_SIG_BPSK1, 12.0e6, psd);
  double dc = band_power(psd, 0.0, 60e3) / 13.0;
  double null = band_power(psd, 1.003e6, 1.043e6) / 8.0;
  printf("  BPSK(1) DC/null ratio %.1f dB\n", 10 * log10(dc / null));
  check(dc > 30.0 * null, "BPSK(1) has its null at 1.023 MHz");

  /* BOC(1,1) moves power away from DC */
  spectrum(BBP_SIG_BOC11, 12.0e6, psd);
  double boc_dc = band_power(psd, 0.0, 60e3) / 13.0;
  double boc_lobe = band_power(psd, 0.8e6, 1.0e6) / 40.0;
  double boc_high = band_power(psd, 5.6e6, 6.7e6) / band_power(psd, 0.0, 20e6);
  printf("  BOC(1,1) lobe/DC ratio %.1f dB\n", 10 * log10(boc_lobe / boc_dc));
  check(boc_lobe > 30.0 * boc_dc, "BOC(1,1) has its null at DC and lobes near 1 MHz");

  /* CBOC adds BOC(6,1) power near 6.138 MHz */
  spectrum(BBP_SIG_CBOC, 12.0e6, psd);
  double cboc_high = band_power(psd, 5.6e6, 6.7e6) / band_power(psd, 0.0, 20e6);
  printf("  power near 6.1 MHz: CBOC %.4f, BOC(1,1) %.4f\n", cboc_high, boc_high);
  check(cboc_high > 2.0 * boc_high, "CBOC carries extra power at the BOC(6,1) lobes");

  /* Band-limiting filter of BPSK(10) */
  spectrum(BBP_SIG_BPSK10, 12.0e6, psd);
  double outside = band_power(psd, 16.0e6, 20.5e6) / band_power(psd, 0.0, 20.5e6);
  printf("  BPSK(10) power beyond 16 MHz %.2e\n", outside);
  check(outside < 3e-3, "the FIR band-limits BPSK(10) to about 12 MHz");
}

/* Correlation peak */

/* Correlate against the code store */
static double correlate_at(void *model, int slot, int code_len, int boc, const int *si,
                           const int *sq, int n, double doppler, double start_chip) {
  double f_chip = 1.023e6 * (1.0 + doppler / (154 * BBP_F0));
  double sum_re = 0.0, sum_im = 0.0;
  for (int k = 0; k < n; k++) {
    double t = k / BBP_SAMPLE_RATE;
    double x = start_chip + f_chip * t;
    double fl = floor(x);
    long long chip = ((long long)fl % code_len + code_len) % code_len;
    unsigned word = bbp_model_code_word(model, slot, (int)(chip / 32));
    double c = ((word >> (chip % 32)) & 1) ? -1.0 : 1.0;
    if (boc && x - fl >= 0.5) c = -c;
    double a = -2.0 * M_PI * doppler * t;
    sum_re += c * (si[k] * cos(a) - sq[k] * sin(a));
    sum_im += c * (si[k] * sin(a) + sq[k] * cos(a));
  }
  return hypot(sum_re, sum_im) / n;
}

static void peak_case(int kind, int code_len, int boc, double code_phase, double doppler) {
  enum { N = 40920 };
  static int si[N], sq[N];
  void *model = bbp_model_create((long long)SEED_PEAK, 1);
  bbp_model_slot_codes(model, 5, code_len, code_len, 0, 0, 0);
  int sat = bbp_model_sat_add(model, 0, 5, kind, 55.0);
  bbp_model_sat_set(model, sat, "doppler_hz", doppler);
  bbp_model_sat_set(model, sat, "code_phase_chips", code_phase);
  bbp_model_sat_set(model, sat, "data_bits", 0);
  for (int k = 0; k < N; k++) {
    int packed = bbp_model_rf_next(model);
    si[k] = sample_i(packed);
    sq[k] = sample_q(packed);
  }

  /* Search two chips around the true phase */
  double best = 0.0, best_phase = 0.0;
  for (double x = code_phase - 2.0; x <= code_phase + 2.0; x += 0.025) {
    double v = correlate_at(model, 5, code_len, boc, si, sq, N, doppler, x);
    if (v > best) {
      best = v;
      best_phase = x;
    }
  }
  double off = correlate_at(model, 5, code_len, boc, si, sq, N, doppler, code_phase + 7.0);
  printf("  kind %d: peak at %.3f chips (true %.3f), peak %.3f, off-peak %.3f\n", kind,
         best_phase, code_phase, best, off);
  check(fabs(best_phase - code_phase) <= 0.05, "correlation peak at the configured code phase");
  check(best > 8.0 * off, "correlation peak stands out");
  bbp_model_destroy(model);
}

static void test_peak(void) {
  printf("correlation peak: BPSK(1) and CBOC pilot with Doppler\n");
  peak_case(BBP_SIG_BPSK1, 1023, 0, 100.37, 1500.0);
  peak_case(BBP_SIG_CBOC, 4092, 1, 2001.61, -2700.0);
}

/* Further generator features */

/* Correlate against a replica
 * gate 1 blanks the second half chip, and tm_mask selects BOC(6,1) slots of a 33-chip pattern (0
 * for BOC(1,1) or none). */
typedef struct {
  void *model;
  int slot;
  int code_len;
  double chip_rate;
  double f_carrier;
  double doppler;
  double rate;
  int sub;
  uint64_t tm_mask;
  int gate;
} replica_spec;

static void correlate_span(const replica_spec *rs, const int *si, const int *sq, long long first,
                           int len, double start_chip, double *out_re, double *out_im) {
  double sum_re = 0.0, sum_im = 0.0;
  for (int k = 0; k < len; k++) {
    double t = (first + k) / BBP_SAMPLE_RATE;
    double range = rs->doppler * t + 0.5 * rs->rate * t * t;
    double x = start_chip + rs->chip_rate * t + range * rs->chip_rate / rs->f_carrier;
    double fl = floor(x);
    double frac = x - fl;
    long long chip = ((long long)fl % rs->code_len + rs->code_len) % rs->code_len;
    unsigned word = bbp_model_code_word(rs->model, rs->slot, (int)(chip / 32));
    double c = ((word >> (chip % 32)) & 1) ? -1.0 : 1.0;
    int boc61 = (rs->tm_mask >> (chip % 33)) & 1;
    if (rs->sub == 1 && !boc61 && frac >= 0.5) c = -c;
    if (rs->sub == 1 && boc61 && (((int)floor(frac * 12.0)) & 1)) c = -c;
    if (rs->gate && frac >= 0.5) c = 0.0;
    sum_re += c * si[k];
    sum_im += c * sq[k];
  }
  *out_re = sum_re / len;
  *out_im = sum_im / len;
}

/* Replica value at chip x */
static double replica_at(const replica_spec *rs, double x) {
  double fl = floor(x);
  double frac = x - fl;
  long long chip = ((long long)fl % rs->code_len + rs->code_len) % rs->code_len;
  unsigned word = bbp_model_code_word(rs->model, rs->slot, (int)(chip / 32));
  double c = ((word >> (chip % 32)) & 1) ? -1.0 : 1.0;
  int boc61 = (rs->tm_mask >> (chip % 33)) & 1;
  if (rs->sub == 1 && !boc61 && frac >= 0.5) c = -c;
  if (rs->sub == 1 && boc61 && (((int)floor(frac * 12.0)) & 1)) c = -c;
  if (rs->gate && frac >= 0.5) c = 0.0;
  return c;
}

/* Noise-free replica correlation
 * The signal is averaged over the generator's four sub-samples, because a chip edge on a sample
 * gives that sample the mean of both chips. */
static double ideal_corr(const replica_spec *signal, double signal_chip, const replica_spec *local,
                         double local_chip, int n) {
  double sum = 0.0;
  for (int k = 0; k < n; k++) {
    double dx = k * signal->chip_rate / BBP_SAMPLE_RATE;
    double value = 0.0;
    for (int sub = 0; sub < 4; sub++) {
      double offset = (sub - 1.5) / 4.0 * signal->chip_rate / BBP_SAMPLE_RATE;
      value += 0.25 * replica_at(signal, signal_chip + dx + offset);
    }
    sum += value * replica_at(local, local_chip + dx);
  }
  return sum / n;
}

static void capture(void *model, int *si, int *sq, int n) {
  for (int k = 0; k < n; k++) {
    int packed = bbp_model_rf_next(model);
    si[k] = sample_i(packed);
    sq[k] = sample_q(packed);
  }
}

static void test_generator_features(void) {
  enum { MS = 40920, SPAN = 60 };
  static int si[SPAN * MS], sq[SPAN * MS];
  double re, im, re2, im2;
  printf("generator: Doppler through zero, TMBOC, L2C, multipath, jammer and pulses\n");

  /* Ramp the Doppler through zero */
  void *model = bbp_model_create((long long)SEED_PEAK + 1, 1);
  bbp_model_slot_codes(model, 1, 1023, 1023, 0, 0, 0);
  int sat = bbp_model_sat_add(model, 0, 1, BBP_SIG_BPSK1, 60.0);
  bbp_model_sat_set(model, sat, "doppler_hz", -30.0);
  bbp_model_sat_set(model, sat, "doppler_rate_hz_s", 1000.0);
  bbp_model_sat_set(model, sat, "carrier_phase_cycles", 0.3);
  bbp_model_sat_set(model, sat, "code_phase_chips", 17.25);
  bbp_model_sat_set(model, sat, "data_bits", 0);
  capture(model, si, sq, SPAN * MS);
  replica_spec rs = {model, 1, 1023, 1.023e6, 154 * BBP_F0, -30.0, 1000.0, 0, 0, 0};
  double worst = 0.0;
  for (int m = 0; m < SPAN; m++) {
    correlate_span(&rs, si + m * MS, sq + m * MS, (long long)m * MS, MS, 17.25, &re, &im);
    double t = (m + 0.5) * 1e-3;
    double want = 0.3 - 30.0 * t + 500.0 * t * t;
    double err = atan2(im, re) / (2.0 * M_PI) - want;
    err -= floor(err + 0.5);
    if (fabs(err) > worst) worst = fabs(err);
  }
  printf("  Doppler -30 Hz + 1000 Hz/s over 60 ms: worst phase error %.4f cycles\n", worst);
  check(worst < 0.03, "carrier phase follows the Doppler ramp through zero");
  bbp_model_destroy(model);

  /* TMBOC pilot correlation */
  model = bbp_model_create((long long)SEED_PEAK + 2, 1);
  bbp_model_slot_codes(model, 2, 10230, 10230, 0, 0, 0);
  sat = bbp_model_sat_add(model, 0, 2, BBP_SIG_TMBOC, 70.0);
  bbp_model_sat_set(model, sat, "code_phase_chips", 500.0);
  bbp_model_sat_set(model, sat, "data_bits", 0);
  capture(model, si, sq, 4 * MS);
  uint64_t pattern = (1ull << 0) | (1ull << 4) | (1ull << 6) | (1ull << 29);
  replica_spec tm = {model, 2, 10230, 1.023e6, 154 * BBP_F0, 0.0, 0.0, 1, pattern, 0};
  correlate_span(&tm, si, sq, 0, 4 * MS, 500.0, &re, &im);
  tm.tm_mask = 0;
  correlate_span(&tm, si, sq, 0, 4 * MS, 500.0, &re2, &im2);
  replica_spec tm_signal = tm;
  tm_signal.tm_mask = (1ull << 0) | (1ull << 4) | (1ull << 6) | (1ull << 29);
  double tm_want = ideal_corr(&tm_signal, 500.0, &tm, 500.0, 4 * MS) /
                   ideal_corr(&tm_signal, 500.0, &tm_signal, 500.0, 4 * MS);
  printf("  TMBOC(6,1,4/33) pilot: BOC(1,1)-only over matched replica %.3f (ideal %.3f)\n",
         re2 / re, tm_want);
  check(fabs(re2 / re - tm_want) < 0.02, "TMBOC places BOC(6,1) on 4 of 33 chips");
  bbp_model_destroy(model);

  /* L2C CM with CL interleaved
   * Half-gated and full-chip replicas see the same CM power. */
  model = bbp_model_create((long long)SEED_PEAK + 3, 3);
  bbp_model_slot_codes(model, 3, 10230, 0, 0, 0, 0);
  sat = bbp_model_sat_add(model, 2, 3, BBP_SIG_L2CM, 60.0);
  bbp_model_sat_set(model, sat, "code_phase_chips", 40.0);
  bbp_model_sat_set(model, sat, "data_bits", 0);
  for (int k = 0; k < 4 * MS; k++) {
    int packed = bbp_model_rf_next(model) >> 16;
    si[k] = sample_i(packed);
    sq[k] = sample_q(packed);
  }
  replica_spec cm = {model, 3, 10230, 0.5115e6, 120 * BBP_F0, 0.0, 0.0, 0, 0, 1};
  correlate_span(&cm, si, sq, 0, 4 * MS, 40.0, &re, &im);
  cm.gate = 0;
  correlate_span(&cm, si, sq, 0, 4 * MS, 40.0, &re2, &im2);
  printf("  L2C CM on band 2: gated %.3f, full chip %.3f\n", re, re2);
  check(re > 0.1 && fabs(re2 / re - 1.0) < 0.1,
        "CL chips are interleaved and uncorrelated with CM");
  bbp_model_destroy(model);

  /* One in-phase reflection at half a chip */
  model = bbp_model_create((long long)SEED_PEAK + 4, 1);
  bbp_model_band_set(model, 0, "cutoff_hz", 0.0);
  bbp_model_slot_codes(model, 4, 1023, 1023, 0, 0, 0);
  sat = bbp_model_sat_add(model, 0, 4, BBP_SIG_BPSK1, 70.0);
  bbp_model_sat_set(model, sat, "code_phase_chips", 300.0);
  bbp_model_sat_set(model, sat, "data_bits", 0);
  bbp_model_sat_set(model, sat, "mp_amp", 0.5);
  bbp_model_sat_set(model, sat, "mp_delay_chips", 0.5);
  capture(model, si, sq, 4 * MS);
  replica_spec mp = {model, 4, 1023, 1.023e6, 154 * BBP_F0, 0.0, 0.0, 0, 0, 0};
  correlate_span(&mp, si, sq, 0, 4 * MS, 300.0, &re, &im);
  correlate_span(&mp, si, sq, 0, 4 * MS, 299.5, &re2, &im2);
  double late_ideal = ideal_corr(&mp, 300.0, &mp, 299.5, 4 * MS) +
                      0.5 * ideal_corr(&mp, 299.5, &mp, 299.5, 4 * MS);
  double prompt_ideal = ideal_corr(&mp, 300.0, &mp, 300.0, 4 * MS) +
                        0.5 * ideal_corr(&mp, 299.5, &mp, 300.0, 4 * MS);
  printf("  reflection 0.5 at 0.5 chip: late/prompt %.3f (ideal %.3f)\n", re2 / re,
         late_ideal / prompt_ideal);
  check(fabs(re2 / re - late_ideal / prompt_ideal) < 0.02, "reflection adds a delayed copy");
  bbp_model_destroy(model);

  /* CW jammer and pulses */
  model = bbp_model_create((long long)SEED_PEAK + 5, 1);
  bbp_model_band_set(model, 0, "noise_rms", 1.0);
  bbp_model_band_set(model, 0, "jammer_hz", 2.5e6);
  bbp_model_band_set(model, 0, "jammer_amp", 3.0);
  bbp_model_band_set(model, 0, "pulse_first", 1000);
  bbp_model_band_set(model, 0, "pulse_period", 4000);
  bbp_model_band_set(model, 0, "pulse_width", 200);
  bbp_model_band_set(model, 0, "pulse_amp", 30.0);
  capture(model, si, sq, 40000);
  double tone_re = 0.0, tone_im = 0.0, in_pulse = 0.0, outside = 0.0;
  int n_in = 0, n_out = 0;
  for (int k = 0; k < 40000; k++) {
    double a = -2.0 * M_PI * 2.5e6 * k / BBP_SAMPLE_RATE;
    int pulse = k >= 1000 && (k - 1000) % 4000 < 200;
    if (pulse) {
      in_pulse += abs(si[k]);
      n_in++;
      continue;
    }
    outside += abs(si[k]);
    n_out++;
    tone_re += si[k] * cos(a) - sq[k] * sin(a);
    tone_im += si[k] * sin(a) + sq[k] * cos(a);
  }
  double tone = hypot(tone_re, tone_im) / n_out;
  printf("  jammer amplitude %.2f (set 3.0), mean |I| in pulses %.2f, outside %.2f\n", tone,
         in_pulse / n_in, outside / n_out);
  check(fabs(tone - 3.0) < 0.2, "CW jammer at its frequency and amplitude");
  check(in_pulse / n_in > 6.0 && outside / n_out < 3.0,
        "pulses saturate the samples in their windows");
  bbp_model_destroy(model);
}

/* L5 overlays at their own lengths */

/* Check the L5 overlays
 * Each 1 ms epoch is correlated with the pilot and data codes, and the signs are compared with NH20
 * and NH10. */
static void test_l5_overlays(void) {
  enum { MS = 40920, EPOCHS = 40 };
  static int si[EPOCHS * MS], sq[EPOCHS * MS];
  const int slot = 2, start_index = 13;
  printf("generator: L5 pilot with a 20-bit and data with a 10-bit overlay, from index %d\n",
         start_index);
  void *model = bbp_model_create((long long)SEED_PEAK + 3, 2);
  check(bbp_model_slot_codes(model, slot, 10230, 10230, 20, 10, 1024) == 0, "slot codes");
  int sat = bbp_model_sat_add(model, 1, slot, BBP_SIG_BPSK10, 60.0);
  bbp_model_sat_set(model, sat, "ovl_index", start_index);
  bbp_model_sat_set(model, sat, "data_bits", 0);
  for (int k = 0; k < EPOCHS * MS; k++) {
    int packed = bbp_model_rf_next(model) >> 8;
    si[k] = sample_i(packed);
    sq[k] = sample_q(packed);
  }

  /* Take the pilot and data signs */
  int pilot_wrong = 0, data_wrong = 0, data_period_20 = 1;
  for (int epoch = 0; epoch < EPOCHS; epoch++) {
    double pilot = 0.0, data = 0.0;
    for (int k = 0; k < MS; k++) {
      int chip = k / 4;
      int p = (bbp_model_code_word(model, slot, chip / 32) >> (chip % 32)) & 1;
      int d = (bbp_model_code_word(model, slot, 320 + chip / 32) >> (chip % 32)) & 1;
      pilot += (p ? -1.0 : 1.0) * si[epoch * MS + k];
      data += (d ? -1.0 : 1.0) * sq[epoch * MS + k];
    }
    int pilot_bit = (start_index + epoch) % 20;
    int data_bit = 1024 + (start_index + epoch) % 10;
    int po = (bbp_model_code_word(model, slot, 640 + pilot_bit / 32) >> (pilot_bit % 32)) & 1;
    int dov = (bbp_model_code_word(model, slot, 640 + data_bit / 32) >> (data_bit % 32)) & 1;
    if ((pilot < 0.0) != po) pilot_wrong++;
    if ((data < 0.0) != dov) data_wrong++;
    int repeat = 1024 + (start_index + epoch) % 20;
    if (((bbp_model_code_word(model, slot, 640 + repeat / 32) >> (repeat % 32)) & 1) != dov) {
      data_period_20 = 0;
    }
    if (epoch < 3) {
      printf("  epoch %d: pilot %.1f, data %.1f per sample\n", epoch, pilot / MS, data / MS);
    }
  }
  printf("  %d epochs: %d pilot and %d data signs off their overlays\n", EPOCHS, pilot_wrong,
         data_wrong);
  check(pilot_wrong == 0, "pilot follows the 20-bit overlay");
  check(data_wrong == 0, "data follows the 10-bit overlay");
  check(!data_period_20, "the 10-bit data code differs from one read at 20 bits");
  bbp_model_destroy(model);
}

/* Floating-point correlator sums */

static void configure_channel(void *model, int channel, int slot, int code_len, int div) {
  bbp_model_channel_set(model, channel, "band", 0);
  bbp_model_channel_set(model, channel, "slot", slot);
  bbp_model_channel_set(model, channel, "code_len", code_len);
  bbp_model_channel_set(model, channel, "code_div", div);
  bbp_model_channel_set(model, channel, "data_en", 1);
  bbp_model_channel_set(model, channel, "ovl_pilot_len", 25);
  bbp_model_channel_set(model, channel, "ovl_data_len", 25);
  bbp_model_channel_set(model, channel, "ovl_data_base", 1000);
  bbp_model_channel_set(model, channel, "rep_profile", 1);
  bbp_model_channel_set(model, channel, "int_periods", 1);
  bbp_model_channel_set(model, channel, "corr_rec_en", 1);
}

static double subcarrier(int mode, int neg, int v, int w, int b11, int b61, int tm) {
  double s11 = b11 ? -1.0 : 1.0, s61 = b61 ? -1.0 : 1.0, g = neg ? -1.0 : 1.0;
  switch (mode) {
    case 0: return 1.0;
    case 1: return s11;
    case 2: return g * s61;
    case 3: return tm ? g * s61 : s11;
    case 4: return v * s11 + g * w * s61;
    case 5: return b11 ? 0.0 : 1.0;
    default: return 0.0;
  }
}

/* Shared E1 channel */
static const int e1_channel = 9, e1_slot = 7, e1_code_len = 4092, e1_div = 1540;
static const long long e1_start_block = 2;
static const long long e1_start = 4092 * 2;
static const int e1_tap_early = 3, e1_tap_prompt = 5, e1_tap_late = 7, e1_tap_very_late = 20;
static const int e1_code_chip = 4000;
static const long long e1_code_frac = 0x9abcdef01234ll;
static const int e1_ovl0 = 23;
static int e1_slot_data_len = 25;
static int e1_data_len = 25;
static const unsigned e1_data_code = 0x9a5;
static const long long e1_fcw = 17000000000ll;
static const long long e1_tm_mask = 0x20000051ll;

/* Profile 1 replica modes */
static int modes[6] = {3, 1, 1, 0, 4, 0};

static void *e1_model(void) {
  void *model = bbp_model_create((long long)SEED_SUMS, 1);
  bbp_model_slot_codes(model, e1_slot, e1_code_len, e1_code_len, 25, e1_slot_data_len, 1000);

  /* Store a distinct data code */
  if (e1_slot_data_len != 25) {
    for (int k = 0; k < e1_slot_data_len; k++) {
      bbp_model_slot_ovl_set(model, e1_slot, 1000 + k, (int)((e1_data_code >> k) & 1));
    }
  }
  int sat = bbp_model_sat_add(model, 0, e1_slot, BBP_SIG_CBOC, 55.0);
  bbp_model_sat_set(model, sat, "doppler_hz", e1_fcw * BBP_SAMPLE_RATE / 281474976710656.0);
  bbp_model_sat_set(model, sat, "code_phase_chips", e1_code_chip + 0.5 - 0.025 * e1_start);
  bbp_model_sat_set(model, sat, "ovl_index", e1_ovl0);
  bbp_model_time_map(model, 0, 0);
  bbp_model_profile_set(model, 1, "early_late_mode", modes[0]);
  bbp_model_profile_set(model, 1, "early_late_neg", modes[1]);
  bbp_model_profile_set(model, 1, "prompt_mode", modes[2]);
  bbp_model_profile_set(model, 1, "prompt_neg", modes[3]);
  bbp_model_profile_set(model, 1, "data_mode", modes[4]);
  bbp_model_profile_set(model, 1, "data_neg", modes[5]);
  bbp_model_profile_set(model, 1, "cboc_v", 10);
  bbp_model_profile_set(model, 1, "cboc_w", 3);
  bbp_model_profile_set(model, 1, "tm_mask", e1_tm_mask);
  bbp_model_profile_set(model, 1, "tm_period", 33);
  bbp_model_profile_set(model, 1, "tap_early", e1_tap_early);
  bbp_model_profile_set(model, 1, "tap_prompt", e1_tap_prompt);
  bbp_model_profile_set(model, 1, "tap_late", e1_tap_late);
  bbp_model_profile_set(model, 1, "tap_very_late", e1_tap_very_late);
  configure_channel(model, e1_channel, e1_slot, e1_code_len, e1_div);
  bbp_model_channel_set(model, e1_channel, "ovl_data_len", e1_data_len);
  check(bbp_model_channel_start(model, e1_channel, 100, e1_start_block, e1_code_chip, e1_code_frac,
                                e1_ovl0, e1_fcw) == 0,
        "start accepted");
  return model;
}

static void test_sums(int el_mode, int el_neg, int p_mode, int p_neg, int d_mode, int d_neg) {
  printf("correlator sums: floating-point recomputation of the first dumps, modes %d%s %d%s %d%s, "
         "data overlay %d bits\n",
         el_mode, el_neg ? "-" : "", p_mode, p_neg ? "-" : "", d_mode, d_neg ? "-" : "",
         e1_data_len);
  modes[0] = el_mode;
  modes[1] = el_neg;
  modes[2] = p_mode;
  modes[3] = p_neg;
  modes[4] = d_mode;
  modes[5] = d_neg;
  void *model = e1_model();

  /* Loop rate terms */
  long double y = (long double)154 * 70368744177664.0L + (long double)e1_fcw;
  long double rate = y / e1_div / 281474976710656.0L;
  long double pos0 = e1_code_chip + (long double)e1_code_frac / 281474976710656.0L;

  /* Recompute three integrations */
  const long long horizon = e1_start + 3 * 163800;
  check(bbp_model_run_to(model, horizon) == 0, "model runs");
  bbp_model *internal = (bbp_model *)model;
  void *fe = bbp_fe_create(1);
  double sums[BBP_NUM_CORR][2];
  memset(sums, 0, sizeof(sums));
  int dumps = 0;
  uint32_t lfsr = 0x5EED0000u + e1_channel;
  long long next_boundary = -1;
  int taps[5] = {0, e1_tap_early, e1_tap_prompt, e1_tap_late, e1_tap_very_late};

  for (long long n = 0; n < horizon && dumps < 3; n++) {
    int ri, rq, si, sq;
    bbp_gen_sample(internal, 0, n, &ri, &rq);
    bbp_fe_step(fe, 0, ri, rq, &si, &sq);
    if (n < e1_start) continue;

    /* Find the boundary from the very-early position */
    long double pos_ve = pos0 + rate * (long double)(n - e1_start + e1_tap_prompt);
    long long epochs_ve = (long long)floorl(pos_ve / e1_code_len);
    long double pos_prev = pos0 + rate * (long double)(n - e1_start + e1_tap_prompt - 1);
    if (n > e1_start - e1_tap_prompt && (long long)floorl(pos_prev / e1_code_len) != epochs_ve) {
      next_boundary = n + e1_tap_prompt;
    }
    if (n == next_boundary) {
      check(bbp_model_dump_next(model, e1_channel) == 1, "model dump present");
      check(bbp_model_dump_get(model, "boundary_time", 0) == n, "boundary time");
      int all = 1;
      for (int k = 0; k < BBP_NUM_CORR; k++) {
        if (bbp_model_dump_get(model, "sum_i", k) != (long long)sums[k][0] ||
            bbp_model_dump_get(model, "sum_q", k) != (long long)sums[k][1]) {
          all = 0;
          printf("  corr %d: model %lld %lld, recomputed %.0f %.0f\n", k,
                 bbp_model_dump_get(model, "sum_i", k), bbp_model_dump_get(model, "sum_q", k),
                 sums[k][0], sums[k][1]);
        }
      }
      printf("  dump at %lld: prompt %.0f %.0f, noise %.0f %.0f\n", n, sums[2][0], sums[2][1],
             sums[7][0], sums[7][1]);
      check(all, "eight sums equal the recomputation");
      memset(sums, 0, sizeof(sums));
      dumps++;
    }

    /* Carrier from the exact phase */
    unsigned long long phase = (unsigned long long)((n - e1_start) * e1_fcw);
    int j = (int)((phase >> 42) & 63);
    double c = 31.0 * cos(2.0 * M_PI * (j + 0.5) / 64.0);
    double s = 31.0 * sin(2.0 * M_PI * (j + 0.5) / 64.0);
    c = floor(c + 0.5);
    s = floor(s + 0.5);
    double wi = si * c + sq * s;
    double wq = sq * c - si * s;

    /* Replica of each tap */
    double r[BBP_NUM_CORR] = {0};
    for (int t = 0; t < 5; t++) {
      long long step = n - taps[t];
      if (step < e1_start - e1_tap_prompt) continue;
      long double pos = pos0 + rate * (long double)(step - (e1_start - e1_tap_prompt));
      long long whole = (long long)floorl(pos);
      long double frac = pos - whole;
      long long epochs = (long long)floorl((long double)whole / e1_code_len);
      int chip = (int)(whole - epochs * e1_code_len);
      int ovl = (int)((e1_ovl0 + epochs) % 25);
      int pilot = (bbp_model_code_word(model, e1_slot, chip / 32) >> (chip % 32)) & 1;
      int data = (bbp_model_code_word(model, e1_slot, 320 + chip / 32) >> (chip % 32)) & 1;
      int po = (bbp_model_code_word(model, e1_slot, 640 + ovl / 32) >> (ovl % 32)) & 1;
      int dov = 0;
      if (e1_data_len != 0) {
        int data_bit = 1000 + (int)((e1_ovl0 % e1_data_len + epochs) % e1_data_len);
        dov = (bbp_model_code_word(model, e1_slot, 640 + data_bit / 32) >> (data_bit % 32)) & 1;
      }
      long long top16 = (long long)floorl(frac * 65536.0L);
      int b11 = frac >= 0.5L;
      int b61 = (int)(((12 * top16) >> 16) & 1);
      int tm = (int)((e1_tm_mask >> (chip % 33)) & 1);
      double ps = (pilot ^ po) ? -1.0 : 1.0;
      double ds = (data ^ dov) ? -1.0 : 1.0;
      double el = ps * subcarrier(el_mode, el_neg, 10, 3, b11, b61, tm);
      if (t == 0) r[0] = el;
      if (t == 1) r[1] = el;
      if (t == 3) r[3] = el;
      if (t == 4) r[4] = el;
      if (t == 2) {
        r[2] = ps * subcarrier(p_mode, p_neg, 10, 3, b11, b61, tm);
        r[5] = ds * subcarrier(d_mode, d_neg, 10, 3, b11, b61, tm);
        r[6] = ps * (b61 ? -1.0 : 1.0);
      }
    }
    r[7] = (lfsr & 1) ? -1.0 : 1.0;
    lfsr = (lfsr >> 1) ^ ((lfsr & 1) ? 0x80200003u : 0u);
    for (int k = 0; k < BBP_NUM_CORR; k++) {
      sums[k][0] += wi * r[k];
      sums[k][1] += wq * r[k];
    }
  }
  check(dumps == 3, "three integrations recomputed");
  bbp_fe_free(fe);
  bbp_model_destroy(model);
}

/* Data overlay index */

/* Recompute with other overlays */
static void test_data_overlay_sums(void) {
  e1_slot_data_len = 12;
  e1_data_len = 12;
  test_sums(3, 1, 1, 0, 4, 0);
  e1_data_len = 0;
  test_sums(3, 1, 1, 0, 4, 0);
  e1_slot_data_len = 25;
  e1_data_len = 25;
}

/* Follow both indices */
static void data_index_case(int data_len) {
  const int ch = 5, slot = 4, pilot_len = 25, start_index = 23, set_index = 20;
  printf("data overlay index: %d-bit data beside a %d-bit pilot, started at pilot index %d\n",
         data_len, pilot_len, start_index);
  void *model = bbp_model_create((long long)SEED_SUMS + 5, 1);
  bbp_model_slot_codes(model, slot, 1023, 1023, pilot_len, 12, 1000);
  bbp_model_time_map(model, 0, 0);
  bbp_model_channel_set(model, ch, "band", 0);
  bbp_model_channel_set(model, ch, "slot", slot);
  bbp_model_channel_set(model, ch, "code_len", 1023);
  bbp_model_channel_set(model, ch, "code_div", 1540);
  bbp_model_channel_set(model, ch, "data_en", 1);
  bbp_model_channel_set(model, ch, "ovl_pilot_len", pilot_len);
  bbp_model_channel_set(model, ch, "ovl_data_len", data_len);
  bbp_model_channel_set(model, ch, "ovl_data_base", 1000);
  bbp_model_channel_set(model, ch, "int_periods", 1);
  bbp_model_channel_set(model, ch, "corr_rec_en", 0);
  check(bbp_model_channel_start(model, ch, 0, 2, 0, 0, start_index, 0) == 0, "start");

  /* Expect the set index */
  bbp_model *internal = (bbp_model *)model;
  const bbp_channel *state = &internal->engine->channels[ch];
  long long named = -1;
  int wrong = 0, data_wraps = 0, pilot_wraps = 0, data_wraps_after = 0, steps = 0;
  int last_data = -1, last_pilot = -1;
  for (long long block = 3; block < 500; block++) {
    check(bbp_model_run_to(model, 4092 * block) == 0, "model runs");
    long long epoch = state->epoch;
    if (named < 0 && epoch == 12) {
      named = epoch + 6;
      check(bbp_model_command(model, ch, 4092 * block, "secondary", named, set_index) == 0,
            "secondary index pending");

      /* Report the serving update */
      long long gen = bbp_model_shadow_get(model, ch, "gen");
      bbp_model_command_report(model, ch, (1LL << 22) | (gen << 16) | (4 << 4) | (1 << 8),
                               named - 1);
    }
    int pilot, data;
    if (named >= 0 && epoch >= named) {
      pilot = (int)((set_index + epoch - named) % pilot_len);
      data = data_len ? (int)((set_index % data_len + epoch - named) % data_len) : 0;
    } else {
      pilot = (int)((start_index + epoch) % pilot_len);
      data = data_len ? (int)((start_index % data_len + epoch) % data_len) : 0;
    }
    if (state->ovl_index != pilot || state->ovl_data_index != data) {
      if (wrong++ < 3) {
        printf("  block %lld, epoch %lld: pilot %d data %d, expected %d %d\n", block, epoch,
               state->ovl_index, state->ovl_data_index, pilot, data);
      }
    }
    if (last_data > 0 && state->ovl_data_index == 0) {
      data_wraps++;
      if (named >= 0 && epoch > named) data_wraps_after++;
    }
    if (last_pilot > 0 && state->ovl_index == 0) pilot_wraps++;
    last_data = state->ovl_data_index;
    last_pilot = state->ovl_index;
    steps++;
  }
  long long status = bbp_model_status(model, ch, "cmd_status");
  printf("  %d blocks to epoch %u, %d data and %d pilot wraps, CMD_STATUS %08llx, %d wrong\n",
         steps, state->epoch, data_wraps, pilot_wraps, status, wrong);
  check(((status >> 4) & 7) == 4 && ((status >> 8) & 3) == 1, "secondary index done");
  check(wrong == 0, "both indices follow their own counts and the set");
  check(pilot_wraps >= 2, "pilot index wraps at its length");
  if (data_len) {
    check(data_wraps_after >= 2 && data_wraps > data_wraps_after,
          "data index wraps at its own length before and after the set");
  } else {
    check(data_wraps == 0 && last_data == 0, "data index stays 0 without a data overlay");
  }
  bbp_model_destroy(model);
}

static void test_data_index(void) {
  test_data_overlay_sums();
  data_index_case(12);
  data_index_case(0);
}

/* Coasting */

static int record_flags(void *model, int ch, long long *time, long long *prompt_i) {
  uint32_t beat[4];
  if (bbp_model_expect_beat(model, BBP_REC_CORR, ch, 0, beat) != 6) return -1;
  *time = (long long)(((unsigned long long)beat[3] << 32) | beat[2]);
  int flags = (beat[0] >> 24) & 0xff;
  bbp_model_expect_beat(model, BBP_REC_CORR, ch, 2, beat);
  *prompt_i = (int32_t)beat[0];
  for (int k = 0; k < 6; k++) {
    bbp_model_expect_beat(model, BBP_REC_CORR, ch, k, beat);
    bbp_model_record_beat(model, beat);
  }
  bbp_model_record_check(model);
  return flags;
}

static void test_coast(void) {
  printf("coasting: closed-form block jump against 4,092 steps\n");
  modes[0] = 3;
  modes[1] = 1;
  modes[2] = 1;
  modes[3] = 0;
  modes[4] = 4;
  modes[5] = 0;
  void *plain = e1_model();
  void *coasted = e1_model();
  check(bbp_model_command(coasted, e1_channel, 0, "coast", 42, 0) == 0, "coast accepted");
  check(bbp_model_command(coasted, e1_channel, 0, "coast", 50, 0) == 0, "second coast accepted");
  long long latch = 4092 * 100 + 1234;
  for (int m = 0; m < 2; m++) {
    void *model = m ? coasted : plain;
    bbp_model_meas_set(model, "period_ms", 1000);
    bbp_model_meas_set(model, "offset_blocks", 100);
    bbp_model_meas_set(model, "offset_sample", 1234);
    bbp_model_meas_set(model, "enable_time", 200);
    bbp_model_meas_set(model, "enable", 1);
    /* Run past the next block */
    check(bbp_model_run_to(model, 4092 * (latch / 4092 + 2) + 1) == 0, "model runs");
  }

  /* Same phases after the coasts */
  uint32_t a[4], b[4];
  int same = 1;
  for (int beat = 1; beat <= 2; beat++) {
    check(bbp_model_expect_beat(plain, BBP_REC_MEAS_CHANNEL, e1_channel, beat, a) == 3,
          "plain entry");
    check(bbp_model_expect_beat(coasted, BBP_REC_MEAS_CHANNEL, e1_channel, beat, b) == 3,
          "coasted entry");
    if (beat == 2) {
      a[2] &= 0xffff;
      b[2] &= 0xffff;
    }
    if (memcmp(a, b, sizeof(a)) != 0) same = 0;
  }
  printf("  code and carrier at the latch: %s\n", same ? "equal" : "different");
  check(same, "coasting a block equals stepping through it");

  /* Dumps around the coast */
  long long t, p;
  int f0 = record_flags(coasted, e1_channel, &t, &p);
  printf("  dump at %lld flags %02x\n", t, f0);
  check(f0 == 0x01, "first dump has the start flag");
  int f1 = record_flags(coasted, e1_channel, &t, &p);
  printf("  dump at %lld flags %02x prompt %lld\n", t, f1, p);
  check(f1 == 0x42 && t == 4092 * 42 && p == 0,
        "boundary in the coasted block gives an overrun dump");
  int f2 = record_flags(coasted, e1_channel, &t, &p);
  printf("  dump at %lld flags %02x\n", t, f2);
  check(f2 == 0x42, "the integration open after the coast is flagged");
  bbp_model_run_to(coasted, 4092 * 130);
  int f3 = record_flags(coasted, e1_channel, &t, &p);
  printf("  dump at %lld flags %02x\n", t, f3);
  check(f3 == 0x00, "the next integration is clean");
  bbp_model_destroy(plain);
  bbp_model_destroy(coasted);
}

/* Front end */

static void test_front_end(void) {
  printf("front end: requantization levels and DC removal\n");
  void *fe = bbp_fe_create(1);
  int oi, oq, ok = 1;
  bbp_fe_set(fe, 0, "dc_shift", 0);
  static const int inputs[8] = {-8, -3, -1, 0, 1, 2, 3, 7};
  static const int levels[8] = {-3, -3, -1, 0, 1, 2, 3, 3};
  for (int k = 0; k < 8; k++) {
    bbp_fe_step(fe, 0, inputs[k], -inputs[k], &oi, &oq);
    if (oi != levels[k] || oq != -levels[k]) ok = 0;
  }
  check(ok, "levels count the default thresholds 0.5, 1.5 and 2.5 LSB");
  bbp_fe_set(fe, 0, "dc_shift", 4);
  for (int k = 0; k < 2000; k++) bbp_fe_step(fe, 0, 3, -5, &oi, &oq);
  printf("  constant input 3, -5 after 2,000 samples: %d %d\n", oi, oq);
  check(oi == 0 && oq == 0, "DC removal takes out a constant input");
  /* Blank and count a window */
  bbp_fe_free(fe);
  fe = bbp_fe_create(1);
  bbp_fe_set(fe, 0, "dc_shift", 0);
  bbp_fe_set(fe, 0, "blank_thresh", 6);
  bbp_fe_set(fe, 0, "blank_hold", 3);
  bbp_fe_set(fe, 0, "window_log2", 3);
  long long windows = bbp_fe_windows(fe, 0);
  static const int burst[8] = {2, -6, 1, 1, 1, 1, 2, -7};
  static const int burst_out[8] = {2, 0, 0, 0, 0, 1, 2, 0};
  int blank_ok = 1;
  for (int k = 0; k < 8; k++) {
    bbp_fe_step(fe, 0, burst[k], 0, &oi, &oq);
    if (oi != burst_out[k]) blank_ok = 0;
  }
  check(blank_ok, "a hit blanks itself and the following BLANK_HOLD samples");
  check(bbp_fe_windows(fe, 0) == windows + 1, "a window of 2^3 samples completes");
  long long power = bbp_fe_stat(fe, 0, windows, "power");
  long long hist0 = bbp_fe_stat(fe, 0, windows, "hist0");
  printf("  window power %lld, bin 0 %lld, blanked %lld\n", power, hist0,
         bbp_fe_stat(fe, 0, windows, "blanked"));
  check(power == 4 + 36 + 1 + 1 + 1 + 1 + 4 + 49 && hist0 == 8 + 5,
        "AGC window power and histogram");
  bbp_fe_set(fe, 0, "enable", 0);
  bbp_fe_step(fe, 0, 7, 7, &oi, &oq);
  check(oi == 0 && oq == 0, "a disabled band delivers zero");
  bbp_fe_free(fe);
}

/* Notch filter on a generated jammer */

static double tone_level(const int *si, const int *sq, int first, int n, double f) {
  double re = 0.0, im = 0.0;
  for (int k = first; k < first + n; k++) {
    double a = -2.0 * M_PI * f * k / BBP_SAMPLE_RATE;
    re += si[k] * cos(a) - sq[k] * sin(a);
    im += si[k] * sin(a) + sq[k] * cos(a);
  }
  return hypot(re, im) / n;
}

static void test_notch(void) {
  enum { N = 40000 };
  static int ri[N], rq[N], oi[2][N], oq[2][N];
  const double jammer = 2.5e6;
  printf("notch filter: a CW jammer on the front end with notch 0 off and on\n");
  void *model = bbp_model_create((long long)SEED_PEAK + 9, 1);
  bbp_model_band_set(model, 0, "noise_rms", 1.0);
  bbp_model_band_set(model, 0, "jammer_hz", jammer);
  bbp_model_band_set(model, 0, "jammer_amp", 4.0);
  capture(model, ri, rq, N);
  bbp_model_destroy(model);

  void *fe[2];
  for (int on = 0; on < 2; on++) {
    fe[on] = bbp_fe_create(1);
    bbp_fe_set(fe[on], 0, "notch0_ctrl", 0x000A0500 | on);
    for (int k = 0; k < N; k++) bbp_fe_step(fe[on], 0, ri[k], rq[k], &oi[on][k], &oq[on][k]);
  }
  double off_level = tone_level(oi[0], oq[0], N / 2, N / 2, jammer);
  double on_level = tone_level(oi[1], oq[1], N / 2, N / 2, jammer);
  double zre = (double)bbp_fe_get(fe[1], 0, "notch0_zre");
  double zim = (double)bbp_fe_get(fe[1], 0, "notch0_zim");
  double f_zero = atan2(zim, zre) / (2.0 * M_PI) * BBP_SAMPLE_RATE;
  printf("  tone at the output %.3f off, %.3f on (%.1f dB), zero at %.3f MHz, |z| %.3f, "
         "lock %lld\n",
         off_level, on_level, 20 * log10(on_level / off_level), f_zero / 1e6,
         hypot(zre, zim) / 16384.0, bbp_fe_get(fe[1], 0, "notch0_lock"));
  check(on_level < 0.1 * off_level, "notch removes the jammer by more than 20 dB");
  check(fabs(f_zero - jammer) < 50e3, "the zero sits at the jammer frequency");
  check(bbp_fe_get(fe[1], 0, "notch0_lock") == 1, "lock bit set");
  bbp_fe_free(fe[0]);
  bbp_fe_free(fe[1]);
}

/* Code-carrier ratio */

static unsigned long long mulmod(unsigned long long a, unsigned long long b, unsigned long long m) {
  unsigned long long result = 0;
  a %= m;
  while (b) {
    if (b & 1) result = (result + a) % m;
    a = (a * 2) % m;
    b >>= 1;
  }
  return result;
}

static void test_ratio(void) {
  printf("code-carrier ratio: exact phases after a long run on L5\n");
  const int channel = 3, slot = 2, code_len = 10230, div = 115;
  const long long start_block = 2, start = 4092 * start_block;
  const long long fcw = -123456789012ll;
  const long long fcw_if = 3456789ll;
  const long long latch_block = 2502;
  const int tap_prompt = 4;

  void *model = bbp_model_create((long long)SEED_RATIO, 2);
  bbp_model_band_set(model, 1, "noise", 0);
  bbp_model_slot_codes(model, slot, code_len, code_len, 20, 0, 0);
  bbp_model_time_map(model, 0, 0);
  bbp_model_fe_set(model, 1, "fcw_if", fcw_if);
  bbp_model_profile_set(model, 0, "tap_early", 2);
  bbp_model_profile_set(model, 0, "tap_prompt", tap_prompt);
  bbp_model_profile_set(model, 0, "tap_late", 6);
  bbp_model_profile_set(model, 0, "tap_very_late", 8);
  bbp_model_channel_set(model, channel, "band", 1);
  bbp_model_channel_set(model, channel, "slot", slot);
  bbp_model_channel_set(model, channel, "code_len", code_len);
  bbp_model_channel_set(model, channel, "code_div", div);
  bbp_model_channel_set(model, channel, "ovl_pilot_len", 20);
  bbp_model_channel_set(model, channel, "int_periods", 1);
  const int chip0 = 777;
  const unsigned long long frac0 = 0x123456789abcull;
  check(bbp_model_channel_start(model, channel, 0, start_block, chip0, (long long)frac0, 3, fcw) ==
            0,
        "start accepted");
  bbp_model_meas_set(model, "period_ms", 1000);
  bbp_model_meas_set(model, "offset_blocks", latch_block);
  bbp_model_meas_set(model, "offset_sample", 1234);
  bbp_model_meas_set(model, "enable_time", 0);
  bbp_model_meas_set(model, "enable", 1);
  long long latch = 4092 * latch_block + 1234;
  check(bbp_model_run_to(model, 4092 * (latch / 4092 + 2) + 1) == 0, "model runs");
  uint32_t beat1[4], beat2[4];
  check(bbp_model_expect_beat(model, BBP_REC_MEAS_CHANNEL, channel, 1, beat1) == 3,
        "channel entry");
  bbp_model_expect_beat(model, BBP_REC_MEAS_CHANNEL, channel, 2, beat2);

  /* Expected carrier phase */
  unsigned long long n = (unsigned long long)(latch - start);
  unsigned long long mag = (unsigned long long)(fcw < 0 ? -fcw : fcw);
  unsigned long long lo = (mag & 0xffffffull) * n;
  unsigned long long hi = (mag >> 24) * n + (lo >> 24);
  unsigned long long frac = ((hi & 0xffffffull) << 24) | (lo & 0xffffffull);
  unsigned long long cycles = hi >> 24;
  if (fcw < 0) {
    frac = (~frac + 1) & BBP_MASK48;
    cycles = ~cycles + (frac == 0 ? 1 : 0);
  }
  cycles &= 0xffffffffull;
  unsigned long long got_frac = beat1[0] | ((unsigned long long)(beat1[1] & 0xffff) << 32);
  unsigned long long got_cycles =
      (beat1[1] >> 16) | ((unsigned long long)(beat1[2] & 0xffff) << 16);
  printf("  carrier after %llu samples: cycles %llu frac %012llx, model %llu %012llx\n", n, cycles,
         frac, got_cycles, got_frac);
  check(got_frac == frac && got_cycles == cycles, "carrier phase is N times FCW exactly");

  /* Expected code phase
   * N steps of (K 2^46 + FCW - FCW_IF) / D from the start phase. */
  unsigned long long y = ((115ull << 46) + (unsigned long long)fcw - (unsigned long long)fcw_if) &
                         ((1ull << 54) - 1);
  unsigned long long q = y / div, r = y % div;
  unsigned long long period = (unsigned long long)code_len << 48;
  unsigned long long start_units = ((unsigned long long)chip0 << 48) | frac0;
  unsigned long long advance = (mulmod(n, q, period) + (n * r) / div) % period;
  unsigned long long total = (start_units + advance) % period;
  unsigned long long wraps_exact = 0;
  {
    /* Count epochs as whole periods crossed */
    long double rate = (long double)q + (long double)r / div;
    long double span = (long double)start_units + (long double)n * rate;
    wraps_exact = (unsigned long long)floorl(span / (long double)period);
  }
  unsigned long long got_code = beat2[0] | ((unsigned long long)(beat2[1] & 0xffff) << 32);
  unsigned long long got_chip = (beat2[1] >> 16) & 0x3fff;
  unsigned long long got_epoch = beat2[3];
  printf("  code after %llu steps: chip %llu frac %012llx epochs %llu, model %llu %012llx %llu\n",
         n, total >> 48, total & BBP_MASK48, wraps_exact, got_chip, got_code, got_epoch);
  check(got_chip == (total >> 48) && got_code == (total & BBP_MASK48),
        "code phase advances exactly 1/D of the RF-referred carrier");
  check(got_epoch == wraps_exact, "epoch count matches the periods crossed");
  bbp_model_destroy(model);
}

/* Loop arithmetic against floating point */

static void test_loop_math(void) {
  printf("loop arithmetic: CORDIC and C/N0 against floating point\n");
  bbp_rng rng;
  bbp_rng_seed(&rng, SEED_NOISE, 1);
  int phase_ok = 1, mag_ok = 1;
  for (int k = 0; k < 2000; k++) {
    double scale = pow(2.0, 30.0 * bbp_rng_uniform(&rng));
    long long i = (long long)floor(scale * (2.0 * bbp_rng_uniform(&rng) - 1.0));
    long long q = (long long)floor(scale * (2.0 * bbp_rng_uniform(&rng) - 1.0));
    if (i == 0 && q == 0) continue;
    uint64_t mag;
    int phase;
    bbp_cordic(i, q, &mag, &phase);
    double want = atan2((double)q, (double)i) / (2.0 * M_PI) * 65536.0;
    double diff = fmod(phase - want + 98304.0, 65536.0) - 32768.0;
    double hyp = hypot((double)i, (double)q);
    if (hyp < 65536.0) continue;
    if (fabs(diff) > 3.0) {
      phase_ok = 0;
      printf("  CORDIC phase of %lld %lld: %d, atan2 %.2f\n", i, q, phase, want);
    }
    if (fabs(mag / (4.0 * 1.646760258 * hyp) - 1.0) > 1e-4) {
      mag_ok = 0;
      printf("  CORDIC magnitude of %lld %lld: %llu\n", i, q, (unsigned long long)mag);
    }
  }
  check(phase_ok, "CORDIC phase within 3 LSB of atan2");
  check(mag_ok, "CORDIC magnitude is 4 x 1.6468 x |z|");

  int cn0_ok = 1;
  for (int k = 0; k < 500; k++) {
    double snr_db = -5.0 + 35.0 * bbp_rng_uniform(&rng);
    double pn = 1000.0 + 1e6 * bbp_rng_uniform(&rng);
    double pp = pn * (1.0 + pow(10.0, snr_db / 10.0));
    uint64_t avg_p = (uint64_t)sqrt(pp) * 16;
    uint64_t avg_n = (uint64_t)(sqrt(pn) / 1.1283791671) * 16;
    int cn0 = bbp_lock_cn0(avg_p, avg_n, 7680);
    double a = (double)avg_p, b = (double)avg_n * 1.1283791671;
    double want = 10 * log10((a * a - b * b) / (b * b)) * 256.0 + 7680;
    if (fabs(cn0 - want) > 0.3 * 256) cn0_ok = 0;
  }
  check(cn0_ok, "C/N0 within 0.3 dB of the floating-point ratio");
}

/* Analytic mode */

static void test_analytic(void) {
  printf("analytic mode: closed forms and noise statistics\n");
  void *model = bbp_model_create((long long)SEED_NOISE, 1);

  /* Check the BPSK envelope plateau
   * The narrow-correlator plateau is a d / 2. */
  bbp_model_analytic_set(model, "kind", BBP_SIG_BPSK1);
  bbp_model_analytic_set(model, "cutoff_hz", 0);
  bbp_model_analytic_set(model, "mp_amp", 0.5);
  double in_phase = bbp_model_envelope(model, 0.3, 0.0);
  double out_phase = bbp_model_envelope(model, 0.3, 0.5);
  printf("  BPSK(1) plateau %.6f / %.6f chips (a d / 2 = 0.0125)\n", in_phase, out_phase);
  check(fabs(in_phase - 0.0125) < 1e-6, "in-phase plateau");
  check(fabs(out_phase + 0.0125) < 1e-6, "out-of-phase plateau");

  /* CBOC at zero error */
  bbp_model_analytic_set(model, "kind", BBP_SIG_CBOC);
  bbp_model_analytic_set(model, "mp_amp", 0.0);
  bbp_model_analytic_set(model, "noise", 0);
  bbp_model_analytic_set(model, "spacing_chips", 0.0);
  bbp_model_analytic_set(model, "pilot_share", 1.0);
  bbp_model_analytic_run(model);
  double p = bbp_model_analytic_real(model, BBP_CORR_P, 0);
  double e = bbp_model_analytic_real(model, BBP_CORR_E, 0);
  double v = sqrt(10.0 / 11.0), w = sqrt(1.0 / 11.0);
  printf("  CBOC prompt/E ratio %.6f, expected %.6f\n", e / p, 0.5 * (v + w) / v);
  check(fabs(e / p - 0.5 * (v + w) / v) < 1e-9, "TM6(0.5) against CBOC at zero delay");

  /* Check band-limited CBOC */
  bbp_model_analytic_set(model, "cutoff_hz", 12e6);
  bbp_model_analytic_set(model, "spacing_chips", 0.05);
  double zero = bbp_model_envelope(model, 0.3, 0.0);
  printf("  band-limited CBOC error without reflection %.2e chips\n", zero);
  check(fabs(zero) < 1e-7, "no reflection gives no error");
  bbp_model_analytic_set(model, "mp_amp", 0.5);
  double mp = bbp_model_envelope(model, 0.1, 0.0);
  printf("  band-limited CBOC TM6(0.5), 3 dB reflection at 0.1 chip: %.5f chips (%.3f m)\n", mp,
         mp * 293.05);
  check(isfinite(mp) && fabs(mp) < 0.025, "multipath error stays inside half the spacing");

  /* Noise and early-late correlation */
  bbp_model_analytic_set(model, "mp_amp", 0.0);
  bbp_model_analytic_set(model, "kind", BBP_SIG_BPSK1);
  bbp_model_analytic_set(model, "cutoff_hz", 0);
  bbp_model_analytic_set(model, "noise", 1);
  bbp_model_analytic_set(model, "cn0_dbhz", 20.0);
  double sn = 0, se = 0, sl = 0, sel = 0;
  const int runs = 4000;
  for (int k = 0; k < runs; k++) {
    bbp_model_analytic_run(model);
    double nv = bbp_model_analytic_sum(model, BBP_CORR_N, 0);
    double ev = bbp_model_analytic_sum(model, BBP_CORR_E, 1) -
                bbp_model_analytic_real(model, BBP_CORR_E, 1);
    double lv = bbp_model_analytic_sum(model, BBP_CORR_L, 1) -
                bbp_model_analytic_real(model, BBP_CORR_L, 1);
    sn += nv * nv;
    se += ev * ev;
    sl += lv * lv;
    sel += ev * lv;
  }
  double want = 4.0 * 40920.0;
  double rho = sel / sqrt(se * sl);
  printf("  noise variance %.0f (expected %.0f), early-late correlation %.3f (expected 0.950)\n",
         sn / runs, want, rho);
  check(fabs(sn / runs / want - 1.0) < 0.08, "noise correlator variance");
  check(fabs(rho - 0.95) < 0.01, "early-late noise correlation is R(d)");
  bbp_model_destroy(model);
}

/* Carrier loop on analytic correlators */

/* Delayed loop noise bandwidth */
static double loop_bandwidth(double kp, double ki, double t) {
  double w = 0.0, start = 0.0, sum = 0.0;
  double used[3] = {0.0, 0.0, 0.0};
  for (int k = 0; k < 20000; k++) {
    double mid = start + 0.5 * used[0];
    double d = (k == 0 ? 1.0 : 0.0) - mid;
    sum += mid * mid;
    double f = w + kp * d;
    w += ki * d;
    start += used[0];
    used[0] = used[1];
    used[1] = f;
  }
  return sum / (2.0 * t);
}

static void test_pll(double cn0_db, int check_formula) {
  printf("carrier loop: coherent pilot PLL on analytic CBOC correlators at %.0f dB-Hz\n", cn0_db);
  const double t = 1e-3, n = 40920.0, bandwidth = 10.0;
  const double two48 = 281474976710656.0;

  /* Scale to a 10 Hz bandwidth */
  double wn = bandwidth / 0.53, kp = 0, ki = 0, bl = 0;
  for (int it = 0; it < 30; it++) {
    kp = 2.0 * 0.7071 * wn * t;
    ki = wn * wn * t * t;
    bl = loop_bandwidth(kp, ki, t);
    wn *= bandwidth / bl;
  }
  int s_p = 16, s_i = 7;
  int c_p = (int)floor(kp * two48 / n / 65536.0 + 0.5);
  int c_i = (int)floor(ki * two48 / n / 128.0 + 0.5);
  printf("  loop bandwidth %.2f Hz with c_pll_p %d (shift %d), c_pll_i %d (shift %d)\n", bl, c_p,
         s_p, c_i, s_i);

  void *model = bbp_model_create((long long)SEED_NOISE + 7, 1);
  bbp_model_loop_only(model, 1);
  bbp_model_loop_profile_set(model, 0, "mode", 0);
  bbp_model_loop_profile_set(model, 0, "c_pll_p", c_p);
  bbp_model_loop_profile_set(model, 0, "s_pll_p", s_p);
  bbp_model_loop_profile_set(model, 0, "c_pll_i", c_i);
  bbp_model_loop_profile_set(model, 0, "s_pll_i", s_i);
  bbp_model_channel_set(model, 0, "code_div", 1540);
  bbp_model_analytic_set(model, "kind", BBP_SIG_CBOC);
  bbp_model_analytic_set(model, "cn0_dbhz", cn0_db);
  bbp_model_analytic_set(model, "noise_rms", 1.5);
  bbp_model_analytic_set(model, "scale", 31.0);

  const double doppler = 1234.5;
  long long fcw_true = (long long)floor(doppler / BBP_SAMPLE_RATE * two48);
  long long used[3];
  used[0] = used[1] = fcw_true + 3000000;
  check(bbp_model_channel_start(model, 0, 0, 2, 0, 0, 0, used[0]) == 0, "loop start");

  long double nco = 0.0L, truth = 0.3L;
  double sum = 0.0, sum2 = 0.0;
  int count = 0, slips = 0;
  const int epochs = 20000, settle = 1000;
  for (int k = 0; k < epochs; k++) {
    long double step = (long double)used[0] * n / two48;
    long double true_step = (long double)doppler * t;
    double err = (double)((truth + 0.5L * true_step) - (nco + 0.5L * step));
    err -= floor(err + 0.5);
    bbp_model_analytic_set(model, "phase_cycles", err);
    bbp_model_analytic_set(model, "freq_hz", doppler - used[0] * BBP_SAMPLE_RATE / two48);
    bbp_model_analytic_run(model);

    uint32_t sums[16];
    for (int c = 0; c < BBP_NUM_CORR; c++) {
      sums[2 * c] = (uint32_t)bbp_model_analytic_sum(model, c, 1);
      sums[2 * c + 1] = (uint32_t)bbp_model_analytic_sum(model, c, 0);
    }
    long long boundary = 4092LL * 2 + (long long)(k + 1) * 40920;
    bbp_model_loop_dump(model, sums, 0, 1, 0, boundary, k + 1, 0, k == 0 ? 1 : 0);

    if (k >= settle) {
      sum += err;
      sum2 += err * err;
      count++;
      if (fabs(err) > 0.4) slips++;
    }
    nco += step;
    truth += true_step;
    used[0] = used[1];
    used[1] = bbp_model_shadow_get(model, 0, "carr_fcw");
  }
  double mean = sum / count;
  double sigma = sqrt(sum2 / count - mean * mean);
  double cn0_prompt = pow(10.0, cn0_db / 10.0) * 0.5 * 10.0 / 11.0;
  double formula = sqrt(bandwidth / cn0_prompt) / (2.0 * M_PI);
  printf("  phase std %.5f cycles (%.3f mm on L1), formula (13) at the prompt's C/N0 %.5f cycles, "
         "ratio %.3f\n",
         sigma, sigma * 299792458.0 / (154 * BBP_F0) * 1000.0, formula, sigma / formula);
  check(slips == 0, "no cycle slip over 20,000 epochs");
  if (check_formula) {
    check(fabs(sigma / formula - 1.0) < 0.10, "phase noise within 10% of formula (13)");
  }
  bbp_model_destroy(model);
}

/* Code loop against the error envelope */

static double dll_bias(void *model, double delay, double phase, int c_dll, int s_dll,
                       long long rate_start) {
  const double n = 40920.0, two48 = 281474976710656.0;
  bbp_model_analytic_set(model, "mp_delay_chips", delay);
  bbp_model_analytic_set(model, "mp_phase_cycles", phase);
  bbp_model_loop_profile_set(model, 0, "c_dll", c_dll);
  bbp_model_loop_profile_set(model, 0, "s_dll", s_dll);
  static long long boundary = 4092LL * 2;
  long long start_time = boundary + 40920;
  boundary = (start_time / 4092 + 2) * 4092;
  bbp_model_channel_start(model, 0, start_time, boundary / 4092, 0, 0, 0, 1000000000ll);
  int gen = (int)bbp_model_shadow_get(model, 0, "gen");

  double tau = 0.02, sum = 0.0;
  long long used[2] = {0, 0};
  int count = 0;
  for (int k = 0; k < 6000; k++) {
    bbp_model_analytic_set(model, "code_chips", tau);
    bbp_model_analytic_run(model);
    uint32_t sums[16];
    for (int c = 0; c < BBP_NUM_CORR; c++) {
      sums[2 * c] = (uint32_t)bbp_model_analytic_sum(model, c, 1);
      sums[2 * c + 1] = (uint32_t)bbp_model_analytic_sum(model, c, 0);
    }
    boundary += 40920;
    bbp_model_loop_dump(model, sums, 0, gen, 0, boundary, k + 1, 0, k == 0 ? 1 : 0);
    if (k >= 4000) {
      sum += tau;
      count++;
    }
    tau -= (double)used[0] * n / two48;
    used[0] = used[1];
    used[1] = bbp_model_shadow_get(model, 0, "code_rate_int") - rate_start;
  }
  return sum / count;
}

static void test_dll(void) {
  printf("code loop: converged DLL bias on band-limited CBOC with TM6(0.5) against the envelope\n");
  const double n = 40920.0, two48 = 281474976710656.0, chip_m = 299792458.0 / 1.023e6;
  void *model = bbp_model_create((long long)SEED_NOISE + 9, 1);
  bbp_model_loop_only(model, 1);
  bbp_model_channel_set(model, 0, "code_div", 1540);
  bbp_model_analytic_set(model, "kind", BBP_SIG_CBOC);
  bbp_model_analytic_set(model, "noise", 0);
  bbp_model_analytic_set(model, "noise_rms", 1.5);
  bbp_model_analytic_set(model, "scale", 31.0);

  /* Size a 1 Hz code loop */
  bbp_model_analytic_set(model, "mp_amp", 0.0);
  double slope = 0.0;
  for (int side = 0; side < 2; side++) {
    bbp_model_analytic_set(model, "code_chips", side ? 0.001 : -0.001);
    bbp_model_analytic_run(model);
    double e = bbp_model_analytic_real(model, BBP_CORR_E, 0);
    double l = bbp_model_analytic_real(model, BBP_CORR_L, 0);
    slope += (side ? 1.0 : -1.0) * (e - l) / (e + l) / 0.002;
  }
  double gain = 0.004 * two48 / (32768.0 * slope * n);
  int s_dll = 0;
  while (gain * 65536.0 / (1 << s_dll) > 32767.0) s_dll++;
  int c_dll = (int)floor(gain * 65536.0 / (1 << s_dll) + 0.5);
  printf("  discriminator slope %.2f per chip, c_dll %d (shift %d)\n", slope, c_dll, s_dll);

  bbp_model_channel_start(model, 0, 0, 2, 0, 0, 0, 1000000000ll);
  long long rate_start = bbp_model_shadow_get(model, 0, "code_rate_int");
  bbp_model_analytic_set(model, "mp_amp", 0.5);
  double worst = 0.0;
  static const double delays[4] = {0.05, 0.1, 0.25, 0.4};
  for (int d = 0; d < 4; d++) {
    for (int p = 0; p < 2; p++) {
      double bias = dll_bias(model, delays[d], 0.5 * p, c_dll, s_dll, rate_start);
      double envelope = bbp_model_envelope(model, delays[d], 0.5 * p);
      double diff = (bias - envelope) * chip_m;
      printf("  delay %.2f chip, %3d deg: bias %+.4f m, envelope %+.4f m, difference %+.4f m\n",
             delays[d], 180 * p, bias * chip_m, envelope * chip_m, diff);
      if (fabs(diff) > worst) worst = fabs(diff);
    }
  }
  check(worst < 0.02, "converged DLL bias within 2 cm of the envelope");
  bbp_model_destroy(model);
}

/* Closed loop on a generated signal */

static void pll_coefficients(double t, double n, double bandwidth, int *c_p, int *s_p, int *c_i,
                             int *s_i) {
  const double two48 = 281474976710656.0;
  double wn = bandwidth / 0.53, kp = 0, ki = 0;
  for (int it = 0; it < 30; it++) {
    kp = 2.0 * 0.7071 * wn * t;
    ki = wn * wn * t * t;
    wn *= bandwidth / loop_bandwidth(kp, ki, t);
  }
  double gp = kp * two48 / n, gi = ki * two48 / n;
  *s_p = 0;
  while (gp / (1 << *s_p) > 32767.0) (*s_p)++;
  *c_p = (int)floor(gp / (1 << *s_p) + 0.5);
  *s_i = 0;
  while (gi / (1 << *s_i) > 32767.0) (*s_i)++;
  *c_i = (int)floor(gi / (1 << *s_i) + 0.5);
}

static void test_closed_loop(void) {
  printf("closed loop: generated E1 CBOC at 45 dB-Hz through front end, slice, loop and lock\n");
  const int ch = 5, sl = 11, len = 4092;
  const double doppler = 1500.0, rate = 2.0, phase0 = 0.37;
  const double n = 163680.0, t = 0.004, two48 = 281474976710656.0;
  const long long s0 = 4092 * 3;

  void *model = bbp_model_create((long long)SEED_SUMS + 2, 1);
  bbp_model_slot_codes(model, sl, len, len, 25, 25, 100);
  int sat = bbp_model_sat_add(model, 0, sl, BBP_SIG_CBOC, 45.0);
  bbp_model_sat_set(model, sat, "doppler_hz", doppler);
  bbp_model_sat_set(model, sat, "doppler_rate_hz_s", rate);
  bbp_model_sat_set(model, sat, "carrier_phase_cycles", phase0);

  /* Place chip 1000.3 and bit 7 */
  double ts = s0 / BBP_SAMPLE_RATE;
  double code_at_start = 1000.3;
  double code_phase = code_at_start - 1.023e6 * ts - (doppler * ts + 0.5 * rate * ts * ts) / 1540.0;
  bbp_model_sat_set(model, sat, "code_phase_chips", code_phase);
  bbp_model_sat_set(model, sat, "ovl_index", 7);
  bbp_model_time_map(model, 0, 0);

  /* TM6(0.5) early-late, BOC(1,1) prompt, CBOC data */
  bbp_model_profile_set(model, 2, "early_late_mode", 3);
  bbp_model_profile_set(model, 2, "early_late_neg", 1);
  bbp_model_profile_set(model, 2, "tm_mask", 1);
  bbp_model_profile_set(model, 2, "tm_period", 2);
  bbp_model_profile_set(model, 2, "prompt_mode", 1);
  bbp_model_profile_set(model, 2, "data_mode", 4);
  bbp_model_profile_set(model, 2, "cboc_v", 10);
  bbp_model_profile_set(model, 2, "cboc_w", 3);
  bbp_model_profile_set(model, 2, "tap_early", 4);
  bbp_model_profile_set(model, 2, "tap_prompt", 5);
  bbp_model_profile_set(model, 2, "tap_late", 6);
  bbp_model_profile_set(model, 2, "tap_very_late", 10);

  int c_p, s_p, c_i, s_i;
  pll_coefficients(t, n, 10.0, &c_p, &s_p, &c_i, &s_i);
  double dll_gain = 0.016 * two48 / (32768.0 * 11.1 * n);
  int s_d = 0;
  while (dll_gain * 65536.0 / (1 << s_d) > 32767.0) s_d++;
  int c_d = (int)floor(dll_gain * 65536.0 / (1 << s_d) + 0.5);
  bbp_model_loop_profile_set(model, 1, "c_pll_p", c_p);
  bbp_model_loop_profile_set(model, 1, "s_pll_p", s_p);
  bbp_model_loop_profile_set(model, 1, "c_pll_i", c_i);
  bbp_model_loop_profile_set(model, 1, "s_pll_i", s_i);
  bbp_model_loop_profile_set(model, 1, "c_dll", c_d);
  bbp_model_loop_profile_set(model, 1, "s_dll", s_d);
  bbp_model_loop_profile_set(model, 1, "cn0_shift", 4);
  bbp_model_loop_profile_set(model, 1, "cn0_offset", 6139);
  bbp_model_loop_profile_set(model, 1, "cn0_threshold", 30 * 256);
  bbp_model_loop_profile_set(model, 1, "pli_threshold", 3277);
  printf("  PLL c %d/%d, %d/%d, DLL c %d/%d\n", c_p, s_p, c_i, s_i, c_d, s_d);

  bbp_model_channel_set(model, ch, "band", 0);
  bbp_model_channel_set(model, ch, "slot", sl);
  bbp_model_channel_set(model, ch, "code_len", len);
  bbp_model_channel_set(model, ch, "code_div", 1540);
  bbp_model_channel_set(model, ch, "data_en", 1);
  bbp_model_channel_set(model, ch, "ovl_pilot_len", 25);
  bbp_model_channel_set(model, ch, "ovl_data_len", 25);
  bbp_model_channel_set(model, ch, "ovl_data_base", 100);
  bbp_model_channel_set(model, ch, "rep_profile", 2);
  bbp_model_channel_set(model, ch, "loop_profile", 1);
  bbp_model_channel_set(model, ch, "int_periods", 1);
  long long fcw0 = (long long)floor((doppler + 2.0 + rate * ts) / BBP_SAMPLE_RATE * two48);
  unsigned long long frac0 = (unsigned long long)(0.3 * two48);
  check(bbp_model_channel_start(model, ch, 0, 3, 1000, (long long)frac0, 7, fcw0) == 0, "start");

  bbp_model_meas_set(model, "period_ms", 30);
  bbp_model_meas_set(model, "offset_blocks", 10);
  bbp_model_meas_set(model, "offset_sample", 0);
  bbp_model_meas_set(model, "enable_time", 0);
  bbp_model_meas_set(model, "enable", 1);

  /* Compare the carrier phase */
  double first = 0.0, worst = 0.0;
  int sets = 0, locked = 0, cn0_ok = 1;
  for (int k = 0; k < 8; k++) {
    long long latch = 4092LL * (10 + 300 * k);
    bbp_model_run_to(model, 4092 * (latch / 4092 + 2) + 1);
    uint32_t b0[4], b1[4];
    if (bbp_model_expect_beat(model, BBP_REC_MEAS_CHANNEL, ch, 0, b0) != 3) break;
    bbp_model_expect_beat(model, BBP_REC_MEAS_CHANNEL, ch, 1, b1);
    for (int beat = 0; beat < 3; beat++) {
      uint32_t b[4];
      bbp_model_expect_beat(model, BBP_REC_MEAS_CHANNEL, ch, beat, b);
      bbp_model_record_beat(model, b);
    }
    bbp_model_record_check(model);
    uint32_t h[4];
    bbp_model_expect_beat(model, BBP_REC_MEAS_HEADER, 0, 0, h);
    bbp_model_record_beat(model, h);
    bbp_model_record_check(model);

    long double frac = (long double)(b1[0] | ((unsigned long long)(b1[1] & 0xffff) << 32)) / two48;
    long double cycles = (long double)(int32_t)((b1[1] >> 16) | ((b1[2] & 0xffff) << 16));
    double tl = latch / BBP_SAMPLE_RATE;
    long double truth = doppler * (tl - ts) + 0.5L * rate * (tl * tl - ts * ts);
    double diff = (double)(cycles + frac - truth);
    int cn0 = (b0[1] & 0xffff);
    int phase_lock = (b0[0] >> 26) & 1;
    printf("  latch %lld: phase offset %+.4f cycles, C/N0 %.1f dB-Hz, phase lock %d\n", latch, diff,
           cn0 / 256.0, phase_lock);
    if (k == 5) first = diff;
    if (k >= 5 && fabs(diff - first) > worst) worst = fabs(diff - first);
    if (k >= 6) locked += phase_lock;
    if (k >= 2 && (cn0 < 38 * 256 || cn0 > 44 * 256)) cn0_ok = 0;
    sets++;
  }
  check(sets == 8, "eight measurement sets");
  check(worst < 0.03, "carrier phase follows the true phase without a slip");
  check(locked == 2, "phase lock after settling");
  check(cn0_ok, "C/N0 estimate near the prompt's 45 - 3.4 dB-Hz");
  bbp_model_destroy(model);
}

/* Commands through the loop model */

static int feed(void *model, int channel, int gen, long long boundary, int first) {
  uint32_t sums[16] = {0};
  sums[2 * BBP_CORR_P] = 20000;
  sums[2 * BBP_CORR_P + 1] = 90000;
  sums[2 * BBP_CORR_E + 1] = 60000;
  sums[2 * BBP_CORR_L + 1] = 50000;
  sums[2 * BBP_CORR_N + 1] = 3000;
  bbp_model_loop_dump(model, sums, channel, gen, 0, boundary, 1, 0, first);
  uint32_t beat[4];
  if (bbp_model_expect_beat(model, BBP_REC_CORR, channel, 0, beat) != 6) return -1;
  int flags = (beat[0] >> 24) & 0xff;
  for (int k = 0; k < 6; k++) {
    bbp_model_expect_beat(model, BBP_REC_CORR, channel, k, beat);
    bbp_model_record_beat(model, beat);
  }
  bbp_model_record_check(model);
  return flags;
}

static void test_commands(void) {
  printf("commands: start, retune, profile switch, stop, rejected and refused commands\n");
  const int ch = 4;
  void *model = bbp_model_create((long long)SEED_NOISE + 11, 1);
  bbp_model_loop_only(model, 1);
  bbp_model_channel_set(model, ch, "code_div", 1540);
  bbp_model_channel_set(model, ch, "corr_rec_en", 1);
  bbp_model_loop_profile_set(model, 1, "c_pll_p", 1000);
  bbp_model_loop_profile_set(model, 1, "s_pll_p", 16);

  check(bbp_model_status(model, ch, "cmd_status") == 0, "status reads 0 before a start");
  check(bbp_model_channel_start(model, ch, 4092, 10, 0, 0, 0, 5000000) == 0, "start");
  int gen = (int)bbp_model_shadow_get(model, ch, "gen");
  long long status = bbp_model_status(model, ch, "cmd_status");
  printf("  after start: CMD_STATUS %05llx\n", status);
  check(status == ((1 << 4) | (1 << 8) | (gen << 16) | (1 << 20)), "start done, channel starting");

  check(bbp_model_command(model, ch, 4092 * 11, "retune", 7000000, 0) == 0, "retune pending");
  check((bbp_model_status(model, ch, "cmd_status") & 0xf) == 0x7, "pending bit and opcode 3");
  check(bbp_model_command(model, ch, 4092 * 11 + 5, "profile", 1, 0) == -4,
        "second command refused");
  int flags = feed(model, ch, gen, 4092 * 20, 1);
  printf("  first update: record flags %02x, FCW %lld\n", flags,
         bbp_model_shadow_get(model, ch, "carr_fcw"));
  check(flags == 0x21, "the serving update is marked");
  check(bbp_model_shadow_get(model, ch, "carr_fcw") == 7000000, "retune sets the carrier word");
  status = bbp_model_status(model, ch, "cmd_status");
  check(status == ((3 << 4) | (1 << 8) | (gen << 16) | (2 << 20) | (1 << 22) | (1 << 24)),
        "retune done by the update of sequence number 1, channel running");
  check(bbp_model_status(model, ch, "cmd_epoch") == 1, "CMD_EPOCH names the serving dump");

  check(bbp_model_command(model, ch, 4092 * 21, "profile", 1, 0) == 0, "profile switch pending");
  feed(model, ch, gen, 4092 * 30, 0);
  long long after_switch = bbp_model_shadow_get(model, ch, "carr_fcw");
  feed(model, ch, gen, 4092 * 40, 0);
  long long with_profile = bbp_model_shadow_get(model, ch, "carr_fcw");
  printf("  FCW at the switch %lld, one update later %lld\n", after_switch, with_profile);
  check(after_switch == 7000000 && with_profile != 7000000, "profile applies from the next update");

  /* Fail a corrupted record */
  uint32_t sums[16] = {0};
  sums[2 * BBP_CORR_P + 1] = 1000;
  bbp_model_loop_dump(model, sums, ch, gen, 0, 4092 * 41 - 100, 1, 0, 0);
  uint32_t beat[4];
  for (int k = 0; k < 6; k++) {
    bbp_model_expect_beat(model, BBP_REC_CORR, ch, k, beat);
    if (k == 3) beat[1] ^= 0x10;
    bbp_model_record_beat(model, beat);
  }
  int verdict = bbp_model_record_check(model);
  printf("  corrupted record: check %d, %s", verdict, bbp_model_diff(model));
  check(verdict == 0 && strstr(bbp_model_diff(model), "beat 3") != NULL,
        "a corrupted beat is reported");

  check(bbp_model_command(model, ch, 4092 * 41, "secondary", 0, 0) == 0, "secondary index pending");
  flags = feed(model, ch, gen, 4092 * 45, 0);
  status = bbp_model_status(model, ch, "cmd_status");
  printf("  secondary index without an overlay: record flags %02x, CMD_STATUS %08llx\n", flags, status);
  check(flags == 0x20 && ((status >> 4) & 0x37) == 0x34, "refused at the next update, no overlay");
  check(bbp_model_command(model, ch, 4092 * 46, "stop", 0, 0) == 0, "stop pending");
  feed(model, ch, gen, 4092 * 50, 0);
  check(bbp_model_shadow_get(model, ch, "kind") == 3, "stop written at the next update");
  check(feed(model, ch, gen, 4092 * 60, 0) == -1, "no record after the stop");
  check(bbp_model_command(model, ch, 4092 * 61, "retune", 1, 0) == 2,
        "command to a stopped channel rejected");
  bbp_model_destroy(model);
}

/* One-code model */

static void *command_model(long long seed, int ch) {
  void *model = bbp_model_create(seed, 1);
  bbp_model_slot_codes(model, 0, 4092, 4092, 0, 0, 0);
  bbp_model_time_map(model, 0, 0);
  bbp_model_profile_set(model, 0, "tap_prompt", 2);
  bbp_model_profile_set(model, 0, "tap_late", 4);
  bbp_model_profile_set(model, 0, "tap_very_late", 6);
  bbp_model_channel_set(model, ch, "code_len", 4092);
  bbp_model_channel_set(model, ch, "code_div", 1540);
  return model;
}

/* Restart then stop a running channel */

static void test_cancel_start(void) {
  printf("cancelled restart: a stop served at once stops the running generation\n");
  const int ch = 5;
  void *model = command_model((long long)SEED_NOISE + 13, ch);
  bbp_model_meas_set(model, "period_ms", 1);
  bbp_model_meas_set(model, "offset_blocks", 4);
  bbp_model_meas_set(model, "enable_time", 0);
  bbp_model_meas_set(model, "enable", 1);
  check(bbp_model_channel_start(model, ch, 0, 3, 0, 0, 0, 1000) == 0, "first start");

  /* Stop early in block 45
   * Round 5 has not restored block 44 yet. */
  long long t = 4092LL * 45 + 100;
  check(bbp_model_channel_start(model, ch, t, 105, 0, 0, 0, 1000) == 0, "restart accepted");
  check(bbp_model_command(model, ch, t + 10, "stop", 0, 0) == 1, "stop served at once");
  check(bbp_model_status(model, ch, "stop_open") == 3, "stop block left to the round monitor");

  /* Report the stop late */
  bbp_model_run_to(model, 4092LL * 46);
  check(bbp_model_command(model, ch, t + 2000, "stopped", 44, 0) == 0, "monitored stop taken");
  check(bbp_model_status(model, ch, "stop_open") == -1, "stop block known");
  check(bbp_model_error(model)[0] == '\0', "monitored stop inside the window");
  bbp_model_run_to(model, 4092LL * 70);

  int active_sets = 0;
  for (int k = 0; k < 7; k++) {
    uint32_t h[4];
    if (bbp_model_expect_beat(model, BBP_REC_MEAS_HEADER, 0, 0, h) != 1) break;
    long long latch = (long long)(((unsigned long long)h[3] << 32) | h[2]);
    int count = h[1] & 0xff;
    bbp_model_record_beat(model, h);
    bbp_model_record_check(model);
    if (count) {
      uint32_t b[4];
      for (int beat = 0; beat < 3; beat++) {
        bbp_model_expect_beat(model, BBP_REC_MEAS_CHANNEL, ch, beat, b);
        bbp_model_record_beat(model, b);
      }
      bbp_model_record_check(model);
      active_sets++;
    }
    printf("  latch block %lld: %d channel entries\n", latch / 4092, count);
  }
  check(active_sets == 4, "entries up to block 34, none from the stop block 44 on");
  check(bbp_model_pending(model, BBP_REC_MEAS_CHANNEL, ch) == 0, "no entry left over");
  bbp_model_destroy(model);

  /* Reject a late monitored stop */
  model = bbp_model_create((long long)SEED_NOISE + 13, 1);
  bbp_model_slot_codes(model, 0, 4092, 4092, 0, 0, 0);
  bbp_model_time_map(model, 0, 0);
  bbp_model_channel_set(model, ch, "code_len", 4092);
  bbp_model_channel_set(model, ch, "code_div", 1540);
  check(bbp_model_channel_start(model, ch, 0, 3, 0, 0, 0, 1000) == 0, "first start");
  check(bbp_model_channel_start(model, ch, t, 105, 0, 0, 0, 1000) == 0, "restart accepted");
  check(bbp_model_command(model, ch, t + 10, "stop", 0, 0) == 1, "stop served at once");
  check(bbp_model_command(model, ch, t + 2000, "stopped", 49, 0) == 0, "late stop taken");
  const char *error = bbp_model_error(model);
  printf("  stop at block 49 after a write in block 45: %s", error);
  check(error[0] != '\0', "stop outside the window reported");
  bbp_model_destroy(model);
}

/* Stop before the first dump */

static void test_stop_before_update(void) {
  printf("stop before the first update: served at once although the first boundary has passed\n");
  const int ch = 4;
  const long long start_block = 6;
  const long long t1 = 4092 * (start_block + 3) + 2000;
  void *model = command_model((long long)SEED_NOISE + 15, ch);
  bbp_model_channel_set(model, ch, "corr_rec_en", 1);

  /* Place the first epoch
   * t1 is 356.9 chips of 40 samples after the start. */
  long long frac = (long long)(0.1 * 281474976710656.0);
  check(bbp_model_channel_start(model, ch, 100, start_block, 3735, frac, 0, 0) == 0, "start");
  int stop = bbp_model_command(model, ch, t1 + 30, "stop", 0, 0);
  printf("  stop at the boundary plus 30 samples: result %d\n", stop);
  check(stop == 1, "stop served at once while the channel is still starting");
  check(bbp_model_channel_start(model, ch, t1 + 40, t1 / 4092 + 3, 0, 0, 0, 0) == 0,
        "restart accepted right after");
  bbp_model_run_to(model, t1 + 4092);
  check(bbp_model_pending(model, BBP_REC_CORR, ch) == 0, "the old first dump is stale");
  bbp_model_destroy(model);
}

/* Stop after an early monitor */

static void test_stop_seen_first(void) {
  printf("stop of a starting channel: the monitored stop comes before the design's report\n");
  const int ch = 4;
  const long long start_block = 6;
  const long long t1 = 4092 * (start_block + 3) + 2000;
  void *model = command_model((long long)SEED_NOISE + 19, ch);
  bbp_model_channel_set(model, ch, "corr_rec_en", 1);
  long long frac = (long long)(0.1 * 281474976710656.0);
  check(bbp_model_channel_start(model, ch, 100, start_block, 3735, frac, 0, 0) == 0, "start");

  /* Write before the dump */
  long long write = 4092 * (t1 / 4092 + 1) + 100;
  check(bbp_model_command(model, ch, write, "stop", 0, 0) == 0, "stop waits for the report");
  check(bbp_model_command(model, ch, write + 3000, "stopped", t1 / 4092 + 1, 0) == 0,
        "monitored stop held");
  check(bbp_model_command_report(model, ch, 0x00000121, 0) == 1, "report: served at once");
  check(bbp_model_status(model, ch, "stop_open") == -1, "stop block taken from the monitor");
  check(bbp_model_error(model)[0] == '\0', "monitored stop inside the window");
  bbp_model_run_to(model, t1 + 3 * 4092);
  check(bbp_model_pending(model, BBP_REC_CORR, ch) == 0, "the first dump is stale");
  bbp_model_destroy(model);
}

/* Stop on a held dump */

static void test_stop_by_update(void) {
  printf("stop served by an update: the channel stops at the block after the dump's block\n");
  const int ch = 12;
  const long long start_block = 6;
  void *model = command_model((long long)SEED_NOISE + 17, ch);
  bbp_model_channel_set(model, ch, "corr_rec_en", 1);
  bbp_model_meas_set(model, "period_ms", 1);
  bbp_model_meas_set(model, "offset_sample", 100);
  bbp_model_meas_set(model, "enable_time", 0);
  bbp_model_meas_set(model, "enable", 1);

  /* Boundaries in blocks 9 and 49 */
  long long frac = (long long)(0.1 * 281474976710656.0);
  check(bbp_model_channel_start(model, ch, 100, start_block, 3735, frac, 0, 0) == 0, "start");
  bbp_model_run_to(model, 4092LL * 30);
  check(bbp_model_command(model, ch, 4092LL * 30, "stop", 0, 0) == 0, "stop pending");

  /* Pass block 50 while waiting */
  bbp_model_run_to(model, 4092LL * 52);
  check(bbp_model_waiting(model) == 1, "update waits for the design's choice");
  long long boundary = -1, epoch = -1, gen = -1;
  while (bbp_model_dump_next(model, ch) == 1) {
    boundary = bbp_model_dump_get(model, "boundary_time", 0);
    epoch = bbp_model_dump_get(model, "epoch", 0);
    gen = bbp_model_dump_get(model, "gen", 0);
  }
  printf("  dump at %lld, epoch %lld, generation %lld\n", boundary, epoch, gen);
  check(boundary / 4092 == 49, "second boundary in block 49");

  /* Report the stop, then the record */
  check(bbp_model_command(model, ch, 4092LL * 51, "stopped", 50, 0) == 0, "monitored stop held");
  for (int k = 0; k < 2; k++) {
    uint32_t beat[4];
    while (bbp_model_expect_beat(model, BBP_REC_CORR, ch, 0, beat) == 6) {
      long long at = (long long)(((unsigned long long)beat[3] << 32) | beat[2]);
      if (at == boundary) break;
      for (int b = 0; b < 6; b++) {
        bbp_model_expect_beat(model, BBP_REC_CORR, ch, b, beat);
        bbp_model_record_beat(model, beat);
      }
      bbp_model_record_check(model);
    }
    if (k == 1) break;
    uint32_t head[4] = {0x0601u | ((uint32_t)ch << 16), (uint32_t)epoch, (uint32_t)boundary,
                        (uint32_t)(boundary >> 32)};
    uint32_t tail[4] = {((uint32_t)gen << 8) | (2u << 24) | (1u << 28), 0, 0, 0};
    uint32_t zero[4] = {0, 0, 0, 0};
    bbp_model_record_beat(model, head);
    for (int b = 1; b < 5; b++) bbp_model_record_beat(model, zero);
    bbp_model_record_beat(model, tail);
    int r = bbp_model_record_check(model);
    (void)r;
  }
  check(bbp_model_waiting(model) == 0, "choice taken from the record");
  check(bbp_model_error(model)[0] == '\0', "monitored stop agrees with the served one");
  check(((bbp_model_status(model, ch, "cmd_status") >> 20) & 7) == 4, "stopped by an update");
  bbp_model_run_to(model, 4092LL * 70);

  /* Find the channel stopped at the latch */
  int active_after = 0, sets = 0;
  uint32_t h[4];
  while (bbp_model_expect_beat(model, BBP_REC_MEAS_HEADER, 0, 0, h) == 1) {
    long long latch = (long long)(((unsigned long long)h[3] << 32) | h[2]);
    int count = h[1] & 0xff;
    bbp_model_record_beat(model, h);
    bbp_model_record_check(model);
    if (latch >= 4092LL * 50 && count) active_after++;
    if (latch >= 4092LL * 50) sets++;
    while (count-- > 0) {
      uint32_t b[4];
      for (int beat = 0; beat < 3; beat++) {
        bbp_model_expect_beat(model, BBP_REC_MEAS_CHANNEL, ch, beat, b);
        bbp_model_record_beat(model, b);
      }
      bbp_model_record_check(model);
    }
  }
  printf("  %d sets from block 50 on, %d with the channel\n", sets, active_after);
  check(sets >= 2 && active_after == 0, "no channel entry from the stop block 50 on");
  bbp_model_destroy(model);
}

/* Take full updates as reported */

static long long last_dump(void *model, int ch, const char *field) {
  long long value = -1;
  while (bbp_model_dump_next(model, ch) == 1) value = bbp_model_dump_get(model, field, 0);
  return value;
}

static void *reported_model(long long seed, int ch, long long t1) {
  void *model = command_model(seed, ch);
  long long frac = (long long)(0.1 * 281474976710656.0);
  bbp_model_design_reports(model, 1);
  check(bbp_model_channel_start(model, ch, 100, 6, 3735, frac, 0, 0) == 0, "start");
  bbp_model_run_to(model, t1 + 3 * 4092);
  long long boundary = last_dump(model, ch, "boundary_time");
  check(bbp_model_command(model, ch, t1 + 3 * 4092, "updated", boundary, 0) == 0, "first report");
  return model;
}

static void test_design_reports(void) {
  printf("design reports: a full update is taken once the design has reported it\n");
  const int ch = 12;
  const long long t1 = 4092 * 9 + 2000;
  const long long t2 = t1 + 4092 * 40;
  const long long write = t2 + 4092 + 100;

  /* Hold the first update */
  void *model = command_model((long long)SEED_NOISE + 23, ch);
  long long frac = (long long)(0.1 * 281474976710656.0);
  bbp_model_design_reports(model, 1);
  check(bbp_model_channel_start(model, ch, 100, 6, 3735, frac, 0, 0) == 0, "start");
  bbp_model_run_to(model, t1 + 3 * 4092);
  long long state = (bbp_model_status(model, ch, "cmd_status") >> 20) & 3;
  printf("  before the report: waiting %d, state %lld\n", bbp_model_waiting(model), state);
  check(bbp_model_waiting(model) == 1 && state == 1, "unreported update holds the channel");
  long long boundary = last_dump(model, ch, "boundary_time");
  check(boundary / 4092 == 9, "first boundary in block 9");
  check(bbp_model_command(model, ch, t1 + 3 * 4092, "updated", boundary - 1, 0) == 0,
        "report of an earlier boundary");
  bbp_model_run_to(model, t1 + 3 * 4092);
  check(bbp_model_waiting(model) == 1, "report of an earlier boundary leaves the update waiting");
  check(bbp_model_command(model, ch, t1 + 3 * 4092, "updated", boundary, 0) == 0, "report taken");
  bbp_model_run_to(model, t1 + 3 * 4092);
  check(strstr(bbp_model_error(model), "did not make") != NULL,
        "report of a boundary without an update flagged");
  state = (bbp_model_status(model, ch, "cmd_status") >> 20) & 3;
  check(bbp_model_waiting(model) == 0 && state == 2, "reported update taken, channel running");
  bbp_model_destroy(model);

  /* Exclude an earlier report */
  model = reported_model((long long)SEED_NOISE + 23, ch, t1);
  bbp_model_run_to(model, t2 + 4092);
  bbp_model_dump_next(model, ch);
  long long epoch2 = bbp_model_dump_get(model, "epoch", 0);
  long long t2_seen = bbp_model_dump_get(model, "boundary_time", 0);
  int gen = (int)bbp_model_shadow_get(model, ch, "gen");
  check(t2_seen / 4092 == t2 / 4092, "second boundary 40 blocks after the first");
  check(bbp_model_command(model, ch, write, "updated", t2_seen, 0) == 0, "second report");
  check(bbp_model_command(model, ch, write, "retune", 7000000, 0) == 0, "retune pending");
  check(bbp_model_error(model)[0] == '\0', "no error before the design's choice");
  bbp_model_command_report(model, ch, (1 << 22) | (gen << 16) | (3 << 4) | (1 << 8), epoch2);
  const char *error = bbp_model_error(model);
  printf("  served by the update reported before the write: %s", error);
  check(strstr(error, "took before the write") != NULL, "update reported before the write refused");
  bbp_model_destroy(model);

  /* Include a later report */
  model = reported_model((long long)SEED_NOISE + 23, ch, t1);
  bbp_model_run_to(model, t2 + 4092);
  bbp_model_dump_next(model, ch);
  epoch2 = bbp_model_dump_get(model, "epoch", 0);
  t2_seen = bbp_model_dump_get(model, "boundary_time", 0);
  gen = (int)bbp_model_shadow_get(model, ch, "gen");
  check(bbp_model_command(model, ch, write, "retune", 7000000, 0) == 0, "retune pending");
  check(bbp_model_command(model, ch, write + 500, "updated", t2_seen, 0) == 0,
        "report after the write");
  bbp_model_run_to(model, t2 + 3 * 4092);
  check(bbp_model_waiting(model) == 1, "update waits for the design's choice");
  bbp_model_command_report(model, ch, (1 << 22) | (gen << 16) | (3 << 4) | (1 << 8), epoch2);
  bbp_model_run_to(model, t2 + 3 * 4092);
  long long status = bbp_model_status(model, ch, "cmd_status");
  printf("  served by the update reported after the write: CMD_STATUS %08llx, FCW %lld\n", status,
         bbp_model_shadow_get(model, ch, "carr_fcw"));
  check(bbp_model_waiting(model) == 0 && bbp_model_error(model)[0] == '\0', "choice accepted");
  check(status == ((3 << 4) | (1 << 8) | (gen << 16) | (2 << 20) | (1 << 22) | (2 << 24)),
        "retune done by the update of sequence number 2");
  check(bbp_model_shadow_get(model, ch, "carr_fcw") == 7000000, "retune applied at that update");
  bbp_model_destroy(model);
}

/* Served updates checked late */

static void *recorded_model(long long seed, int ch, long long t1) {
  void *model = command_model(seed, ch);
  long long frac = (long long)(0.1 * 281474976710656.0);
  bbp_model_design_reports(model, 1);
  bbp_model_channel_set(model, ch, "corr_rec_en", 1);
  check(bbp_model_channel_start(model, ch, 100, 6, 3735, frac, 0, 0) == 0, "start");
  bbp_model_run_to(model, t1 + 3 * 4092);
  long long boundary = last_dump(model, ch, "boundary_time");
  check(bbp_model_command(model, ch, t1 + 3 * 4092, "updated", boundary, 0) == 0, "first report");
  return model;
}

/* Check a correlation record
 * The opcode of beat 5 is replaced when opcode is not negative. */
static int check_corr_record(void *model, int ch, int opcode) {
  uint32_t beat[4];
  for (int k = 0; k < 6; k++) {
    if (bbp_model_expect_beat(model, BBP_REC_CORR, ch, k, beat) != 6) return -1;
    if (k == 5 && opcode >= 0) beat[0] = (beat[0] & ~(7u << 24)) | ((uint32_t)opcode << 24);
    bbp_model_record_beat(model, beat);
  }
  return bbp_model_record_check(model);
}

static void test_late_records(void) {
  printf("records checked late: a served update's record after the next command write\n");
  const int ch = 12;
  const long long t1 = 4092 * 9 + 2000;
  const long long t2 = t1 + 4092 * 40;
  const long long write = t2 + 4092 + 100;

  /* Claim a command early */
  void *model = recorded_model((long long)SEED_NOISE + 23, ch, t1);
  check(bbp_model_command(model, ch, t1 + 3 * 4092 + 10, "retune", 7000000, 0) == 0,
        "retune pending");
  check_corr_record(model, ch, 3);
  const char *error = bbp_model_error(model);
  printf("  record of the earlier update claims the retune: %s", error);
  check(strstr(error, "took before the write") != NULL, "claim of an earlier update refused");
  bbp_model_destroy(model);

  /* Check a served retune late */
  model = recorded_model((long long)SEED_NOISE + 23, ch, t1);
  check(check_corr_record(model, ch, -1) == 1, "first record matches");
  check(bbp_model_command(model, ch, write, "retune", 7000000, 0) == 0, "first retune pending");
  bbp_model_run_to(model, t2 + 4092);
  bbp_model_dump_next(model, ch);
  long long epoch2 = bbp_model_dump_get(model, "epoch", 0);
  long long t2_seen = bbp_model_dump_get(model, "boundary_time", 0);
  int gen = (int)bbp_model_shadow_get(model, ch, "gen");
  check(bbp_model_command(model, ch, write + 500, "updated", t2_seen, 0) == 0,
        "report after the write");
  bbp_model_command_report(model, ch, (1 << 22) | (gen << 16) | (3 << 4) | (1 << 8), epoch2);
  bbp_model_run_to(model, t2 + 3 * 4092);
  check(bbp_model_command(model, ch, write + 1000, "retune", 7100000, 0) == 0,
        "second retune pending");
  int verdict = check_corr_record(model, ch, -1);
  error = bbp_model_error(model);
  printf("  record of the first retune's update after the second write: check %d, errors \"%s\"\n",
         verdict, error);
  check(verdict == 1 && error[0] == '\0', "record of the served update accepted");
  check(((bbp_model_status(model, ch, "cmd_status") >> 1) & 7) == 3, "second retune still pending");
  bbp_model_destroy(model);
}

/* Two unshown stops */

static void stop_by_report(void *model, int ch, long long write, long long report_time) {
  check(bbp_model_command(model, ch, write, "stop", 0, 0) == 0, "stop pending");
  bbp_model_run_to(model, report_time);
  bbp_model_dump_next(model, ch);
  long long boundary = bbp_model_dump_get(model, "boundary_time", 0);
  long long epoch = bbp_model_dump_get(model, "epoch", 0);
  int gen = (int)bbp_model_shadow_get(model, ch, "gen");
  check(bbp_model_command(model, ch, report_time, "updated", boundary, 0) == 0, "stop's report");
  bbp_model_command_report(model, ch, (1 << 22) | (gen << 16) | (2 << 4) | (1 << 8), epoch);
  bbp_model_run_to(model, report_time);
  check(((bbp_model_status(model, ch, "cmd_status") >> 20) & 3) == 0, "stopped by an update");
}

static void test_two_stops(void) {
  printf("two stops served by updates before the round monitor shows them, matched in order\n");
  const int ch = 12;
  long long frac = (long long)(0.1 * 281474976710656.0);
  void *model = reported_model((long long)SEED_NOISE + 31, ch, 4092 * 9 + 2000);
  stop_by_report(model, ch, 4092LL * 30, 4092LL * 51);
  long long first = bbp_model_status(model, ch, "stop_unseen");
  check(bbp_model_channel_start(model, ch, 4092LL * 52 + 5, 55, 3735, frac, 0, 0) == 0, "restart");
  bbp_model_run_to(model, 4092LL * 61);
  bbp_model_dump_next(model, ch);
  long long boundary = bbp_model_dump_get(model, "boundary_time", 0);
  check(bbp_model_command(model, ch, 4092LL * 61, "updated", boundary, 0) == 0, "first report");
  stop_by_report(model, ch, 4092LL * 70, 4092LL * 100);
  printf("  stops served for blocks %lld and then the second\n", first);
  check(first == 50, "first stop served for block 50");
  check(bbp_model_command(model, ch, 4092LL * 101, "stopped", 50, 0) == 0, "first stop shown");
  long long second = bbp_model_status(model, ch, "stop_unseen");
  check(second == 99, "second stop served for block 99 still expected");
  check(bbp_model_command(model, ch, 4092LL * 101, "stopped", 99, 0) == 0, "second stop shown");
  const char *error = bbp_model_error(model);
  printf("  after both stops: %s\n", error[0] ? error : "no error");
  check(error[0] == '\0' && bbp_model_status(model, ch, "stop_unseen") == -1,
        "both stops matched in order");
  bbp_model_destroy(model);
}

/* Refuse report gaps */

static void test_update_order(void) {
  printf("update reports: each update of a channel pairs with the next report\n");
  const int ch = 12;
  const long long t1 = 4092 * 9 + 2000;

  /* Report three updates in turn */
  void *model = reported_model((long long)SEED_NOISE + 23, ch, t1);
  for (int k = 1; k <= 3; k++) {
    long long now = t1 + 3 * 4092 + k * 40 * 4092;
    bbp_model_run_to(model, now);
    long long boundary = last_dump(model, ch, "boundary_time");
    check(bbp_model_command(model, ch, now, "updated", boundary, 0) == 0, "report taken");
    printf("  update %d reported at boundary %lld\n", k, boundary);
  }
  const char *error = bbp_model_error(model);
  printf("  all reported: %s", error[0] ? error : "no error\n");
  check(error[0] == '\0' && bbp_model_status(model, ch, "unreported") == 0,
        "every update paired with its report");
  bbp_model_destroy(model);

  /* Skip a report */
  model = reported_model((long long)SEED_NOISE + 23, ch, t1);
  bbp_model_run_to(model, t1 + 3 * 4092 + 40 * 4092);
  long long skipped = last_dump(model, ch, "boundary_time");
  check(bbp_model_command(model, ch, t1 + 3 * 4092 + 40 * 4092, "updated", skipped + 40 * 4092,
                          0) == 0,
        "later report taken");
  error = bbp_model_error(model);
  printf("  update at %lld not reported: %s", skipped, error);
  check(strstr(error, "missing from the design's reports") != NULL, "skipped update flagged");
  bbp_model_destroy(model);

  /* Refuse an out-of-order report */
  model = reported_model((long long)SEED_NOISE + 23, ch, t1);
  check(bbp_model_command(model, ch, t1 + 3 * 4092, "updated", 4092 * 9, 0) == -1,
        "report of an earlier boundary refused");
  check(strstr(bbp_model_error(model), "reported after") != NULL, "report out of order flagged");
  bbp_model_destroy(model);
}

/* Check start blocks */

static void test_start_restore(void) {
  printf("start refusal: the start block is compared with the latest restore's block plus 2\n");
  const int ch = 3;
  const long long write = 4092LL * 20 + 5;
  void *model = command_model((long long)SEED_NOISE + 29, ch);
  check(bbp_model_channel_start(model, ch, write, 21, 0, 0, 0, 0) == 0,
        "no restore since reset: a start one block ahead accepted");
  bbp_model_destroy(model);

  model = command_model((long long)SEED_NOISE + 29, ch);
  bbp_model_restore(model, 18);
  check(bbp_model_channel_start(model, ch, write, 21, 0, 0, 0, 0) == 0,
        "start three blocks after the latest restore, one after the write's, accepted");
  bbp_model_destroy(model);

  model = command_model((long long)SEED_NOISE + 29, ch);
  bbp_model_restore(model, 20);
  int refused = bbp_model_channel_start(model, ch, write, 21, 0, 0, 0, 0);
  long long status = bbp_model_status(model, ch, "cmd_status");
  printf("  start at block 21 after a restore of block 20: %d, CMD_STATUS %08llx\n", refused, status);
  check(refused == -3 && status == ((1 << 4) | (3 << 8)), "start one block after the restore refused");
  check(bbp_model_channel_start(model, ch, write, 22, 0, 0, 0, 0) == 0,
        "start two blocks after the restore accepted");
  bbp_model_core_reset(model, 0);
  bbp_model_channel_set(model, ch, "code_len", 4092);
  bbp_model_channel_set(model, ch, "code_div", 1540);
  check(bbp_model_channel_start(model, ch, 5, 1, 0, 0, 0, 0) == 0,
        "after a core reset no restore is known");
  bbp_model_destroy(model);
}

/* Acquisition truth */

/* Check the acquisition code phase
 * The peak must sit half a resampled sample before the reported epoch, as the integrate-and-dump
 * window places it. */
static void acq_truth_case(double code_phase, double doppler, int snap_phase) {
  enum { N = 16384, FIRST = 1500, INPUTS = 163700 + FIRST };
  static int si[INPUTS], sq[INPUTS];
  static double yre[N], yim[N], replica[N];
  void *model = bbp_model_create((long long)SEED_ACQ, 1);
  bbp_model_slot_codes(model, 9, 4092, 4092, 25, 0, 0);
  int sat = bbp_model_sat_add(model, 0, 9, BBP_SIG_BOC11, 60.0);
  bbp_model_sat_set(model, sat, "doppler_hz", doppler);
  bbp_model_sat_set(model, sat, "code_phase_chips", code_phase);
  capture(model, si, sq, INPUTS);

  /* Resample from time index FIRST */
  memset(yre, 0, sizeof(yre));
  memset(yim, 0, sizeof(yim));
  for (int j = 0; FIRST + j < INPUTS; j++) {
    long long out = ((long long)snap_phase + 512ll * j) / 5115;
    if (out >= N) break;
    double t = (FIRST + j) / BBP_SAMPLE_RATE;
    double a = -2.0 * M_PI * doppler * t;
    yre[out] += si[FIRST + j] * cos(a) - sq[FIRST + j] * sin(a);
    yim[out] += si[FIRST + j] * sin(a) + sq[FIRST + j] * cos(a);
  }

  /* Build the replica */
  for (int s = 0; s < N; s++) {
    int h = (int)((long long)s * 1023 / 2048);
    int chip = h / 2;
    unsigned word = bbp_model_code_word(model, 9, chip / 32);
    double c = ((word >> (chip % 32)) & 1) ? -1.0 : 1.0;
    replica[s] = (h & 1) ? -c : c;
  }

  /* Correlate around the truth */
  double truth = bbp_model_acq_code_phase(model, sat, FIRST, snap_phase);
  int centre = (int)floor(truth);
  double power[9];
  int best = 0;
  for (int lag = 0; lag < 9; lag++) {
    int n = ((centre - 4 + lag) % N + N) % N;
    double re = 0.0, im = 0.0;
    for (int s = 0; s < N; s++) {
      re += yre[(s + n) % N] * replica[s];
      im += yim[(s + n) % N] * replica[s];
    }
    power[lag] = re * re + im * im;
    if (power[lag] > power[best]) best = lag;
  }
  double peak = centre - 4 + best;
  if (best > 0 && best < 8) {
    double d = power[best - 1] - 2.0 * power[best] + power[best + 1];
    if (d != 0.0) peak += 0.5 * (power[best - 1] - power[best + 1]) / d;
  }
  printf("  code phase %.2f chips, %.0f Hz, phase %d: truth %.3f, peak %.3f\n", code_phase,
         doppler, snap_phase, truth, peak);
  check(truth >= 0.0 && truth < N, "acquisition truth inside one block");
  check(fabs(peak - (truth - 0.5)) <= 0.25, "correlation peak half a sample before the truth");
  check(bbp_model_acq_bin(bbp_model_acq_doppler(model, sat, FIRST, 0)) ==
            (int)floor(doppler / 250.0 + 0.5),
        "acquisition truth bin");
  bbp_model_destroy(model);
}

static void test_acq_truth(void) {
  printf("acquisition truth: epoch position in resampled samples\n");
  acq_truth_case(1234.3, 0.0, 0);
  acq_truth_case(3000.77, 1830.0, 311);
  acq_truth_case(17.1, -2260.0, 511);
}

/* Loop model features */

static void *loop_model(int ch, int ovl_len) {
  void *model = bbp_model_create((long long)SEED_NOISE + 17, 1);
  bbp_model_loop_only(model, 1);
  bbp_model_channel_set(model, ch, "code_div", 1540);
  bbp_model_channel_set(model, ch, "corr_rec_en", 1);
  bbp_model_channel_set(model, ch, "ovl_pilot_len", ovl_len);
  bbp_model_channel_set(model, ch, "int_periods", 1);
  return model;
}

/* Feed one dump */
static int feed_dump(void *model, int ch, int gen, long long epoch, int ovl, int sign_p,
                     int sign_dp, const uint32_t *extra_sums, uint32_t *beat5) {
  uint32_t sums[16] = {0};
  if (extra_sums) memcpy(sums, extra_sums, sizeof(sums));
  sums[2 * BBP_CORR_P + 1] = (uint32_t)(sign_p ? -90000 : 90000);
  sums[2 * BBP_CORR_DP + 1] = (uint32_t)(sign_dp ? -40000 : 40000);
  sums[2 * BBP_CORR_E + 1] = 60000;
  sums[2 * BBP_CORR_L + 1] = 50000;
  sums[2 * BBP_CORR_N + 1] = 3000;
  bbp_model_loop_dump(model, sums, ch, gen, 0, 40920 * (epoch + 1), epoch, ovl, 0);
  uint32_t beat[4];
  if (bbp_model_expect_beat(model, BBP_REC_CORR, ch, 0, beat) != 6) return -1;
  int flags = (beat[0] >> 24) & 0xff;
  for (int k = 0; k < 6; k++) {
    bbp_model_expect_beat(model, BBP_REC_CORR, ch, k, beat);
    if (k == 5 && beat5) memcpy(beat5, beat, sizeof(beat));
    bbp_model_record_beat(model, beat);
  }
  bbp_model_record_check(model);
  return flags;
}

static void test_secondary(void) {
  printf("secondary index: wait, land at the last boundary before the epoch, refuse late or bad\n");
  const int ch = 6;
  void *model = loop_model(ch, 25);
  check(bbp_model_channel_start(model, ch, 4092, 10, 0, 0, 0, 5000000) == 0, "start");
  int gen = (int)bbp_model_shadow_get(model, ch, "gen");
  uint32_t beat5[4];
  feed_dump(model, ch, gen, 100, 5, 0, 0, NULL, beat5);

  /* Count down to the set
   * With E = 104 and index 20, d = 104 - e - 1 is 2, 1, then 0 at the dump of epoch 103. */
  check(bbp_model_command(model, ch, 40920 * 102, "secondary", 104, 20) == 0, "pending");
  int flags = feed_dump(model, ch, gen, 101, 6, 0, 0, NULL, beat5);
  check(flags == 0 && ((beat5[0] >> 24) & 7) == 0, "still pending two epochs ahead");
  feed_dump(model, ch, gen, 102, 7, 0, 0, NULL, beat5);
  check((bbp_model_status(model, ch, "cmd_status") & 1) == 1, "still pending one epoch ahead");
  flags = feed_dump(model, ch, gen, 103, 8, 0, 0, NULL, beat5);
  long long status = bbp_model_status(model, ch, "cmd_status");
  printf("  landing update: flags %02x, beat 5 %08x, entry index %lld, CMD_STATUS %08llx\n", flags,
         beat5[0], bbp_model_shadow_get(model, ch, "ovl_index"), status);
  check(flags == 0x20 && ((beat5[0] >> 24) & 7) == 4 && ((beat5[0] >> 28) & 3) == 1,
        "done at the update before the named epoch");
  check(bbp_model_shadow_get(model, ch, "ovl_index") == 20, "entry carries index I for d = 0");
  check(((status >> 8) & 3) == 1 && ((status >> 22) & 1) == 1, "CMD_STATUS shows done by update");
  check(bbp_model_status(model, ch, "cmd_epoch") == 103, "CMD_EPOCH is the serving dump's epoch");

  /* Refuse a passed epoch */
  check(bbp_model_command(model, ch, 40920 * 105, "secondary", 100, 3) == 0, "pending again");
  feed_dump(model, ch, gen, 104, 21, 0, 0, NULL, beat5);
  check(((beat5[0] >> 24) & 7) == 4 && ((beat5[0] >> 28) & 3) == 3, "an epoch in the past refused");

  /* Refuse an index beyond the overlay */
  check(bbp_model_command(model, ch, 40920 * 106, "secondary", 200, 25) == 0, "pending, bad index");
  feed_dump(model, ch, gen, 105, 22, 0, 0, NULL, beat5);
  check(((beat5[0] >> 28) & 3) == 3, "index at the overlay length refused");

  /* Two periods per integration
   * The index lands d = 1 behind. */
  bbp_model_channel_set(model, ch, "int_periods", 2);
  check(bbp_model_command(model, ch, 40920 * 107, "secondary", 110, 0) == 0, "pending, N = 2");
  feed_dump(model, ch, gen, 107, 24, 0, 0, NULL, beat5);
  check(((beat5[0] >> 24) & 7) == 4 && ((beat5[0] >> 28) & 3) == 1, "done with d = 1 < N");
  check(bbp_model_shadow_get(model, ch, "ovl_index") == 24, "index (0 - 1) mod 25");
  bbp_model_destroy(model);
}

static void test_cboc_prompt(void) {
  printf("CBOC-matched prompt: C from P and B, used for the PLL and for C/N0\n");
  const int ch = 7;
  void *model = loop_model(ch, 0);
  bbp_model_loop_profile_set(model, 2, "c_pll_p", 8000);
  bbp_model_loop_profile_set(model, 2, "s_pll_p", 20);
  bbp_model_loop_profile_set(model, 2, "cboc_v", 31243);
  bbp_model_loop_profile_set(model, 2, "cboc_w", -9880);
  bbp_model_loop_profile_set(model, 2, "prompt_pll", 1);
  bbp_model_channel_set(model, ch, "loop_profile", 2);
  check(bbp_model_channel_start(model, ch, 4092, 10, 0, 0, 0, 0) == 0, "start");
  int gen = (int)bbp_model_shadow_get(model, ch, "gen");

  /* Place P, B and C
   * P points at +30 degrees and B at -60 degrees, so C lies in between. */
  uint32_t sums[16] = {0};
  sums[2 * BBP_CORR_B61 + 1] = (uint32_t)(int32_t)25000;
  sums[2 * BBP_CORR_B61] = (uint32_t)(int32_t)-43301;
  uint32_t beat5[4];
  uint32_t raw[16];
  memcpy(raw, sums, sizeof(raw));
  raw[2 * BBP_CORR_P + 1] = 90000;
  raw[2 * BBP_CORR_P] = 51962;
  bbp_model_loop_dump(model, raw, ch, gen, 0, 40920, 0, 0, 0);
  uint32_t beat[4];
  for (int k = 0; k < 6; k++) {
    bbp_model_expect_beat(model, BBP_REC_CORR, ch, k, beat);
    if (k == 5) memcpy(beat5, beat, sizeof(beat));
    bbp_model_record_beat(model, beat);
  }
  bbp_model_record_check(model);
  long long c_i = (long long)floor((31243.0 * 90000 - 9880.0 * 25000) / 32768.0);
  long long c_q = (long long)floor((31243.0 * 51962 - 9880.0 * -43301) / 32768.0);
  printf("  C = %d %d, expected %lld %lld\n", (int32_t)beat5[2], (int32_t)beat5[3], c_i, c_q);
  check((int32_t)beat5[2] == c_i && (int32_t)beat5[3] == c_q, "record carries C");
  double angle = atan2((double)c_q, (double)c_i) / (2 * M_PI);
  long long fcw = bbp_model_shadow_get(model, ch, "carr_fcw");
  double expected = angle * 65536.0 * 8000.0 * 16.0;
  printf("  FCW %lld from the angle of C %.4f cycle, expected about %.0f\n", fcw, angle, expected);
  check(fabs((double)fcw - expected) < 0.01 * fabs(expected), "PLL uses the angle of C");

  /* Leave C at zero without either bit */
  bbp_model_loop_profile_set(model, 2, "prompt_pll", 0);
  feed_dump(model, ch, gen, 1, 0, 0, 0, sums, beat5);
  check(beat5[2] == 0 && beat5[3] == 0, "C is zero when the profile does not select it");
  bbp_model_destroy(model);
}

static void test_bit_sync(void) {
  printf("bit sync: 20 ms data bits on the prompt, sync declared, then lost without bits\n");
  const int ch = 3;
  void *model = loop_model(ch, 0);
  bbp_model_channel_set(model, ch, "bit_en", 1);
  bbp_model_channel_set(model, ch, "bit_window", 200);
  bbp_model_channel_set(model, ch, "bit_min", 4);
  bbp_model_channel_set(model, ch, "bit_margin", 3);
  check(bbp_model_channel_start(model, ch, 4092, 10, 0, 0, 0, 0) == 0, "start");
  int gen = (int)bbp_model_shadow_get(model, ch, "gen");

  /* Bit edges at e mod 20 = 13 */
  unsigned long long bits = 0xb5a3c96e4d21f7a9ull;
  long long epoch = 0;
  for (; epoch < 201; epoch++) {
    int bit = (int)((bits >> (((epoch + 7) / 20) % 64)) & 1);
    feed_dump(model, ch, gen, epoch, 0, bit, 0, NULL, NULL);
  }
  bbp_model_lock_query(model, ch, 1ll << 40);
  long long sync = bbp_model_lock_field(model, "bit_sync");
  long long offset = bbp_model_lock_field(model, "bit_offset");
  printf("  after %lld epochs: bit_sync %lld, offset %lld, SYNC_STATUS %05llx\n", epoch, sync,
         offset, bbp_model_status(model, ch, "sync_status"));
  check(sync == 1 && offset == 13, "sync at offset 13");

  /* Tolerate an epoch gap
   * A gap gives no comparison, and no bits lose sync at the next window. */
  for (epoch = 205; epoch < 405; epoch++) feed_dump(model, ch, gen, epoch, 0, 0, 0, NULL, NULL);
  bbp_model_lock_query(model, ch, 1ll << 40);
  check(bbp_model_lock_field(model, "bit_sync") == 1, "held until the window ends");
  feed_dump(model, ch, gen, epoch++, 0, 0, 0, NULL, NULL);
  bbp_model_lock_query(model, ch, 1ll << 40);
  check(bbp_model_lock_field(model, "bit_sync") == 0, "lost once a window sees no bit edge");

  /* Disabling clears the offset */
  bbp_model_channel_set(model, ch, "bit_en", 0);
  feed_dump(model, ch, gen, epoch++, 0, 0, 0, NULL, NULL);
  check(bbp_model_status(model, ch, "sync_status") == 0, "BIT_EN 0 clears the state");
  bbp_model_destroy(model);
}

static void test_sym_sync(void) {
  printf("symbol sync: NH20 phase found from the pilot sign and the replica index\n");
  const int ch = 2;
  const int n = 20;
  const uint32_t nh20 = 0x0004d5b2u;
  const int shift = 7;
  void *model = loop_model(ch, n);
  bbp_model_channel_set(model, ch, "sym_en", 1);
  bbp_model_channel_set(model, ch, "sym_length", n - 1);
  bbp_model_channel_set(model, ch, "sync_pattern", nh20);
  bbp_model_channel_set(model, ch, "sym_window", 400);
  bbp_model_channel_set(model, ch, "sym_min", 300);
  bbp_model_channel_set(model, ch, "sym_margin", 100);
  check(bbp_model_channel_start(model, ch, 4092, 10, 0, 0, 0, 0) == 0, "start");
  int gen = (int)bbp_model_shadow_get(model, ch, "gen");

  /* Offset the replica index */
  for (long long epoch = 0; epoch < 400; epoch++) {
    int x = (int)((11 + epoch) % n);
    int signal = (int)((nh20 >> ((x + shift) % n)) & 1);
    int replica = (int)((nh20 >> x) & 1);
    feed_dump(model, ch, gen, epoch, (x + 1) % n, signal ^ replica, 0, NULL, NULL);
  }
  long long status = bbp_model_status(model, ch, "sync_status");
  long long index = bbp_model_status(model, ch, "sym_index");
  long long epoch_read = bbp_model_status(model, ch, "sym_epoch");
  printf("  SYNC_STATUS %05llx, SYM_EPOCH %lld, SYM_INDEX %lld\n", status, epoch_read, index);
  check(((status >> 1) & 1) == 1 && ((status >> 16) & 31) == shift, "lock at the right offset");
  check(index == (((11 + epoch_read) % n + 1) % n + shift) % n, "SYM_INDEX names the signal index");
  bbp_model_destroy(model);
}

/* Second tone and overlay edits */

static void test_two_tones(void) {
  enum { N = 80000 };
  static int ri[N], rq[N], oi[N], oq[N];
  const double tone[2] = {3.3e6, -1.9e6};
  printf("two tones: notch 0 and notch 1 adapting from a zero of 0\n");
  void *model = bbp_model_create((long long)SEED_PEAK + 21, 1);
  bbp_model_band_set(model, 0, "noise_rms", 2.0);
  bbp_model_band_set(model, 0, "jammer_hz", tone[0]);
  bbp_model_band_set(model, 0, "jammer_amp", 3.5);
  bbp_model_band_set(model, 0, "jammer2_hz", tone[1]);
  bbp_model_band_set(model, 0, "jammer2_amp", 2.5);
  capture(model, ri, rq, N);
  bbp_model_destroy(model);

  /* Show both tones in the raw input */
  for (int t = 0; t < 2; t++) {
    double level = tone_level(ri, rq, N / 2, N / 2, tone[t]);
    printf("  input tone %d at %.1f MHz: %.2f LSB\n", t, tone[t] / 1e6, level);
    check(level > (t == 0 ? 3.0 : 2.0), "generator gives both tones");
  }

  /* Find both notch zeros */
  void *fe = bbp_fe_create(1);
  bbp_fe_set(fe, 0, "notch0_ctrl", 0x000A0501);
  bbp_fe_set(fe, 0, "notch1_ctrl", 0x000A0501);
  for (int k = 0; k < N; k++) bbp_fe_step(fe, 0, ri[k], rq[k], &oi[k], &oq[k]);
  int found[2] = {0, 0};
  for (int n = 0; n < 2; n++) {
    char zre_name[16], zim_name[16], lock_name[16];
    snprintf(zre_name, sizeof zre_name, "notch%d_zre", n);
    snprintf(zim_name, sizeof zim_name, "notch%d_zim", n);
    snprintf(lock_name, sizeof lock_name, "notch%d_lock", n);
    double zre = (double)bbp_fe_get(fe, 0, zre_name);
    double zim = (double)bbp_fe_get(fe, 0, zim_name);
    double f_zero = atan2(zim, zre) / (2.0 * M_PI) * BBP_SAMPLE_RATE;
    printf("  notch %d: zero at %.3f MHz, |z| %.3f, lock %lld\n", n, f_zero / 1e6,
           hypot(zre, zim) / 16384.0, bbp_fe_get(fe, 0, lock_name));
    for (int t = 0; t < 2; t++) {
      if (fabs(f_zero - tone[t]) < 100e3) found[t] = 1;
    }
  }
  check(found[0] && found[1], "each tone has a notch zero within 100 kHz");
  bbp_fe_free(fe);

  /* Read back overlay bits */
  model = bbp_model_create((long long)SEED_PEAK + 22, 1);
  check(bbp_model_slot_codes(model, 3, 10230, 10230, 20, 20, 1024) == 0, "slot codes");
  for (int k = 10; k < 20; k++) {
    check(bbp_model_slot_ovl_set(model, 3, 1024 + k, bbp_model_slot_ovl_get(model, 3, 1014 + k)) ==
              0,
          "overlay bit set");
  }
  unsigned int word = bbp_model_code_word(model, 3, 640 + 1024 / 32);
  check(((word >> 10) & 0x3ff) == (word & 0x3ff), "copied bits read back");
  check(bbp_model_slot_ovl_set(model, 3, 2048, 1) < 0, "overlay bit outside the area refused");
  check(bbp_model_slot_ovl_get(model, 4, 0) < 0, "overlay of an empty slot refused");
  bbp_model_destroy(model);
}

int main(void) {
  test_spectrum();
  test_peak();
  test_generator_features();
  test_l5_overlays();
  test_sums(3, 1, 1, 0, 4, 0);
  test_sums(0, 0, 5, 0, 2, 1);
  test_sums(2, 0, 4, 1, 6, 0);
  test_data_index();
  test_coast();
  test_front_end();
  test_notch();
  test_ratio();
  test_loop_math();
  test_analytic();
  test_pll(45.0, 1);
  test_pll(27.0, 0);
  test_dll();
  test_closed_loop();
  test_commands();
  test_cancel_start();
  test_stop_before_update();
  test_stop_by_update();
  test_stop_seen_first();
  test_design_reports();
  test_late_records();
  test_update_order();
  test_two_stops();
  test_start_restore();
  test_acq_truth();
  test_secondary();
  test_cboc_prompt();
  test_bit_sync();
  test_sym_sync();
  test_two_tones();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
