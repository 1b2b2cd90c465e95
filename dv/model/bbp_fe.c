/* Bobr-BBP front-end model */

#include <ctype.h>
#include <stdlib.h>
#include <string.h>

#include "bbp_engine.h"

#define WINDOW_KEEP 64

typedef struct {
  long long power;
  long long hist[4];
  long long blanked;
} bbp_fe_window;

typedef struct {
  int enable;
  int pole_shift;
  int step_shift;
  int32_t zre, zim;
  int32_t fi, fq;
  int count;
  int32_t sum_in, sum_out;
  int lock;
} bbp_notch;

typedef struct {
  int enable;
  int dc_shift;
  int thresh[3];
  int32_t dc[2];
  int blank_thresh;
  int blank_hold;
  int hold_left;
  long long blanked;
  int window_log2;
  bbp_notch notch[2];
  long long window_count;
  long long window_power;
  long long window_hist[4];
  long long windows;
  bbp_fe_window done[WINDOW_KEEP];
} bbp_fe_band;

typedef struct {
  int num_bands;
  bbp_fe_band bands[BBP_MAX_BANDS];
} bbp_fe;

static int32_t wrap22(int64_t v) {
  uint32_t u = (uint32_t)v & 0x3fffff;
  if (u & 0x200000) u |= 0xffc00000u;
  return (int32_t)u;
}

static int64_t shift_floor(int64_t v, int s) {
  if (v >= 0) return v >> s;
  return -((-v + ((int64_t)1 << s) - 1) >> s);
}

static int same_name(const char *a, const char *b) {
  while (*a && *b) {
    if (tolower((unsigned char)*a) != tolower((unsigned char)*b)) return 0;
    a++;
    b++;
  }
  return *a == *b;
}

/* Load the register reset values */
static void band_reset(bbp_fe_band *band) {
  memset(band, 0, sizeof(*band));
  band->enable = 1;
  band->dc_shift = 10;
  band->thresh[0] = 0x08;
  band->thresh[1] = 0x18;
  band->thresh[2] = 0x28;
  band->window_log2 = 12;
  for (int n = 0; n < 2; n++) {
    band->notch[n].pole_shift = 5;
    band->notch[n].step_shift = 10;
  }
}

void *bbp_fe_create(int num_bands) {
  bbp_fe *fe = (bbp_fe *)calloc(1, sizeof(*fe));
  if (fe == NULL) return NULL;
  fe->num_bands = num_bands;
  for (int b = 0; b < BBP_MAX_BANDS; b++) band_reset(&fe->bands[b]);
  return fe;
}

void bbp_fe_free(void *fe) { free(fe); }

/* Notch filters */

static int32_t saturate(int64_t v, int bits) {
  int64_t high = ((int64_t)1 << (bits - 1)) - 1;
  int64_t low = -((int64_t)1 << (bits - 1));
  return (int32_t)(v > high ? high : (v < low ? low : v));
}

static int sign(int64_t v) { return (v > 0) - (v < 0); }

/* Notch index of a field */
static int notch_index(const char *field) {
  if (strncmp(field, "notch", 5) != 0) return -1;
  if ((field[5] != '0' && field[5] != '1') || field[6] != '_') return -1;
  return field[5] - '0';
}

static int notch_set(bbp_notch *n, const char *field, long long value) {
  if (same_name(field, "ctrl")) {
    int enable = (int)(value & 1);
    if (!enable) {
      n->fi = n->fq = 0;
      n->count = 0;
      n->sum_in = n->sum_out = 0;
      n->lock = 0;
    }
    n->enable = enable;
    n->pole_shift = (int)((value >> 8) & 7);
    n->step_shift = (int)((value >> 16) & 15);
  } else if (same_name(field, "zero")) {
    n->zre = (int16_t)(value & 0xffff);
    n->zim = (int16_t)((value >> 16) & 0xffff);
  } else {
    return -1;
  }
  return 0;
}

