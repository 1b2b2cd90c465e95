/* Bobr-BBP engine model */

#include <limits.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bbp_engine.h"

/* Wipe-off table */
static const int cos_table[64] = {
    31,  31,  30,  29,  28,  27,  25,  23,  21,  18,  16,  13,  10,  8,   5,   2,
    -2,  -5,  -8,  -10, -13, -16, -18, -21, -23, -25, -27, -28, -29, -30, -31, -31,
    -31, -31, -30, -29, -28, -27, -25, -23, -21, -18, -16, -13, -10, -8,  -5,  -2,
    2,   5,   8,   10,  13,  16,  18,  21,  23,  25,  27,  28,  29,  30,  31,  31};
static const int sin_table[64] = {
    2,   5,   8,   10,  13,  16,  18,  21,  23,  25,  27,  28,  29,  30,  31,  31,
    31,  31,  30,  29,  28,  27,  25,  23,  21,  18,  16,  13,  10,  8,   5,   2,
    -2,  -5,  -8,  -10, -13, -16, -18, -21, -23, -25, -27, -28, -29, -30, -31, -31,
    -31, -31, -30, -29, -28, -27, -25, -23, -21, -18, -16, -13, -10, -8,  -5,  -2};

/* Replica bits of one step */
enum {
  BIT_VALID = 1 << 0,
  BIT_PILOT = 1 << 1,
  BIT_DATA = 1 << 2,
  BIT_PILOT_OVL = 1 << 3,
  BIT_DATA_OVL = 1 << 4,
  BIT_B11 = 1 << 5,
  BIT_B61 = 1 << 6,
  BIT_TM = 1 << 7
};

/* Subcarrier modes */
enum { SC_NONE = 0, SC_BOC11 = 1, SC_BOC61 = 2, SC_TMUX = 3, SC_CBOC = 4, SC_HALF_GATE = 5 };

/* Records */

void bbp_record_put(bbp_record *record, int beat, int low_bit, int width, uint64_t value) {
  for (int k = 0; k < width; k++) {
    int bit = low_bit + k;
    uint32_t mask = 1u << (bit & 31);
    if ((value >> k) & 1) record->data[beat][bit >> 5] |= mask;
    else record->data[beat][bit >> 5] &= ~mask;
  }
}

void bbp_engine_push_record(bbp_engine *engine, bbp_record *record) {
  record->next = NULL;
  if (engine->records_tail) engine->records_tail->next = record;
  else engine->records_head = record;
  engine->records_tail = record;
}

static bbp_record *find_record(bbp_engine *engine, int type, int channel, bbp_record **before) {
  bbp_record *prev = NULL;
  for (bbp_record *r = engine->records_head; r != NULL; prev = r, r = r->next) {
    if (r->type == type && r->channel == channel) {
      if (before) *before = prev;
      return r;
    }
  }
  return NULL;
}

const bbp_record *bbp_engine_peek(bbp_engine *engine, int type, int channel) {
  return find_record(engine, type, channel, NULL);
}

bbp_record *bbp_engine_take(bbp_engine *engine, int type, int channel) {
  bbp_record *before = NULL;
  bbp_record *r = find_record(engine, type, channel, &before);
  if (r == NULL) return NULL;
  if (before) before->next = r->next;
  else engine->records_head = r->next;
  if (engine->records_tail == r) engine->records_tail = before;
  r->next = NULL;
  return r;
}

static uint64_t record_get(const bbp_record *record, int beat, int low_bit, int width) {
  uint64_t value = 0;
  for (int k = width - 1; k >= 0; k--) {
    int bit = low_bit + k;
    value = (value << 1) | ((record->data[beat][bit >> 5] >> (bit & 31)) & 1);
  }
  return value;
}

/* Take back queued measurements
 * The headers of their sets are corrected. */
void bbp_engine_withdraw(bbp_engine *engine, int channel, long long first) {
  bbp_record *prev = NULL;
  bbp_record *r = engine->records_head;
  while (r != NULL) {
    bbp_record *next = r->next;
    long long latch = (long long)record_get(r, 0, 64, 64);
    if (r->type == BBP_REC_MEAS_CHANNEL && r->channel == channel && latch >= first) {
      for (bbp_record *h = engine->records_head; h != NULL; h = h->next) {
        if (h->type == BBP_REC_MEAS_HEADER && (long long)record_get(h, 0, 64, 64) == latch) {
          bbp_record_put(h, 0, 32, 8, record_get(h, 0, 32, 8) - 1);
        }
      }
      if (prev) prev->next = next;
      else engine->records_head = next;
      if (engine->records_tail == r) engine->records_tail = prev;
      free(r);
    } else {
      prev = r;
    }
    r = next;
  }
}

int bbp_engine_pending(bbp_engine *engine, int type, int channel) {
  int count = 0;
  for (bbp_record *r = engine->records_head; r != NULL; r = r->next) {
    if (r->type == type && r->channel == channel) count++;
  }
  return count;
}

/* Engine setup */

bbp_engine *bbp_engine_create(bbp_model *model) {
  bbp_engine *engine = (bbp_engine *)calloc(1, sizeof(*engine));
  if (engine == NULL) return NULL;
  engine->model = model;
  engine->fe = bbp_fe_create(model->num_bands);
  for (int b = 0; b < model->num_bands; b++) {
    engine->fe_buf[b] = (uint8_t *)calloc(BBP_HIST_SIZE, 1);
  }
  engine->meas_period_ms = 1;
  engine->meas_prev_latch = -1;
  engine->restore_block = -1;
  engine->fe_word_breaks = 0;
  for (int c = 0; c < BBP_CHANNELS; c++) {
    engine->channels[c].stop_block = -1;
    engine->channels[c].design_done = -1;
    engine->channels[c].stop_seen = -1;
    engine->channels[c].stop_open = -1;
    engine->channels[c].start_sample = -1;
    engine->channels[c].cfg.int_periods = 1;
  }
  return engine;
}

void bbp_engine_free(bbp_engine *engine) {
  if (engine == NULL) return;
  bbp_record *r = engine->records_head;
  while (r) {
    bbp_record *next = r->next;
    free(r);
    r = next;
  }
  bbp_fe_free(engine->fe);
  for (int b = 0; b < BBP_MAX_BANDS; b++) free(engine->fe_buf[b]);
  free(engine);
}

int bbp_engine_fe_set(bbp_engine *engine, int band, const char *field, long long value) {
  if (!strcmp(field, "fcw_if")) {
    engine->fcw_if[band] = value;
    return 0;
  }
  return bbp_fe_set(engine->fe, band, field, value);
}

