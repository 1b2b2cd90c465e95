/* Acquisition truth from the generator */

#include <math.h>
#include <stdio.h>

#include "bbp_engine.h"
#include "bbp_model_internal.h"

#define ACQ_RESAMPLE_STEP 512.0
#define ACQ_RESAMPLE_MODULUS 5115.0
#define ACQ_BLOCK 16384.0
#define ACQ_BIN_HZ 250.0

#define MODEL(handle) ((bbp_model *)(handle))

static const bbp_sat *find_sat(const bbp_model *model, int index) {
  if (model == NULL || index < 0 || index >= model->num_sats) return NULL;
  return &model->sats[index];
}

/* Received pilot chip count */
static double received_chip(const bbp_sat *sat, double n) {
  double t = n / BBP_SAMPLE_RATE;
  double f_chip = bbp_band_k(sat->band) * BBP_F0 / sat->chip_div;
  double range = sat->doppler_hz * t + 0.5 * sat->doppler_rate * t * t;
  return sat->code_phase + f_chip * t + range / sat->chip_div;
}

static double chip_rate(const bbp_sat *sat, double n) {
  double t = n / BBP_SAMPLE_RATE;
  double f_chip = bbp_band_k(sat->band) * BBP_F0 / sat->chip_div;
  return (f_chip + (sat->doppler_hz + sat->doppler_rate * t) / sat->chip_div) / BBP_SAMPLE_RATE;
}

/* Samples to the next pilot period */
static double samples_to_epoch(const bbp_model *model, const bbp_sat *sat, double n) {
  const bbp_slot *slot = model->slots[sat->slot];
  double len = (slot != NULL && slot->pilot_len > 0) ? slot->pilot_len : 1.0;
  double x = received_chip(sat, n);
  double target = len * ceil(x / len);
  double tau = 0.0;

  /* Refine by Newton steps
   * They settle at once without a Doppler rate. */
  for (int step = 0; step < 4; step++) {
    tau += (target - received_chip(sat, n + tau)) / chip_rate(sat, n + tau);
  }
  return tau;
}

/* Expected code phase of a search
 * The resampled position of the next pilot epoch, modulo one block. */
double bbp_model_acq_code_phase(void *handle, int sat_index, long long snap_index,
                                int snap_phase) {
  bbp_model *model = MODEL(handle);
  const bbp_sat *sat = find_sat(model, sat_index);
  if (sat == NULL) return -1.0;
  double gen = (double)bbp_gen_of_time(model, snap_index);
  double tau = samples_to_epoch(model, sat, gen);
  double phase = (snap_phase + ACQ_RESAMPLE_STEP * tau) / ACQ_RESAMPLE_MODULUS;
  return fmod(phase, ACQ_BLOCK);
}

/* Carrier from the mixer frequency */
double bbp_model_acq_doppler(void *handle, int sat_index, long long time_index,
                             long long center_word) {
  bbp_model *model = MODEL(handle);
  const bbp_sat *sat = find_sat(model, sat_index);
  if (sat == NULL) return 0.0;
  double t = (double)bbp_gen_of_time(model, time_index) / BBP_SAMPLE_RATE;
  double center = (double)(center_word & 0xffffffffll) * BBP_SAMPLE_RATE / 4294967296.0;
  return model->bands[sat->band].if_hz + sat->doppler_hz + sat->doppler_rate * t - center;
}

/* Nearest Doppler bin of a frequency offset */
int bbp_model_acq_bin(double offset_hz) { return (int)floor(offset_hz / ACQ_BIN_HZ + 0.5); }

/* Write snapshot input samples
 * Samples go out as signed byte pairs (I, Q) for an independent recomputation. Returns the count
 * written or -1. */
int bbp_model_acq_dump(void *handle, int band, long long first, int count, const char *path) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || path == NULL || count < 0) return -1;
  FILE *file = fopen(path, "wb");
  if (file == NULL) return -1;

  int written = 0;
  for (; written < count; written++) {
    int packed = bbp_engine_fe_sample(model->engine, band, first + written);
    if (packed < 0) break;
    int i = packed & 7;
    int q = (packed >> 3) & 7;
    signed char pair[2] = {(signed char)(i >= 4 ? i - 8 : i), (signed char)(q >= 4 ? q - 8 : q)};
    if (fwrite(pair, 1, 2, file) != 2) break;
  }
  if (fclose(file) != 0) return -1;
  return written == count ? written : -1;
}