/* Run one notch filter */
static void notch_step(bbp_notch *n, int32_t *xi, int32_t *xq) {
  int s = n->pole_shift;
  int64_t a = (int64_t)n->zre * n->fi - (int64_t)n->zim * n->fq;
  int64_t b = (int64_t)n->zre * n->fq + (int64_t)n->zim * n->fi;
  int64_t pi = shift_floor(a + (1 << 13), 14);
  int64_t pq = shift_floor(b + (1 << 13), 14);
  int64_t ci = shift_floor(a + ((int64_t)1 << (13 + s)), 14 + s);
  int64_t cq = shift_floor(b + ((int64_t)1 << (13 + s)), 14 + s);
  int32_t yi = saturate(*xi - ci, 10);
  int32_t yq = saturate(*xq - cq, 10);

  /* Step the zero */
  if (n->step_shift <= 13) {
    int dre = sign(yi) * sign(n->fi) + sign(yq) * sign(n->fq);
    int dim = sign(yq) * sign(n->fi) - sign(yi) * sign(n->fq);
    n->zre = saturate(n->zre + (int64_t)dre * (1 << (13 - n->step_shift)), 16);
    n->zim = saturate(n->zim + (int64_t)dim * (1 << (13 - n->step_shift)), 16);
  }
  n->fi = saturate(yi + pi, 16);
  n->fq = saturate(yq + pq, 16);

  /* Decide lock over 4,096 updates */
  n->sum_in += abs(*xi) + abs(*xq);
  n->sum_out += abs(yi) + abs(yq);
  if (++n->count == 4096) {
    n->lock = n->sum_out < n->sum_in - (n->sum_in >> 2);
    n->count = 0;
    n->sum_in = n->sum_out = 0;
  }
  *xi = yi;
  *xq = yq;
}

int bbp_fe_set(void *handle, int band, const char *field, long long value) {
  bbp_fe *fe = (bbp_fe *)handle;
  if (fe == NULL || band < 0 || band >= fe->num_bands) return -1;
  bbp_fe_band *b = &fe->bands[band];

  if (same_name(field, "band_ctrl")) {
    b->enable = (int)(value & 1);
    b->dc_shift = (int)((value >> 8) & 15);
  } else if (same_name(field, "band_thresh")) {
    b->thresh[0] = (int)(value & 0xff);
    b->thresh[1] = (int)((value >> 8) & 0xff);
    b->thresh[2] = (int)((value >> 16) & 0xff);
  } else if (same_name(field, "band_blank")) {
    b->blank_thresh = (int)(value & 15);
    b->blank_hold = (int)((value >> 8) & 0xff);
  } else if (same_name(field, "blank_thresh")) {
    b->blank_thresh = (int)(value & 15);
  } else if (same_name(field, "blank_hold")) {
    b->blank_hold = (int)(value & 0xff);
  } else if (same_name(field, "band_agc_ctrl") || same_name(field, "window_log2")) {
    b->window_log2 = (int)(value & 31);
  } else if (notch_index(field) >= 0) {
    return notch_set(&b->notch[notch_index(field)], field + 7, value);
  } else if (same_name(field, "enable")) {
    b->enable = value != 0;
  } else if (same_name(field, "dc_shift")) {
    b->dc_shift = (int)(value & 15);
  } else if (same_name(field, "t1")) {
    b->thresh[0] = (int)(value & 0xff);
  } else if (same_name(field, "t2")) {
    b->thresh[1] = (int)(value & 0xff);
  } else if (same_name(field, "t3")) {
    b->thresh[2] = (int)(value & 0xff);
  } else {
    return -1;
  }
  return 0;
}

/* Remove DC */
static int32_t remove_dc(bbp_fe_band *band, int index, int x) {
  int32_t d = band->dc[index];
  int64_t y = 16 * x - shift_floor((int64_t)d + 2048, 12);

  if (band->dc_shift == 0) band->dc[index] = 0;
  else band->dc[index] = wrap22(d + shift_floor(65536 * (int64_t)x - d, band->dc_shift));
  return (int32_t)y;
}