int bbp_engine_profile_set(bbp_engine *engine, int profile, const char *field, long long value) {
  bbp_rep_profile *p = &engine->profiles[profile];
  if (!strcmp(field, "early_late_mode")) p->el_mode = (int)value;
  else if (!strcmp(field, "early_late_neg")) p->el_neg = value != 0;
  else if (!strcmp(field, "prompt_mode")) p->p_mode = (int)value;
  else if (!strcmp(field, "prompt_neg")) p->p_neg = value != 0;
  else if (!strcmp(field, "data_mode")) p->d_mode = (int)value;
  else if (!strcmp(field, "data_neg")) p->d_neg = value != 0;
  else if (!strcmp(field, "tm_mask")) p->tm_mask = (uint64_t)value & 0x1ffffffffull;
  else if (!strcmp(field, "tm_period")) p->tm_period = (int)value & 0x3f;
  else if (!strcmp(field, "cboc_v")) p->cboc_v = (int)value & 0xf;
  else if (!strcmp(field, "cboc_w")) p->cboc_w = (int)value & 0xf;
  else if (!strcmp(field, "tap_early")) p->tap_early = (int)value & 0x7f;
  else if (!strcmp(field, "tap_prompt")) p->tap_prompt = (int)value & 0x7f;
  else if (!strcmp(field, "tap_late")) p->tap_late = (int)value & 0x7f;
  else if (!strcmp(field, "tap_very_late")) p->tap_very_late = (int)value & 0x7f;
  else return -1;
  return 0;
}

int bbp_engine_loop_profile_set(bbp_engine *engine, int profile, const char *field,
                                long long value) {
  bbp_loop_profile *p = &engine->loop_profiles[profile];
  int coef = (int16_t)(value & 0xffff);
  int shift = (int)value & 0x1f;
  if (!strcmp(field, "mode")) p->mode = (int)value & 1;
  else if (!strcmp(field, "c_pll_p")) p->c_pll_p = coef;
  else if (!strcmp(field, "s_pll_p")) p->s_pll_p = shift;
  else if (!strcmp(field, "c_pll_i")) p->c_pll_i = coef;
  else if (!strcmp(field, "s_pll_i")) p->s_pll_i = shift;
  else if (!strcmp(field, "c_pll_a")) p->c_pll_a = coef;
  else if (!strcmp(field, "s_pll_a")) p->s_pll_a = shift;
  else if (!strcmp(field, "c_fll")) p->c_fll = coef;
  else if (!strcmp(field, "s_fll")) p->s_fll = shift;
  else if (!strcmp(field, "c_dll")) p->c_dll = coef;
  else if (!strcmp(field, "s_dll")) p->s_dll = shift;
  else if (!strcmp(field, "cn0_shift")) p->cn0_shift = (int)value & 0xf;
  else if (!strcmp(field, "cn0_offset")) p->cn0_offset = coef;
  else if (!strcmp(field, "cn0_threshold")) p->cn0_threshold = (int)value & 0xffff;
  else if (!strcmp(field, "pli_threshold")) p->pli_threshold = (int)value & 0xffff;
  else if (!strcmp(field, "slip_threshold")) p->slip_threshold = (int)value & 0xffff;
  else if (!strcmp(field, "prompt_pll")) p->prompt_pll = value != 0;
  else if (!strcmp(field, "prompt_cn0")) p->prompt_cn0 = value != 0;
  else if (!strcmp(field, "cboc_v")) p->cboc_v = coef;
  else if (!strcmp(field, "cboc_w")) p->cboc_w = coef;
  else return -1;
  return 0;
}

int bbp_engine_channel_set(bbp_engine *engine, int channel, const char *field, long long value) {
  bbp_chan_cfg *cfg = &engine->channels[channel].cfg;
  if (!strcmp(field, "band")) cfg->band = (int)value & 3;
  else if (!strcmp(field, "slot")) cfg->slot = (int)value & 0x3f;
  else if (!strcmp(field, "code_len")) cfg->code_len = (int)value & 0x3fff;
  else if (!strcmp(field, "data_en")) cfg->data_en = value != 0;
  else if (!strcmp(field, "ovl_pilot_len")) cfg->ovl_pilot_len = (int)value & 0xfff;
  else if (!strcmp(field, "ovl_data_len")) cfg->ovl_data_len = (int)value & 0xfff;
  else if (!strcmp(field, "ovl_data_base")) cfg->ovl_data_base = (int)value & 0x7ff;
  else if (!strcmp(field, "code_div")) cfg->code_div = (int)value & 0xfff;
  else if (!strcmp(field, "rep_profile")) cfg->rep_profile = (int)value & 7;
  else if (!strcmp(field, "loop_profile")) cfg->loop_profile = (int)value & 7;
  else if (!strcmp(field, "int_periods")) cfg->int_periods = (int)value & 0xff;
  else if (!strcmp(field, "corr_rec_en")) engine->channels[channel].corr_rec_en = value != 0;
  else if (!strcmp(field, "late_next")) engine->channels[channel].late_next = value != 0;
  else return bbp_sync_set(&engine->channels[channel].sync_cfg, field, value);
  return 0;
}

/* Replica */

static int group_value(int mode, int neg, const bbp_rep_profile *prof, uint16_t bits) {
  int s11 = (bits & BIT_B11) ? -1 : 1;
  int s61 = (bits & BIT_B61) ? -1 : 1;
  int g = neg ? -1 : 1;
  switch (mode) {
    case SC_NONE:
      return 1;
    case SC_BOC11:
      return s11;
    case SC_BOC61:
      return g * s61;
    case SC_TMUX:
      return (bits & BIT_TM) ? g * s61 : s11;
    case SC_CBOC:
      return prof->cboc_v * s11 + g * prof->cboc_w * s61;
    case SC_HALF_GATE:
      return (bits & BIT_B11) ? 0 : 1;
    default:
      return 0;
  }
}

static int pilot_sign(uint16_t bits) {
  return (((bits & BIT_PILOT) != 0) ^ ((bits & BIT_PILOT_OVL) != 0)) ? -1 : 1;
}

static int data_sign(uint16_t bits) {
  return (((bits & BIT_DATA) != 0) ^ ((bits & BIT_DATA_OVL) != 0)) ? -1 : 1;
}

/* Code NCO */

static int code_bit(const bbp_slot *slot, const uint8_t *bits, int chip) {
  if (slot == NULL || chip < 0 || chip >= BBP_CODE_MAX) return 0;
  return bits[chip] & 1;
}

