/* Bobr-BBP bit and symbol synchronization model */

#include <string.h>

#include "bbp_engine.h"

void bbp_sync_clear(bbp_sync_state *state) { memset(state, 0, sizeof(*state)); }

int bbp_sync_set(bbp_sync_settings *cfg, const char *field, long long value) {
  if (!strcmp(field, "bit_en")) cfg->bit_en = value != 0;
  else if (!strcmp(field, "bit_source")) cfg->bit_source = value != 0;
  else if (!strcmp(field, "sym_en")) cfg->sym_en = value != 0;
  else if (!strcmp(field, "sym_source")) cfg->sym_source = value != 0;
  else if (!strcmp(field, "sym_length")) cfg->sym_length = (int)value & 31;
  else if (!strcmp(field, "sync_pattern")) cfg->pattern = (uint32_t)value;
  else if (!strcmp(field, "bit_window")) cfg->bit_window = (int)value & 0x7ff;
  else if (!strcmp(field, "bit_min")) cfg->bit_min = (int)value & 0x7f;
  else if (!strcmp(field, "bit_margin")) cfg->bit_margin = (int)value & 0x7f;
  else if (!strcmp(field, "sym_window")) cfg->sym_window = (int)value & 0x7ff;
  else if (!strcmp(field, "sym_min")) cfg->sym_min = (int)value & 0x7ff;
  else if (!strcmp(field, "sym_margin")) cfg->sym_margin = (int)value & 0x7ff;
  else return -1;
  return 0;
}

/* Find the two largest
 * Ties go to the lowest index. */
static void best_two(const int *values, int count, int *best_index, int *best, int *second) {
  int index = 0;
  for (int k = 1; k < count; k++) {
    if (values[k] > values[index]) index = k;
  }
  int other = 0;
  for (int k = 0; k < count; k++) {
    if (k != index && values[k] > other) other = values[k];
  }
  *best_index = index;
  *best = values[index];
  *second = other;
}

static void bit_update(const bbp_sync_settings *cfg, bbp_sync_state *st, const bbp_lock_input *in,
                       int sign) {
  if (!cfg->bit_en) {
    memset(st->bins, 0, sizeof(st->bins));
    st->bit_count = 0;
    st->bit_sync = 0;
    st->bit_offset = 0;
    return;
  }
  if (!st->prev_valid || in->epoch != st->prev_epoch + 1u) return;

  /* Count a sign change */
  int j = (int)(in->epoch % 20u);
  if (sign != st->prev_sign[cfg->bit_source] && st->bins[j] < 127) st->bins[j]++;
  st->bit_count++;

  /* Decide at the window end */
  int window = cfg->bit_window ? cfg->bit_window : 1;
  if (st->bit_count < window) return;
  int index, best, second;
  best_two(st->bins, 20, &index, &best, &second);
  st->bit_sync = best >= cfg->bit_min && best - second >= cfg->bit_margin;
  st->bit_offset = index;
  memset(st->bins, 0, sizeof(st->bins));
  st->bit_count = 0;
}

static void sym_update(const bbp_sync_settings *cfg, bbp_sync_state *st, const bbp_lock_input *in,
                       int sign) {
  if (!cfg->sym_en) {
    memset(st->period_sum, 0, sizeof(st->period_sum));
    memset(st->score, 0, sizeof(st->score));
    st->sym_count = 0;
    st->sym_lock = 0;
    st->sym_offset = 0;
    return;
  }
  int n = cfg->sym_length + 1;
  int x = in->ovl_index == 0 ? n - 1 : in->ovl_index - 1;
  x %= n;

  /* Compare every offset */
  int r = sign ^ (int)((cfg->pattern >> x) & 1u);
  for (int k = 0; k < n; k++) {
    int expected = (int)((cfg->pattern >> ((x + k) % n)) & 1u);
    int v = st->period_sum[k] + (r == expected ? 1 : -1);
    if (v > 63) v = 63;
    if (v < -63) v = -63;
    st->period_sum[k] = v;
  }

  /* Close the overlay period */
  int closing = n - 1 - x;
  int magnitude = st->period_sum[closing] < 0 ? -st->period_sum[closing] : st->period_sum[closing];
  st->score[closing] += magnitude;
  if (st->score[closing] > 2047) st->score[closing] = 2047;
  st->period_sum[closing] = 0;

  /* Decide at the window end */
  st->sym_count++;
  int window = cfg->sym_window ? cfg->sym_window : 1;
  if (st->sym_count < window) return;
  int index, best, second;
  best_two(st->score, n, &index, &best, &second);
  if (n == 1) second = 0;
  st->sym_lock = best >= cfg->sym_min && best - second >= cfg->sym_margin;
  st->sym_offset = index;
  st->sym_epoch = in->epoch;
  st->sym_index = (in->ovl_index + index) % n;
  memset(st->period_sum, 0, sizeof(st->period_sum));
  memset(st->score, 0, sizeof(st->score));
  st->sym_count = 0;
}

void bbp_sync_update(const bbp_sync_settings *cfg, bbp_sync_state *state, const bbp_lock_input *in,
                     bbp_lock_result *result) {
  int signs[2] = {in->sign_p, in->sign_dp};

  bit_update(cfg, state, in, signs[cfg->bit_source]);
  sym_update(cfg, state, in, signs[cfg->sym_source]);

  /* Keep the sign and epoch */
  state->prev_valid = 1;
  state->prev_epoch = in->epoch;
  state->prev_sign[0] = in->sign_p;
  state->prev_sign[1] = in->sign_dp;

  result->bit_sync = state->bit_sync;
  result->bit_offset = state->bit_offset;
  result->sym_lock = state->sym_lock;
  result->sym_offset = state->sym_offset;
}