/* Requantize one component */
static int requantize(const bbp_fe_band *band, int32_t v) {
  int32_t magnitude = v < 0 ? -v : v;
  int level = (magnitude >= band->thresh[0]) + (magnitude >= band->thresh[1]) +
              (magnitude >= band->thresh[2]);
  return v < 0 ? -level : level;
}

/* Count window statistics */
static void window_add(bbp_fe_band *b, int rf_i, int rf_q, int out_i, int out_q) {
  b->window_power += rf_i * rf_i + rf_q * rf_q;
  b->window_hist[out_i < 0 ? -out_i : out_i]++;
  b->window_hist[out_q < 0 ? -out_q : out_q]++;
  b->window_count++;

  int m = b->window_log2 > 20 ? 20 : b->window_log2;
  if (b->window_count >= (1ll << m)) {
    bbp_fe_window *w = &b->done[b->windows % WINDOW_KEEP];
    w->power = b->window_power;
    memcpy(w->hist, b->window_hist, sizeof(w->hist));
    w->blanked = b->blanked;
    b->windows++;
    b->window_count = 0;
    b->window_power = 0;
    memset(b->window_hist, 0, sizeof(b->window_hist));
  }
}

void bbp_fe_step(void *handle, int band, int rf_i, int rf_q, int *out_i, int *out_q) {
  bbp_fe *fe = (bbp_fe *)handle;
  bbp_fe_band *b = &fe->bands[band];
  *out_i = 0;
  *out_q = 0;
  if (!b->enable) return;

  /* Blank a hit and the samples of its hold */
  int mag_i = rf_i < 0 ? -rf_i : rf_i;
  int mag_q = rf_q < 0 ? -rf_q : rf_q;
  int hit = b->blank_thresh != 0 && (mag_i >= b->blank_thresh || mag_q >= b->blank_thresh);
  int blank = hit || b->hold_left > 0;
  if (hit) b->hold_left = b->blank_hold;
  else if (b->hold_left > 0) b->hold_left--;

  if (blank) {
    b->blanked++;
  } else {
    int32_t vi = remove_dc(b, 0, rf_i);
    int32_t vq = remove_dc(b, 1, rf_q);
    for (int n = 0; n < 2; n++) {
      if (b->notch[n].enable) notch_step(&b->notch[n], &vi, &vq);
    }
    *out_i = requantize(b, vi);
    *out_q = requantize(b, vq);
  }
  window_add(b, rf_i, rf_q, *out_i, *out_q);
}

long long bbp_fe_windows(void *handle, int band) {
  bbp_fe *fe = (bbp_fe *)handle;
  return fe->bands[band].windows;
}

long long bbp_fe_stat(void *handle, int band, long long window, const char *field) {
  bbp_fe *fe = (bbp_fe *)handle;
  const bbp_fe_band *b = &fe->bands[band];
  if (window < 0 || window >= b->windows || window < b->windows - WINDOW_KEEP) return -1;
  const bbp_fe_window *w = &b->done[window % WINDOW_KEEP];
  if (same_name(field, "power")) return w->power;
  if (same_name(field, "hist0")) return w->hist[0];
  if (same_name(field, "hist1")) return w->hist[1];
  if (same_name(field, "hist2")) return w->hist[2];
  if (same_name(field, "hist3")) return w->hist[3];
  if (same_name(field, "blanked")) return w->blanked;
  return -1;
}

long long bbp_fe_get(void *handle, int band, const char *field) {
  bbp_fe *fe = (bbp_fe *)handle;
  if (fe == NULL || band < 0 || band >= fe->num_bands) return -1;
  const bbp_fe_band *b = &fe->bands[band];
  if (notch_index(field) >= 0) {
    const bbp_notch *n = &b->notch[notch_index(field)];
    if (same_name(field + 7, "zre")) return n->zre;
    if (same_name(field + 7, "zim")) return n->zim;
    if (same_name(field + 7, "lock")) return n->lock;
  }
  if (same_name(field, "dc_i")) return b->dc[0];
  if (same_name(field, "dc_q")) return b->dc[1];
  if (same_name(field, "blanked")) return b->blanked;
  return -1;
}