/* Record the step */
static void record_step(bbp_engine *engine, bbp_channel *ch) {
  const bbp_slot *slot = engine->model->slots[ch->cfg.slot];
  const bbp_rep_profile *prof = &engine->profiles[ch->cfg.rep_profile];
  int index = (int)(ch->step & (BBP_TAP_LINE - 1));
  uint16_t bits = BIT_VALID;

  if (slot) {
    if (code_bit(slot, slot->pilot, ch->chip)) bits |= BIT_PILOT;
    if (code_bit(slot, slot->data, ch->chip)) bits |= BIT_DATA;
    if (ch->cfg.ovl_pilot_len != 0 && slot->ovl[ch->ovl_index % BBP_OVL_MAX]) bits |= BIT_PILOT_OVL;
    int data_bit = (ch->cfg.ovl_data_base + ch->ovl_data_index) % BBP_OVL_MAX;
    if (ch->cfg.ovl_data_len != 0 && slot->ovl[data_bit]) {
      bits |= BIT_DATA_OVL;
    }
  }
  if ((ch->code_frac >> 47) & 1) bits |= BIT_B11;
  uint64_t top16 = (ch->code_frac >> 32) & 0xffff;
  if (((12 * top16) >> 16) & 1) bits |= BIT_B61;
  int period = prof->tm_period ? prof->tm_period : 1;
  if ((prof->tm_mask >> (ch->chip % period)) & 1) bits |= BIT_TM;

  ch->tap_bits[index] = bits;
  int early_late = group_value(prof->el_mode, prof->el_neg, prof, bits);
  int prompt = group_value(prof->p_mode, prof->p_neg, prof, bits);
  int data = ch->cfg.data_en ? group_value(prof->d_mode, prof->d_neg, prof, bits) : 0;
  ch->tap_value[index][0] = (int8_t)(pilot_sign(bits) * early_late);
  ch->tap_value[index][1] = (int8_t)(pilot_sign(bits) * prompt);
  ch->tap_value[index][2] = (int8_t)(data_sign(bits) * data);
  ch->tap_value[index][3] = (int8_t)(pilot_sign(bits) * ((bits & BIT_B61) ? -1 : 1));
  ch->tap_chip[index] = ch->chip;
  ch->tap_frac[index] = ch->code_frac;
  ch->tap_epoch[index] = ch->epoch;
  ch->tap_ovl[index] = ch->ovl_index;
}

static int next_index(int index, int len) {
  if (len == 0) return 0;
  if (index == len - 1) return 0;
  return (index + 1) & 0x7ff;
}

/* Step both overlay indices */
static void next_overlay(bbp_channel *ch) {
  ch->ovl_index = next_index(ch->ovl_index, ch->cfg.ovl_pilot_len);
  ch->ovl_data_index = next_index(ch->ovl_data_index, ch->cfg.ovl_data_len);
}

/* Derive the data index */
static void set_overlay(bbp_channel *ch, int index) {
  ch->ovl_index = index;
  ch->ovl_data_index = ch->cfg.ovl_data_len ? index % ch->cfg.ovl_data_len : 0;
}

/* Advance the code NCO */
static void code_step(bbp_engine *engine, bbp_channel *ch, int channel) {
  const bbp_rep_profile *prof = &engine->profiles[ch->cfg.rep_profile];
  int div = ch->div ? ch->div : 1;

  int t = ch->rem + ch->rate_rem;
  int carry = 0;
  if (t >= div) {
    carry = 1;
    ch->rem = t - div;
  } else {
    ch->rem = t;
  }
  uint64_t u = ch->code_frac + ch->rate_int + (uint64_t)carry;
  ch->code_frac = u & BBP_MASK48;
  int boundary = 0;
  if (u >> 48) {
    if (ch->chip == ch->cfg.code_len - 1) {
      ch->chip = 0;
      ch->epoch++;
      next_overlay(ch);
      ch->periods = (ch->periods + 1) & 0xff;
      int target = ch->cfg.int_periods ? ch->cfg.int_periods : 1;
      if (ch->periods >= target) {
        boundary = 1;
        ch->periods = 0;
      }
    } else {
      ch->chip = (ch->chip + 1) & 0x3fff;
    }
  }
  ch->step++;
  if (!boundary) {
    record_step(engine, ch);
    return;
  }

  /* Apply the presented entry
   * New overlay indices already hold for the replica bits of this step. */
  if (ch->shadow_valid && ch->shadow.seq != ch->last_seq && ch->shadow.gen == ch->slice_gen) {
    ch->fcw = ch->shadow.carr_fcw;
    ch->rate_int = ch->shadow.rate_int;
    ch->rate_rem = ch->shadow.rate_rem;
    ch->block_int = ch->shadow.block_int;
    ch->block_rem = ch->shadow.block_rem;
    ch->last_seq = ch->shadow.seq;
    if (ch->shadow.kind == BBP_SH_UPDATE && ch->shadow.ovl_set) {
      set_overlay(ch, ch->shadow.ovl_index);
    }
  }
  record_step(engine, ch);

  ch->boundary_pending = 1;
  ch->boundary_time = ch->step + prof->tap_prompt;
  ch->boundary_epoch = ch->epoch;
  ch->boundary_ovl = ch->ovl_index;
  ch->boundary_seq = ch->last_seq;
  (void)channel;
}

static const int8_t no_tap[4] = {0, 0, 0, 0};

static const int8_t *tap_value_at(const bbp_channel *ch, long long step) {
  if (step < ch->first_step || step > ch->step || step <= ch->step - BBP_TAP_LINE) return no_tap;
  return ch->tap_value[step & (BBP_TAP_LINE - 1)];
}


/* Dumps */

/* Last reachable sample
 * A waiting dump holds the slice before the step of the next boundary, because the code period is
 * at least 8,192 samples. */
static long long dump_limit(const bbp_dump *dump) {
  return dump->boundary_time + 8192 - BBP_TAP_LINE;
}

/* Time the loop engine takes a dump
 * With the design's reports a full update waits for the report of its dump, while a flagged or
 * stale dump is taken at once. Without them each dump is taken as late as the slice allows. */
static long long dump_due(const bbp_engine *engine, const bbp_channel *ch, const bbp_dump *dump) {
  if (!engine->design_reports) return dump_limit(dump);
  int stale = dump->gen != ch->loop_gen || ch->loop_state == BBP_LOOP_STOPPED;
  if (stale || (dump->flags & 0xe) || dump->boundary_time <= ch->design_done) {
    return dump->boundary_time;
  }
  return LLONG_MAX;
}

/* Run the loop engine
 * Returns 1 when the next dump waits for the design's decision on a command. */
static int loop_process(bbp_engine *engine, int channel, long long now, long long limit) {
  bbp_channel *ch = &engine->channels[channel];
  while (ch->loop_count > 0 && (dump_due(engine, ch, &ch->loop_queue[0]) <= now ||
                                ch->loop_queue[0].boundary_time < limit)) {
    bbp_dump dump = ch->loop_queue[0];
    ch->loop_blocked = bbp_loop_dump(engine, channel, &dump);
    if (ch->loop_blocked) return 1;
    for (int k = 1; k < ch->loop_count; k++) ch->loop_queue[k - 1] = ch->loop_queue[k];
    ch->loop_count--;
  }
  return 0;
}

static int loop_catch_up(bbp_engine *engine, int channel, long long now) {
  return loop_process(engine, channel, now, -1);
}

