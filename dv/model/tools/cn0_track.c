/* C/N0 of a tracked BOC(1,1) channel */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bbp_model.h"

#define FS 40.92e6
#define TWO48 281474976710656.0
#define MS_SAMPLES 40920LL
#define BLOCK 4092LL
#define MAX_MS 4000

static double arg(int argc, char **argv, const char *name, double value) {
  size_t n = strlen(name);
  for (int k = 1; k < argc; k++) {
    if (!strncmp(argv[k], name, n) && argv[k][n] == '=') value = atof(argv[k] + n + 1);
  }
  return value;
}

static void loop_profile(void *model, int profile, int pull_in) {
  bbp_model_loop_profile_set(model, profile, "mode", 1);
  bbp_model_loop_profile_set(model, profile, "c_pll_p", pull_in ? 0 : 18757);
  bbp_model_loop_profile_set(model, profile, "s_pll_p", pull_in ? 0 : 9);
  bbp_model_loop_profile_set(model, profile, "c_pll_i", 24602);
  bbp_model_loop_profile_set(model, profile, "s_pll_i", 8);
  bbp_model_loop_profile_set(model, profile, "c_fll", 16794);
  bbp_model_loop_profile_set(model, profile, "s_fll", pull_in ? 14 : 13);
  bbp_model_loop_profile_set(model, profile, "c_dll", 25078);
  bbp_model_loop_profile_set(model, profile, "s_dll", 9);
  bbp_model_loop_profile_set(model, profile, "cn0_shift", 3);
  bbp_model_loop_profile_set(model, profile, "cn0_offset", 6139);
  bbp_model_loop_profile_set(model, profile, "cn0_threshold", 35 * 256);
  bbp_model_loop_profile_set(model, profile, "pli_threshold", 3000);
  bbp_model_loop_profile_set(model, profile, "slip_threshold", 8000);
}

/* Take a channel's records */
static int take(void *model, int type, int channel, uint32_t beats[][4], int max_beats) {
  int length = 0;
  while (bbp_model_pending(model, type, channel) > 0) {
    length = bbp_model_expect_beat(model, type, channel, 0, beats[0]);
    if (length < 1 || length > max_beats) return -1;
    for (int beat = 0; beat < length; beat++) {
      bbp_model_expect_beat(model, type, channel, beat, beats[beat]);
    }
    for (int beat = 0; beat < length; beat++) {
      bbp_model_record_beat(model, beats[beat]);
    }
    if (bbp_model_record_check(model) != 1) return -1;
    if (type == BBP_REC_CORR) return length;
  }
  return length;
}