/* Count waiting channels */
int bbp_engine_waiting(const bbp_engine *engine) {
  int count = 0;
  for (int c = 0; c < BBP_CHANNELS; c++) {
    const bbp_channel *ch = &engine->channels[c];
    if (ch->loop_blocked) count++;
  }
  return count + engine->meas_waiting;
}

/* Drain a pending command's dumps
 * They are taken one by one while the design's decision is known, so that the command status is
 * complete. */
void bbp_engine_settle(bbp_engine *engine, int channel) {
  bbp_channel *ch = &engine->channels[channel];
  while (ch->cmd_pending && ch->loop_count > 0) {
    if (loop_process(engine, channel, -1, ch->loop_queue[0].boundary_time + 1)) return;
  }
}

static void emit_dump(bbp_engine *engine, int channel, int overrun) {
  bbp_channel *ch = &engine->channels[channel];
  bbp_dump dump;
  memset(&dump, 0, sizeof(dump));
  dump.channel = channel;
  dump.gen = ch->slice_gen;
  dump.seq = ch->boundary_seq;
  dump.boundary_time = ch->boundary_time;
  dump.epoch = ch->boundary_epoch;
  dump.ovl_index = ch->boundary_ovl;
  dump.flags = (ch->first_integration ? 1 : 0) | ((overrun || ch->integ_overrun) ? 2 : 0) |
               (ch->integ_disc ? 4 : 0);
  for (int k = 0; k < BBP_NUM_CORR; k++) {
    dump.sum_i[k] = ch->sum_i[k];
    dump.sum_q[k] = ch->sum_q[k];
    ch->sum_i[k] = 0;
    ch->sum_q[k] = 0;
  }
  ch->first_integration = 0;
  ch->integ_disc = 0;
  ch->integ_overrun = 0;
  ch->boundary_pending = 0;

  /* Keep it for the dump API */
  int slot = (ch->dump_head + ch->dump_count) % BBP_DUMP_KEEP;
  if (ch->dump_count == BBP_DUMP_KEEP) {
    ch->dump_head = (ch->dump_head + 1) % BBP_DUMP_KEEP;
    ch->dump_count--;
  }
  ch->dumps[slot] = dump;
  ch->dump_count++;

  /* Hand it on after replay */
  if (ch->loop_count < BBP_LOOP_QUEUE) ch->loop_queue[ch->loop_count++] = dump;
}

int bbp_engine_dump_next(bbp_engine *engine, int channel) {
  bbp_channel *ch = &engine->channels[channel];
  if (ch->dump_count == 0) return 0;
  engine->current_dump = ch->dumps[ch->dump_head];
  engine->current_valid = 1;
  ch->dump_head = (ch->dump_head + 1) % BBP_DUMP_KEEP;
  ch->dump_count--;
  return 1;
}

long long bbp_engine_dump_get(bbp_engine *engine, const char *field, int corr) {
  const bbp_dump *d = &engine->current_dump;
  if (!engine->current_valid) return -1;
  if (corr < 0 || corr >= BBP_NUM_CORR) corr = 0;
  if (!strcmp(field, "boundary_time")) return d->boundary_time;
  if (!strcmp(field, "epoch")) return d->epoch;
  if (!strcmp(field, "ovl_index")) return d->ovl_index;
  if (!strcmp(field, "seq")) return d->seq;
  if (!strcmp(field, "gen")) return d->gen;
  if (!strcmp(field, "flags")) return d->flags;
  if (!strcmp(field, "channel")) return d->channel;
  if (!strcmp(field, "sum_i")) return d->sum_i[corr];
  if (!strcmp(field, "sum_q")) return d->sum_q[corr];
  return -1;
}

/* Start and stop in the slice */

static void slice_start(bbp_engine *engine, int channel, long long s) {
  bbp_channel *ch = &engine->channels[channel];
  const bbp_rep_profile *prof = &engine->profiles[ch->cfg.rep_profile];
  const bbp_shadow *e = &ch->shadow;

  ch->active = 1;
  ch->start_sample = s;
  ch->slice_gen = e->gen;
  ch->last_seq = e->seq;
  ch->first_integration = 1;
  ch->integ_disc = 0;
  ch->integ_overrun = 0;
  ch->coast_end = -1;
  ch->boundary_pending = 0;

  ch->carr_frac = 0;
  ch->carr_cycles = 0;
  ch->fcw = e->carr_fcw;

  ch->step = s - prof->tap_prompt;
  ch->first_step = ch->step;
  ch->chip = e->code_chip;
  ch->code_frac = e->code_frac & BBP_MASK48;
  ch->rem = 0;
  ch->rate_int = e->rate_int;
  ch->rate_rem = e->rate_rem;
  ch->div = ch->cfg.code_div;
  ch->block_int = e->block_int;
  ch->block_rem = e->block_rem;
  ch->epoch = 0;
  set_overlay(ch, e->ovl_index);
  ch->periods = 0;
  memset(ch->tap_bits, 0, sizeof(ch->tap_bits));
  record_step(engine, ch);

  memset(ch->sum_i, 0, sizeof(ch->sum_i));
  memset(ch->sum_q, 0, sizeof(ch->sum_q));
  ch->lfsr = 0x5EED0000u + (uint32_t)channel;
}

/* Integrate one sample */
static void slice_sample(bbp_engine *engine, int channel, long long n, int si, int sq, int disc) {
  bbp_channel *ch = &engine->channels[channel];
  const bbp_rep_profile *prof = &engine->profiles[ch->cfg.rep_profile];

  while (ch->step < n) code_step(engine, ch, channel);

  if (ch->boundary_pending && ch->boundary_time == n) emit_dump(engine, channel, 0);
  if (disc) ch->integ_disc = 1;

  /* Wipe off the carrier */
  int j = (int)((ch->carr_frac >> 42) & 63);
  int c = cos_table[j];
  int s = sin_table[j];
  int wi = si * c + sq * s;
  int wq = sq * c - si * s;

  /* Form the replicas */
  const int8_t *ve = tap_value_at(ch, n);
  const int8_t *e = tap_value_at(ch, n - prof->tap_early);
  const int8_t *p = tap_value_at(ch, n - prof->tap_prompt);
  const int8_t *l = tap_value_at(ch, n - prof->tap_late);
  const int8_t *vl = tap_value_at(ch, n - prof->tap_very_late);
  int r[BBP_NUM_CORR];
  r[0] = ve[0];
  r[1] = e[0];
  r[2] = p[1];
  r[3] = l[0];
  r[4] = vl[0];
  r[5] = p[2];
  r[6] = p[3];
  r[7] = (ch->lfsr & 1) ? -1 : 1;
  ch->lfsr = (ch->lfsr >> 1) ^ ((ch->lfsr & 1) ? 0x80200003u : 0u);

  /* Accumulate with 32-bit wrap */
  for (int k = 0; k < BBP_NUM_CORR; k++) {
    ch->sum_i[k] = (int32_t)((uint32_t)ch->sum_i[k] + (uint32_t)(wi * r[k]));
    ch->sum_q[k] = (int32_t)((uint32_t)ch->sum_q[k] + (uint32_t)(wq * r[k]));
  }
}

static void carrier_advance(bbp_channel *ch) {
  uint64_t fcw48 = (uint64_t)ch->fcw & BBP_MASK48;
  uint64_t sum = ch->carr_frac + fcw48;
  uint32_t carry = (uint32_t)(sum >> 48);
  ch->carr_frac = sum & BBP_MASK48;
  ch->carr_cycles += carry + (ch->fcw < 0 ? 0xffffffffu : 0u);
}

/* Coasting */

/* Advance over a coasted block */
static void coast_block(bbp_engine *engine, int channel, long long s0) {
  bbp_channel *ch = &engine->channels[channel];
  const bbp_rep_profile *prof = &engine->profiles[ch->cfg.rep_profile];
  int div = ch->div ? ch->div : 1;

  /* Step to s0 */
  int boundary_seen = 0;
  while (ch->step < s0) code_step(engine, ch, channel);
  if (ch->boundary_pending) boundary_seen = 1;

  /* Jump over the block */
  int t = ch->rem + ch->block_rem;
  int carry = 0;
  if (t >= div) {
    carry = 1;
    ch->rem = t - div;
  } else {
    ch->rem = t;
  }
  uint64_t period = (uint64_t)ch->cfg.code_len << 48;
  uint64_t pos = ((uint64_t)ch->chip << 48) + ch->code_frac + ch->block_int + (uint64_t)carry;
  if (pos >= period) {
    pos -= period;
    ch->epoch++;
    next_overlay(ch);
    ch->periods = (ch->periods + 1) & 0xff;
    int target = ch->cfg.int_periods ? ch->cfg.int_periods : 1;
    if (ch->periods >= target) {
      ch->periods = 0;
      boundary_seen = 1;
      ch->boundary_epoch = ch->epoch;
      ch->boundary_ovl = ch->ovl_index;
      ch->boundary_seq = ch->last_seq;
    }
  }
  ch->chip = (int)(pos >> 48);
  ch->code_frac = pos & BBP_MASK48;

  /* Advance the carrier by 4092 words */
  for (int k = 0; k < BBP_BLOCK_SAMPLES; k++) carrier_advance(ch);

  /* Report a coasted boundary */
  if (boundary_seen) {
    memset(ch->sum_i, 0, sizeof(ch->sum_i));
    memset(ch->sum_q, 0, sizeof(ch->sum_q));
    ch->boundary_time = s0;
    emit_dump(engine, channel, 1);
  }
  ch->integ_overrun = 1;

  /* Restart the tap line */
  ch->step = s0 + BBP_BLOCK_SAMPLES;
  ch->first_step = ch->step;
  memset(ch->tap_bits, 0, sizeof(ch->tap_bits));
  ch->boundary_pending = 0;
  record_step(engine, ch);
  ch->coast_end = ch->step + prof->tap_prompt;
}

/* Front-end samples */

/* Compute no further than asked
 * A break can then still be mapped at any later sample. A word of six samples that holds two or
 * more breaks is replayed flagged as a whole, so a second break flags the word's earlier samples
 * too. Two breaks within six samples come only from a sample clock beyond its limit or resets close
 * together. */
static int fe_ensure(bbp_engine *engine, long long t) {
  bbp_model *model = engine->model;
  if (t < engine->fe_time - (long long)BBP_HIST_SIZE) return -1;

  while (engine->fe_time <= t) {
    long long n = engine->fe_time;
    int disc = 0;
    if (n % BBP_WORD_SAMPLES == 0) engine->fe_word_breaks = 0;
    for (int k = 1; k < model->map_count; k++) {
      if (model->map_time[k] == n) disc = 1;
    }
    long long g = bbp_gen_of_time(model, n);
    for (int b = 0; b < model->num_bands; b++) {
      int ri, rq, si, sq;
      if (bbp_gen_sample(model, b, g, &ri, &rq) < 0) return -1;
      bbp_fe_step(engine->fe, b, ri, rq, &si, &sq);
      engine->fe_buf[b][n & (BBP_HIST_SIZE - 1)] = (uint8_t)((si & 7) | ((sq & 7) << 3));
    }

    /* Mark the break or word */
    engine->fe_word_breaks += disc;
    long long first = engine->fe_word_breaks >= 2 ? n - n % BBP_WORD_SAMPLES : n;
    if (disc || engine->fe_word_breaks >= 2) {
      for (long long m = first; m <= n; m++) {
        for (int b = 0; b < model->num_bands; b++) {
          engine->fe_buf[b][m & (BBP_HIST_SIZE - 1)] |= 0x40;
        }
      }
    }
    engine->fe_time = n + 1;
  }
  return 0;
}

/* Read a completed window */
int bbp_engine_fe_stat(bbp_engine *engine, int band, long long window, const char *field,
                       long long *value) {
  while (bbp_fe_windows(engine->fe, band) <= window) {
    if (engine->fe_time > engine->time + BBP_RUN_LIMIT) return -1;
    if (fe_ensure(engine, engine->fe_time) < 0) return -1;
  }
  *value = bbp_fe_stat(engine->fe, band, window, field);
  return *value < 0 ? -1 : 0;
}

long long bbp_engine_fe_time(const bbp_engine *engine) { return engine->fe_time; }

/* Front-end output at a time index */
int bbp_engine_fe_sample(bbp_engine *engine, int band, long long t) {
  if (band < 0 || band >= engine->model->num_bands || t < 0) return -1;
  if (fe_ensure(engine, t) < 0) return -1;
  return engine->fe_buf[band][t & (BBP_HIST_SIZE - 1)];
}

/* Snapshots */

static long long latch_time(const bbp_engine *engine, long long index) {
  return engine->meas_first + index * engine->meas_step;
}

/* Next latch of a channel */
static long long channel_latch(const bbp_engine *engine, const bbp_channel *ch) {
  if (!engine->meas_enable) return -1;
  if (engine->meas_last >= 0 && ch->snap_next > engine->meas_last) return -1;
  return latch_time(engine, ch->snap_next);
}

static void take_snapshot(bbp_engine *engine, int channel) {
  bbp_channel *ch = &engine->channels[channel];
  long long latch = latch_time(engine, ch->snap_next);
  bbp_snapshot *snap = &ch->snaps[ch->snap_next % BBP_SNAP_KEEP];
  ch->snap_next++;
  memset(snap, 0, sizeof(*snap));
  snap->latch = latch;
  snap->valid = 1;
  if (!ch->active) return;

  snap->active = 1;
  snap->gen = ch->slice_gen;
  if (ch->coast_end > latch) {
    snap->overrun = 1;
    return;
  }
  long long step = latch - engine->profiles[ch->cfg.rep_profile].tap_prompt;
  int index = (int)(step & (BBP_TAP_LINE - 1));
  snap->discontinuity = ch->integ_disc;
  snap->carr_frac = ch->carr_frac;
  snap->carr_cycles = ch->carr_cycles;
  snap->carr_fcw = ch->fcw;
  if (step >= ch->first_step) {
    snap->code_frac = ch->tap_frac[index];
    snap->code_chip = ch->tap_chip[index];
    snap->ovl_index = ch->tap_ovl[index];
    snap->epoch = ch->tap_epoch[index];
  }
}