int main(int argc, char **argv) {
  long long seed = (long long)arg(argc, argv, "seed", 4103);
  double cn0 = arg(argc, argv, "cn0", 45.0);
  double share = arg(argc, argv, "share", 0.5);
  double cutoff = arg(argc, argv, "cutoff", 12.0e6);
  int ms = (int)arg(argc, argv, "ms", 1200);
  int settle = (int)arg(argc, argv, "settle", 300);
  int stretch_from = (int)arg(argc, argv, "from", 54);
  int stretch_to = (int)arg(argc, argv, "to", 147);
  int window = (int)arg(argc, argv, "window", 94);
  int pull_in = (int)arg(argc, argv, "pull_in", 1);
  const int channel = 0, slot = 5;
  const double if_hz = 2.5e6;

  /* Hand-off of seed 4103 */
  const double doppler = 4382.6, code0 = 2985.796;
  const long long gen0 = 10, start_block = 238;
  const double start_code = 2781.4968, start_hz = 2504372.1;
  if (ms > MAX_MS) ms = MAX_MS;

  printf("cn0_track: seed %lld, %.1f dB-Hz, pilot share %.2f, cutoff %.0f Hz, %d ms, %s profile\n",
         seed, cn0, share, cutoff, ms, pull_in ? "pull-in" : "tracking");

  /* Band and front end */
  void *model = bbp_model_create(seed, 1);
  bbp_model_band_set(model, 0, "noise_rms", 2.0);
  bbp_model_band_set(model, 0, "if_hz", if_hz);
  bbp_model_band_set(model, 0, "cutoff_hz", cutoff);
  bbp_model_fe_set(model, 0, "enable", 1);
  bbp_model_fe_set(model, 0, "dc_shift", 10);
  bbp_model_fe_set(model, 0, "t1", 8);
  bbp_model_fe_set(model, 0, "t2", 24);
  bbp_model_fe_set(model, 0, "t3", 40);
  bbp_model_fe_set(model, 0, "window_log2", 12);
  bbp_model_fe_set(model, 0, "fcw_if", (long long)(if_hz / FS * TWO48));

  /* Satellite */
  bbp_model_slot_codes(model, slot, 4092, 4092, 25, 0, 0);
  int sat = bbp_model_sat_add(model, 0, slot, BBP_SIG_BOC11, cn0);
  bbp_model_sat_set(model, sat, "doppler_hz", doppler);
  bbp_model_sat_set(model, sat, "code_phase_chips", code0);
  bbp_model_sat_set(model, sat, "carrier_phase_cycles", 0.3);
  bbp_model_sat_set(model, sat, "pilot_share", share);
  bbp_model_time_map(model, 0, gen0);

  /* BOC(1,1) replica */
  bbp_model_profile_set(model, 1, "early_late_mode", 1);
  bbp_model_profile_set(model, 1, "prompt_mode", 1);
  bbp_model_profile_set(model, 1, "data_mode", 1);
  bbp_model_profile_set(model, 1, "tm_period", 1);
  bbp_model_profile_set(model, 1, "tap_early", 8);
  bbp_model_profile_set(model, 1, "tap_prompt", 12);
  bbp_model_profile_set(model, 1, "tap_late", 16);
  bbp_model_profile_set(model, 1, "tap_very_late", 24);
  loop_profile(model, 2, pull_in);

  /* Channel */
  bbp_model_channel_set(model, channel, "band", 0);
  bbp_model_channel_set(model, channel, "slot", slot);
  bbp_model_channel_set(model, channel, "code_len", 4092);
  bbp_model_channel_set(model, channel, "data_en", 1);
  bbp_model_channel_set(model, channel, "ovl_pilot_len", 25);
  bbp_model_channel_set(model, channel, "code_div", 1540);
  bbp_model_channel_set(model, channel, "rep_profile", 1);
  bbp_model_channel_set(model, channel, "loop_profile", 2);
  bbp_model_channel_set(model, channel, "int_periods", 1);
  bbp_model_channel_set(model, channel, "corr_rec_en", 1);
  int chip = (int)floor(start_code);
  long long frac = (long long)((start_code - chip) * TWO48);
  long long fcw = (long long)(start_hz / FS * TWO48);
  if (bbp_model_channel_start(model, channel, BLOCK * (start_block - 4), start_block, chip, frac, 0,
                              fcw) != 0) {
    printf("cn0_track: start refused\n");
    return 1;
  }
  bbp_model_meas_set(model, "period_ms", 1);
  bbp_model_meas_set(model, "enable_time", 0);
  bbp_model_meas_set(model, "enable", 1);

  /* Run and gather readings */
  static double reading[MAX_MS + 1];
  static int have[MAX_MS + 1];
  double rate = (1.023e6 + doppler / 1540.0) / FS;
  double window_pp = 0, window_pn = 0, window_cn0 = 0;
  double settled_pp = 0, settled_pn = 0, settled_error = 0;
  double stretch_pp = 0, stretch_pn = 0;
  int window_dumps = 0, window_readings = 0, settled_readings = 0, failed = 0;
  int settled_dumps = 0, stretch_dumps = 0;
  for (int t = 1; t <= ms; t++) {
    long long latch = MS_SAMPLES * t;
    uint32_t beats[8][4];
    uint32_t header[8][4];
    bbp_model_run_to(model, BLOCK * (latch / BLOCK + 3) + 1);

    /* Prompt and noise correlator powers */
    int length;
    while ((length = take(model, BBP_REC_CORR, channel, beats, 8)) > 0) {
      double pi = (int32_t)beats[2][0], pq = (int32_t)beats[2][1];
      double ni = (int32_t)beats[4][2], nq = (int32_t)beats[4][3];
      long long boundary = beats[0][2] | ((long long)beats[0][3] << 32);
      double pp = pi * pi + pq * pq, pn = ni * ni + nq * nq;
      window_pp += pp;
      window_pn += pn;
      window_dumps++;
      if (boundary > MS_SAMPLES * settle) {
        settled_pp += pp;
        settled_pn += pn;
        settled_dumps++;
      }
      if (boundary > MS_SAMPLES * stretch_from && boundary <= MS_SAMPLES * stretch_to) {
        stretch_pp += pp;
        stretch_pn += pn;
        stretch_dumps++;
      }
    }
    if (length < 0) failed++;

    /* Measurement record of the channel */
    length = take(model, BBP_REC_MEAS_CHANNEL, channel, beats, 8);
    if (length < 0) failed++;
    if (take(model, BBP_REC_MEAS_HEADER, 0, header, 8) < 0) failed++;
    if (length != 3) continue;
    reading[t] = (beats[0][1] & 0xffff) / 256.0;
    have[t] = 1;
    double code = ((beats[2][1] >> 16) & 0x3fff) +
                  (beats[2][0] | ((unsigned long long)(beats[2][1] & 0xffff) << 32)) / TWO48;
    double error = code - fmod(code0 + rate * (MS_SAMPLES * t + gen0), 4092.0);
    error -= 4092.0 * floor(error / 4092.0 + 0.5);
    window_cn0 += reading[t];
    window_readings++;
    if (t > settle) {
      settled_error += error;
      settled_readings++;
    }

    /* Report each window */
    if (t % window == 0 && window_dumps > 0 && window_readings > 0) {
      printf("  %4d ms: C/N0 reading %.2f, from the correlator powers %.2f (noise %.3g), code "
             "error %+.4f chips\n",
             t, window_cn0 / window_readings,
             10.0 * log10((window_pp - window_pn) / window_pn / 0.004), window_pn / window_dumps,
             error);
      window_pp = window_pn = window_cn0 = 0;
      window_dumps = window_readings = 0;
    }
  }

  /* Reading statistics after settling */
  double sum = 0, sum2 = 0, stretch = 0, means = 0, means2 = 0;
  int count = 0, stretch_count = 0, windows = 0;
  for (int t = settle + 1; t <= ms; t++) {
    if (!have[t]) continue;
    sum += reading[t];
    sum2 += reading[t] * reading[t];
    count++;
  }

  /* Sum the stretch */
  for (int t = stretch_from; t <= stretch_to && t <= ms; t++) {
    if (!have[t]) continue;
    stretch += reading[t];
    stretch_count++;
  }

  /* Average over windows */
  for (int first = settle + 1; first + window - 1 <= ms; first += window) {
    double mean = 0;
    int n = 0;
    for (int t = first; t < first + window; t++) {
      if (have[t]) {
        mean += reading[t];
        n++;
      }
    }
    if (n == 0) continue;
    mean /= n;
    means += mean;
    means2 += mean * mean;
    windows++;
  }
  if (count < 2 || stretch_count == 0 || windows < 2 || settled_pn <= 0 || stretch_pn <= 0) {
    printf("cn0_track: too few readings\n");
    return 1;
  }

  /* Report the readings */
  double mean = sum / count;
  double spread = sqrt(sum2 / count - mean * mean);
  double window_mean = means / windows;
  double window_spread = sqrt(means2 / windows - window_mean * window_mean);
  printf("cn0_track: after %d ms: reading %.2f dB-Hz (single readings %.2f dB rms, %d-ms means "
         "%.2f dB rms), correlator powers %.2f dB-Hz, code error %+.4f chips\n",
         settle, mean, spread, window, window_spread,
         10.0 * log10((settled_pp - settled_pn) / settled_pn / 0.004),
         settled_error / settled_readings);
  printf("cn0_track: %d to %d ms: reading %.2f dB-Hz, correlator powers %.2f dB-Hz (noise %.3g "
         "against %.3g after settling)\n",
         stretch_from, stretch_to, stretch / stretch_count,
         10.0 * log10((stretch_pp - stretch_pn) / stretch_pn / 0.004),
         stretch_pn / stretch_dumps, settled_pn / settled_dumps);

  /* Fail on model errors */
  const char *errors = bbp_model_error(model);
  if (errors && *errors) {
    printf("cn0_track: model errors: %s\n", errors);
    failed++;
  }
  if (failed) printf("cn0_track: %d record checks failed\n", failed);
  bbp_model_destroy(model);
  return failed ? 1 : 0;
}