/* Inactivate stopped snapshots */
void bbp_engine_unlatch(bbp_engine *engine, int channel, long long first) {
  bbp_channel *ch = &engine->channels[channel];
  for (int k = 0; k < BBP_SNAP_KEEP; k++) {
    bbp_snapshot *snap = &ch->snaps[k];
    if (snap->valid && snap->latch >= first) {
      long long latch = snap->latch;
      memset(snap, 0, sizeof(*snap));
      snap->valid = 1;
      snap->latch = latch;
    }
  }
  bbp_engine_withdraw(engine, channel, first);
}

/* Channel progress */

static int coast_due(bbp_channel *ch, long long block) {
  for (int k = 0; k < ch->coast_count; k++) {
    if (ch->coast_blocks[k] == block) {
      ch->coast_blocks[k] = ch->coast_blocks[--ch->coast_count];
      return 1;
    }
  }
  return 0;
}

static int advance_channel(bbp_engine *engine, int channel, long long target) {
  bbp_channel *ch = &engine->channels[channel];
  bbp_model *model = engine->model;

  while (ch->time < target) {
    long long n = ch->time;

    /* Start, stop and coast */
    if (n % BBP_BLOCK_SAMPLES == 0) {
      long long block = n / BBP_BLOCK_SAMPLES;
      if (ch->active && ch->stop_block >= 0 && block >= ch->stop_block) {
        ch->active = 0;
        ch->stop_block = -1;
        ch->boundary_pending = 0;
      }
      if (ch->start_pending && ch->shadow.start_block == block) {
        ch->start_pending = 0;
        slice_start(engine, channel, n);
      }
      if (ch->active && coast_due(ch, block)) {
        long long latch = channel_latch(engine, ch);
        if (latch >= n && latch < n + BBP_BLOCK_SAMPLES) {
          ch->coast_end = n + BBP_BLOCK_SAMPLES + 1;
          take_snapshot(engine, channel);
        }
        coast_block(engine, channel, n);
        ch->time = n + BBP_BLOCK_SAMPLES;
        continue;
      }
    }

    /* Skip idle spans */
    if (!ch->active) {
      loop_catch_up(engine, channel, n);
      long long next = (n / BBP_BLOCK_SAMPLES + 1) * BBP_BLOCK_SAMPLES;
      long long latch = channel_latch(engine, ch);
      if (latch == n) {
        take_snapshot(engine, channel);
        continue;
      }
      if (latch > n && latch < next) next = latch;
      long long due = ch->loop_count > 0 ? dump_due(engine, ch, &ch->loop_queue[0]) : -1;
      if (due > n && due < next) next = due;
      if (next > target) next = target;
      if (next == n) next = n + 1;
      ch->time = next;
      continue;
    }

    /* Integrate to the next edge
     * The run stops early at a boundary step whose entry still waits for a decision. */
    long long end = (n / BBP_BLOCK_SAMPLES + 1) * BBP_BLOCK_SAMPLES;
    if (end > target) end = target;
    loop_catch_up(engine, channel, n);
    if (ch->loop_count > 0) {
      long long limit = dump_limit(&ch->loop_queue[0]);
      if (n >= limit) {
        ch->loop_blocked = 1;
        return 1;
      }
      if (end > limit) end = limit;
    }
    if (end > engine->fe_time || n < engine->fe_time - (long long)BBP_HIST_SIZE) {
      if (fe_ensure(engine, end - 1) < 0) return -1;
    }
    int band = ch->cfg.band < model->num_bands ? ch->cfg.band : 0;
    const uint8_t *samples = engine->fe_buf[band];
    long long latch = channel_latch(engine, ch);
    long long m;
    for (m = n; m < end; m++) {
      if (ch->loop_count > 0) {
        loop_catch_up(engine, channel, m);
        if (ch->loop_count > 0 && m >= dump_limit(&ch->loop_queue[0])) {
          ch->loop_blocked = 1;
          ch->time = m;
          return 1;
        }
      }

      /* Hand over after a stop */
      if (!ch->active) break;
      uint8_t packed = samples[m & (BBP_HIST_SIZE - 1)];
      int si = (packed & 4) ? (packed & 7) - 8 : (packed & 7);
      int sq = (packed & 0x20) ? ((packed >> 3) & 7) - 8 : ((packed >> 3) & 7);
      slice_sample(engine, channel, m, si, sq, (packed & 0x40) != 0);
      if (m == latch) {
        take_snapshot(engine, channel);
        latch = channel_latch(engine, ch);
      }
      carrier_advance(ch);
    }
    ch->time = m;
  }
  return 0;
}

/* Measurement sets */

static long long first_latch(const bbp_engine *engine, long long current_block) {
  long long period = 10 * (engine->meas_period_ms ? engine->meas_period_ms : 1);
  long long b = engine->meas_offset_blocks;
  if (b < current_block + 2) {
    long long k = (current_block + 2 - b + period - 1) / period;
    b += k * period;
  }
  return 4092 * b + engine->meas_offset_sample;
}

static void emit_meas_set(bbp_engine *engine, long long index) {
  long long latch = latch_time(engine, index);
  const bbp_model *model = engine->model;
  int count = 0;
  int overrun = 0;
  int disc = 0;

  for (int k = 1; k < model->map_count; k++) {
    if (model->map_time[k] > engine->meas_prev_latch && model->map_time[k] <= latch) disc = 1;
  }

  for (int c = 0; c < BBP_CHANNELS; c++) {
    const bbp_snapshot *snap = &engine->channels[c].snaps[index % BBP_SNAP_KEEP];
    if (!snap->valid || snap->latch != latch || !snap->active) continue;
    bbp_lock_result lock = bbp_lock_query(engine, c, latch, BBP_RESULTS_KEEP);
    bbp_record *rec = (bbp_record *)calloc(1, sizeof(*rec));
    if (rec == NULL) continue;
    rec->type = BBP_REC_MEAS_CHANNEL;
    rec->channel = c;
    rec->beats = 3;
    bbp_record_put(rec, 0, 0, 8, BBP_REC_MEAS_CHANNEL);
    bbp_record_put(rec, 0, 8, 8, 3);
    bbp_record_put(rec, 0, 16, 8, (uint64_t)c);
    bbp_record_put(rec, 0, 24, 1, (uint64_t)snap->overrun);
    bbp_record_put(rec, 0, 25, 1, (uint64_t)snap->discontinuity);
    bbp_record_put(rec, 0, 26, 1, (uint64_t)lock.phase_lock);
    bbp_record_put(rec, 0, 27, 1, (uint64_t)lock.code_lock);
    bbp_record_put(rec, 0, 28, 1, (uint64_t)lock.bit_sync);
    bbp_record_put(rec, 0, 29, 1, (uint64_t)lock.slip);
    bbp_record_put(rec, 0, 30, 1, (uint64_t)lock.sym_lock);
    bbp_record_put(rec, 0, 32, 16, (uint64_t)lock.cn0);
    bbp_record_put(rec, 0, 48, 4, (uint64_t)snap->gen);
    bbp_record_put(rec, 0, 52, 5, (uint64_t)lock.bit_offset);
    bbp_record_put(rec, 0, 57, 5, (uint64_t)lock.sym_offset);
    bbp_record_put(rec, 0, 64, 64, (uint64_t)latch);
    bbp_record_put(rec, 1, 0, 48, snap->carr_frac);
    bbp_record_put(rec, 1, 48, 32, snap->carr_cycles);
    bbp_record_put(rec, 1, 80, 48, (uint64_t)snap->carr_fcw & BBP_MASK48);
    bbp_record_put(rec, 2, 0, 48, snap->code_frac);
    bbp_record_put(rec, 2, 48, 14, (uint64_t)snap->code_chip);
    bbp_record_put(rec, 2, 64, 11, (uint64_t)snap->ovl_index);
    bbp_record_put(rec, 2, 80, 16, (uint64_t)lock.pli);
    bbp_record_put(rec, 2, 96, 32, snap->epoch);
    bbp_engine_push_record(engine, rec);
    if (snap->overrun) overrun = 1;
    count++;
  }

  bbp_record *header = (bbp_record *)calloc(1, sizeof(*header));
  if (header == NULL) return;
  header->type = BBP_REC_MEAS_HEADER;
  header->channel = 0;
  header->beats = 1;
  bbp_record_put(header, 0, 0, 8, BBP_REC_MEAS_HEADER);
  bbp_record_put(header, 0, 8, 8, 1);
  bbp_record_put(header, 0, 24, 1, (uint64_t)disc);
  bbp_record_put(header, 0, 26, 1, (uint64_t)overrun);
  bbp_record_put(header, 0, 32, 8, (uint64_t)count);
  bbp_record_put(header, 0, 40, 24, (uint64_t)engine->meas_sets);
  bbp_record_put(header, 0, 64, 64, (uint64_t)latch);
  bbp_engine_push_record(engine, header);
  engine->meas_sets++;
  engine->meas_prev_latch = latch;
}

/* Emit the armed set */
/* Dump deadline of a latch */
static long long meas_done_time(long long latch) {
  return BBP_BLOCK_SAMPLES * (latch / BBP_BLOCK_SAMPLES + 2);
}

static void meas_poll(bbp_engine *engine) {
  engine->meas_waiting = 0;
  while (engine->meas_enable) {
    if (engine->meas_last >= 0 && engine->meas_emitted > engine->meas_last) {
      engine->meas_enable = 0;
      return;
    }
    long long latch = latch_time(engine, engine->meas_emitted);
    long long done = meas_done_time(latch);
    for (int c = 0; c < BBP_CHANNELS; c++) {
      if (engine->channels[c].time <= done) return;
    }

    /* Take the dumps up to the latch
     * With the design's reports the set waits for every such report, so that no dump is taken ahead
     * of a command written before the design took it. */
    long long block_end = BBP_BLOCK_SAMPLES * (latch / BBP_BLOCK_SAMPLES + 1);
    engine->meas_waiting = 0;
    for (int c = 0; c < BBP_CHANNELS; c++) {
      bbp_channel *ch = &engine->channels[c];
      long long limit = engine->design_reports ? -1 : block_end;
      if (loop_process(engine, c, ch->time, limit)) return;
      if (ch->loop_count > 0 && ch->loop_queue[0].boundary_time < block_end) {
        engine->meas_waiting = 1;
        return;
      }
    }
    emit_meas_set(engine, engine->meas_emitted);
    engine->meas_emitted++;
  }
}

int bbp_engine_meas_set(bbp_engine *engine, const char *field, long long value) {
  if (!strcmp(field, "period_ms")) engine->meas_period_ms = value & 0xffff;
  else if (!strcmp(field, "offset_blocks")) engine->meas_offset_blocks = value & 0xffff;
  else if (!strcmp(field, "offset_sample")) {
    if (value < 0 || value > 4091) return -1;
    engine->meas_offset_sample = value;
  } else if (!strcmp(field, "enable_time")) {
    engine->meas_enable_time = value;
  } else if (!strcmp(field, "enable")) {
    if (!value) {
      if (engine->meas_enable && engine->meas_last < 0) engine->meas_last = engine->meas_emitted;
      return 0;
    }
    long long t = engine->meas_enable_time;
    if (bbp_engine_run_to(engine, t) < 0) return -1;
    engine->meas_enable = 1;
    engine->meas_first = first_latch(engine, t / 4092);
    engine->meas_step = 4092 * 10 * (engine->meas_period_ms ? engine->meas_period_ms : 1);
    engine->meas_emitted = 0;
    engine->meas_last = -1;
    for (int c = 0; c < BBP_CHANNELS; c++) {
      bbp_channel *ch = &engine->channels[c];
      ch->snap_next = 0;
      while (latch_time(engine, ch->snap_next) < ch->time) ch->snap_next++;
    }
  } else {
    return -1;
  }
  return 0;
}

/* Running */

/* Keep the channels together
 * No channel runs more than three blocks ahead, so snapshots wait in their rings only briefly and a
 * coast reported during replay still comes in time. */
static int pull_others(bbp_engine *engine, long long time_index) {
  long long trail = time_index - BBP_TRAIL_SAMPLES;
  if (trail <= 0) return 0;
  for (int c = 0; c < BBP_CHANNELS; c++) {
    if (advance_channel(engine, c, trail) < 0) return -1;
  }
  return 0;
}

int bbp_engine_channel_to(bbp_engine *engine, int channel, long long time_index) {
  if (engine->loop_only) return 0;
  if (pull_others(engine, time_index) < 0) return -1;
  if (advance_channel(engine, channel, time_index) < 0) return -1;
  meas_poll(engine);
  return 0;
}

int bbp_engine_run_to(bbp_engine *engine, long long time_index) {
  if (engine->loop_only) {
    if (engine->time < time_index) engine->time = time_index;
    return 0;
  }
  for (int c = 0; c < BBP_CHANNELS; c++) {
    if (advance_channel(engine, c, time_index) < 0) return -1;
  }
  if (engine->time < time_index) engine->time = time_index;
  meas_poll(engine);
  return 0;
}

/* Run until a record exists */
int bbp_engine_prepare(bbp_engine *engine, int type, int channel, long long sample_time) {
  if (engine->loop_only) return 0;

  /* Refuse far sample times
   * A corrupted header would otherwise run the model far ahead. */
  long long latest = 0;
  for (int c = 0; c < BBP_CHANNELS; c++) {
    if (engine->channels[c].time > latest) latest = engine->channels[c].time;
  }
  if (sample_time > latest + BBP_RUN_LIMIT) return -1;
  if (type == BBP_REC_CORR && channel >= 0 && channel < BBP_CHANNELS) {
    bbp_channel *ch = &engine->channels[channel];
    if (pull_others(engine, sample_time) < 0) return -1;

    /* Take the dump now
     * Its record shows that the design has taken it. A record that the model places later is looked
     * for up to two blocks on. */
    if (bbp_engine_pending(engine, type, channel) == 0) {
      if (advance_channel(engine, channel, sample_time + 1) < 0) return -1;
      loop_process(engine, channel, -1, sample_time + 1);
    }
    long long limit = sample_time + 2 * BBP_BLOCK_SAMPLES;
    while (bbp_engine_pending(engine, type, channel) == 0 && ch->time <= limit) {
      long long next = ch->time + 1;
      int progress = advance_channel(engine, channel, next);
      if (progress < 0) return -1;
      if (progress > 0) break;
    }
    meas_poll(engine);
    return 0;
  }
  if (bbp_engine_pending(engine, type, channel) > 0) return 0;
  return bbp_engine_run_to(engine, meas_done_time(sample_time) + 1);
}

/* Update reports */

/* Pair the reported updates
 * Both lists come in boundary order, so the earlier of two unequal heads has no partner. */
static void pair_updates(bbp_engine *engine, int channel) {
  bbp_channel *ch = &engine->channels[channel];
  char text[200];
  while (ch->made_count > 0 && ch->reported_count > 0) {
    long long made = ch->made[0];
    long long reported = ch->reported[0];
    if (made < reported) {
      snprintf(text, sizeof(text),
               "channel %d: update at boundary %lld missing from the design's reports, which went "
               "on at %lld",
               channel, made, reported);
      bbp_engine_error(engine, text);
    } else if (reported < made) {
      snprintf(text, sizeof(text),
               "channel %d: design reported an update at boundary %lld that the model did not make",
               channel, reported);
      bbp_engine_error(engine, text);
    }
    if (made <= reported) {
      ch->made_count--;
      memmove(ch->made, ch->made + 1, (size_t)ch->made_count * sizeof(ch->made[0]));
    }
    if (reported <= made) {
      ch->reported_count--;
      memmove(ch->reported, ch->reported + 1, (size_t)ch->reported_count * sizeof(ch->reported[0]));
    }
  }
}

void bbp_engine_update_made(bbp_engine *engine, int channel, long long boundary_time) {
  bbp_channel *ch = &engine->channels[channel];
  if (!engine->design_reports || engine->loop_only) return;
  if (ch->made_count == BBP_REPORT_KEEP) {
    bbp_engine_error(engine, "updates made without a report outran the model's list");
    return;
  }
  ch->made[ch->made_count++] = boundary_time;
  pair_updates(engine, channel);
}

/* Commands */

static long long channel_time(const bbp_engine *engine, int channel) {
  return engine->loop_only ? engine->time : engine->channels[channel].time;
}

int bbp_engine_start(bbp_engine *engine, int channel, long long time_index, long long start_block,
                     int code_chip, long long code_frac, int ovl_index, long long carr_fcw) {
  if (time_index < channel_time(engine, channel) - BBP_COMMAND_LEAD) return -2;
  if (engine->loop_only && engine->time < time_index) engine->time = time_index;
  if (bbp_engine_channel_to(engine, channel, time_index) < 0) return -1;
  bbp_engine_settle(engine, channel);
  bbp_channel *ch = &engine->channels[channel];
  if (ch->cmd_pending) return -4;
  if (ch->time > 4092 * start_block) return -2;
  int early = engine->restore_block >= 0 && start_block < engine->restore_block + 2;
  if (ch->cfg.code_div == 0 || ch->cfg.band == 3 || early) {
    ch->cmd_last_op = BBP_CMD_START;
    ch->cmd_last_result = 3;
    ch->cmd_last_by_update = 0;
    ch->cmd_last_seq = 0;
    ch->cmd_last_epoch = 0;
    return -3;
  }
  bbp_loop_start(engine, channel, time_index, start_block, code_chip, (uint64_t)code_frac,
                 ovl_index, carr_fcw);
  return 0;
}

int bbp_engine_command(bbp_engine *engine, int channel, long long time_index, const char *kind,
                       long long value, long long value2) {
  bbp_channel *ch = &engine->channels[channel];
  int opcode;

  /* Record a coast */
  if (!strcmp(kind, "coast")) {
    if (ch->time > value * BBP_BLOCK_SAMPLES) return -2;
    if (ch->coast_count >= BBP_COAST_KEEP) return -1;
    ch->coast_blocks[ch->coast_count++] = value;
    return 0;
  }

  /* Record a delivered stop */
  if (!strcmp(kind, "stopped")) {
    if (engine->loop_only) return -1;
    return bbp_loop_stopped(engine, channel, value);
  }

  /* Record a reported update
   * Every update is reported in order, so each must pair with the next one the model makes. */
  if (!strcmp(kind, "updated")) {
    if (engine->loop_only) return -1;
    if (value <= ch->design_done) {
      char text[160];
      snprintf(text, sizeof(text), "channel %d: update at boundary %lld reported after %lld",
               channel, value, ch->design_done);
      bbp_engine_error(engine, text);
      return -1;
    }
    if (ch->reported_count == BBP_REPORT_KEEP) {
      bbp_engine_error(engine, "update reports outran the model's list");
      return -1;
    }
    ch->design_done = value;
    ch->reported[ch->reported_count++] = value;
    pair_updates(engine, channel);
    loop_catch_up(engine, channel, ch->time);
    return 0;
  }

  if (!strcmp(kind, "stop")) opcode = BBP_CMD_STOP;
  else if (!strcmp(kind, "retune")) opcode = BBP_CMD_RETUNE;
  else if (!strcmp(kind, "secondary")) opcode = BBP_CMD_SECONDARY;
  else if (!strcmp(kind, "profile")) opcode = BBP_CMD_PROFILE;
  else return -1;
  if (time_index < channel_time(engine, channel) - BBP_COMMAND_LEAD) return -2;
  if (engine->loop_only && engine->time < time_index) engine->time = time_index;
  if (bbp_engine_channel_to(engine, channel, time_index) < 0) return -1;
  bbp_engine_settle(engine, channel);
  return bbp_loop_command(engine, channel, time_index, opcode, value, (int)value, value,
                          (int)value2);
}
