/* Bobr-BBP loop and lock engine model */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bbp_engine.h"

static const int cordic_angle[16] = {131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
                                     652,    326,   163,   81,    41,    20,   10,   5};

static const int log_table[32] = {0,   11,  22,  33,  44,  54,  63,  73,  82,  92,  100,
                                  109, 118, 126, 134, 142, 150, 157, 165, 172, 179, 186,
                                  193, 200, 207, 213, 220, 226, 232, 238, 244, 250};

/* Fixed-point helpers */

static int64_t floor_shift(int64_t v, int s) {
  if (s <= 0) return v;
  if (v >= 0) return v >> s;
  return -((-v + ((int64_t)1 << s) - 1) >> s);
}

static int64_t wrap_signed(int64_t v, int bits) {
  uint64_t mask = (bits == 64) ? ~0ull : ((1ull << bits) - 1);
  uint64_t u = (uint64_t)v & mask;
  if (u >> (bits - 1)) u |= ~mask;
  return (int64_t)u;
}

static int bit_length(uint64_t x) {
  int n = 0;
  while (x) {
    n++;
    x >>= 1;
  }
  return n;
}

static int fold(int a) {
  if (a >= (1 << 14)) return a - (1 << 15);
  if (a < -(1 << 14)) return a + (1 << 15);
  return a;
}

/* Scale a discriminator value */
static int64_t filter_term(int d, int c, int s) {
  int64_t product = (int64_t)d * c;
  int64_t v = (s >= 16) ? product * ((int64_t)1 << (s - 16)) : floor_shift(product, 16 - s);
  return wrap_signed(v, 48);
}

/* CORDIC */

void bbp_cordic(int64_t i, int64_t q, uint64_t *magnitude, int *phase) {
  int64_t x = 4 * i;
  int64_t y = 4 * q;
  int64_t z = 0;

  if (x < 0) {
    x = -x;
    y = -y;
    z = 1 << 19;
  }
  x = wrap_signed(x, 36);
  y = wrap_signed(y, 36);

  for (int k = 0; k < 16; k++) {
    int64_t xs = floor_shift(x, k);
    int64_t ys = floor_shift(y, k);
    int64_t nx, ny;
    if (y >= 0) {
      nx = x + ys;
      ny = y - xs;
      z += cordic_angle[k];
    } else {
      nx = x - ys;
      ny = y + xs;
      z -= cordic_angle[k];
    }
    x = wrap_signed(nx, 36);
    y = wrap_signed(ny, 36);
    z &= (1 << 20) - 1;
  }

  *magnitude = (uint64_t)x & ((1ull << 36) - 1);
  *phase = (int)wrap_signed(floor_shift(z + 8, 4), 16);
}

/* C/N0 */

int bbp_log2_256(uint64_t x) {
  if (x == 0) return 0;
  int e = bit_length(x) - 1;
  int j = (e >= 5) ? (int)((x >> (e - 5)) & 31) : (int)((x << (5 - e)) & 31);
  return 256 * e + log_table[j];
}

int bbp_lock_cn0(uint64_t avg_p, uint64_t avg_n, int cn0_offset) {
  uint64_t m = avg_p > avg_n ? avg_p : avg_n;
  int sh = bit_length(m) - 16;
  if (sh < 0) sh = 0;
  uint64_t a = avg_p >> sh;
  uint64_t b = avg_n >> sh;
  uint64_t b2 = (b * 18487) >> 14;
  uint64_t pp = a * a;
  uint64_t pn = b2 * b2;

  if (pp <= pn) return 0;
  if (pn == 0) return 65535;
  int64_t snr = bbp_log2_256(pp - pn) - bbp_log2_256(pn);
  int64_t cn0 = floor_shift(771 * snr, 8) + cn0_offset;
  if (cn0 < 0) cn0 = 0;
  if (cn0 > 65535) cn0 = 65535;
  return (int)cn0;
}

/* Code-carrier aiding */

void bbp_code_rate(int64_t fcw, int64_t fcw_if, int band, int div, int64_t dll, bbp_shadow *entry) {
  uint64_t k = (uint64_t)bbp_band_k(band);
  uint64_t y = ((k << 46) + (uint64_t)fcw - (uint64_t)fcw_if) & ((1ull << 54) - 1);
  uint64_t d = (uint64_t)(div ? div : 1);
  uint64_t q = y / d;
  uint64_t r = y % d;

  entry->rate_int = (q + (uint64_t)dll) & BBP_MASK48;
  entry->rate_rem = (int)r;
  uint64_t bq = (4092 * r) / d;
  uint64_t br = (4092 * r) % d;
  entry->block_int = (4092 * entry->rate_int + bq) & ((1ull << 60) - 1);
  entry->block_rem = (int)br;
}

/* Lock engine */

static void lock_clear(bbp_channel *ch) {
  ch->lock_first = 1;
  ch->avg_p = 0;
  ch->avg_n = 0;
  ch->avg_ph = 0;
  ch->last_phase_lock = 0;
  ch->slip_count = 0;
  ch->slip_answered = 0;
  memset(ch->results, 0, sizeof(ch->results));
  bbp_sync_clear(&ch->sync);
}

static uint64_t average(uint64_t avg, uint64_t sample, int k) {
  int64_t diff = (int64_t)sample - (int64_t)avg;
  return (uint64_t)((int64_t)avg + floor_shift(diff, k));
}

static void lock_update(bbp_channel *ch, const bbp_loop_profile *prof, long long boundary_time,
                        const bbp_lock_input *in) {
  int abs_ph = in->ph < 0 ? -in->ph : in->ph;

  /* Average powers and phase error */
  if (ch->lock_first) {
    ch->avg_p = 16 * in->mag_p;
    ch->avg_n = 16 * in->mag_n;
    ch->avg_ph = 16 * (uint64_t)abs_ph;
    ch->lock_first = 0;
  } else {
    ch->avg_p = average(ch->avg_p, 16 * in->mag_p, prof->cn0_shift);
    ch->avg_n = average(ch->avg_n, 16 * in->mag_n, prof->cn0_shift);
    ch->avg_ph = average(ch->avg_ph, 16 * (uint64_t)abs_ph, prof->cn0_shift);
  }

  bbp_lock_result result;
  memset(&result, 0, sizeof(result));
  result.valid = 1;
  result.boundary_time = boundary_time;
  result.cn0 = bbp_lock_cn0(ch->avg_p, ch->avg_n, prof->cn0_offset);
  uint64_t pli = ch->avg_ph >> 4;
  result.pli = pli > 32767 ? 32767 : (int)pli;
  result.phase_lock = result.pli < prof->pli_threshold;
  result.code_lock = result.cn0 >= prof->cn0_threshold;

  /* Detect slips */
  int abs_dph = in->dph < 0 ? -in->dph : in->dph;
  if (ch->last_phase_lock &&
      (!result.phase_lock || (in->dph_valid && abs_dph > prof->slip_threshold))) {
    ch->slip_count = (ch->slip_count + 1) & 0xff;
  }
  ch->last_phase_lock = result.phase_lock;
  result.slip_count = ch->slip_count;

  bbp_sync_update(&ch->sync_cfg, &ch->sync, in, &result);

  memmove(&ch->results[1], &ch->results[0], (BBP_RESULTS_KEEP - 1) * sizeof(ch->results[0]));
  ch->results[0] = result;
}

/* Report a slip once */
bbp_lock_result bbp_lock_query(bbp_engine *engine, int channel, long long time_index, int depth) {
  bbp_channel *ch = &engine->channels[channel];
  bbp_lock_result none;
  memset(&none, 0, sizeof(none));

  for (int k = 0; k < depth && k < BBP_RESULTS_KEEP; k++) {
    if (ch->results[k].valid && ch->results[k].boundary_time <= time_index) {
      bbp_lock_result answer = ch->results[k];
      answer.slip = answer.slip_count != ch->slip_answered;
      ch->slip_answered = answer.slip_count;
      return answer;
    }
  }
  return none;
}

/* Shadow entries and command results */

static void present(bbp_channel *ch, const bbp_shadow *entry) {
  ch->shadow = *entry;
  ch->shadow_valid = 1;
}

static void complete(bbp_channel *ch, int opcode, int result, int by_update, int seq,
                     uint32_t epoch) {
  ch->cmd_pending = 0;
  ch->cmd_undecided = 0;
  ch->cmd_last_op = opcode;
  ch->cmd_last_result = result;
  ch->cmd_last_by_update = by_update;
  ch->cmd_last_seq = by_update || result == 1 ? seq : 0;
  ch->cmd_last_epoch = by_update ? epoch : 0;
}

void bbp_engine_error(bbp_engine *engine, const char *text) {
  size_t used = strlen(engine->error);
  if (used + strlen(text) + 2 < sizeof(engine->error)) {
    strcat(engine->error, text);
    strcat(engine->error, "\n");
  }
}

void bbp_loop_start(bbp_engine *engine, int channel, long long time_index, long long start_block,
                    int code_chip, uint64_t code_frac, int ovl_index, int64_t carr_fcw) {
  bbp_channel *ch = &engine->channels[channel];
  (void)time_index;

  ch->loop_gen = (ch->loop_gen + 1) & 15;
  ch->loop_state = BBP_LOOP_STARTING;
  ch->w = wrap_signed(carr_fcw, 48);
  ch->v = 0;
  ch->prev_valid = 0;
  ch->loop_band = ch->cfg.band;
  ch->loop_div = ch->cfg.code_div;
  ch->loop_profile = ch->cfg.loop_profile;
  ch->next_profile_pending = 0;
  complete(ch, BBP_CMD_START, 1, 0, 0, 0);
  ch->report_valid = 0;
  ch->started = 1;
  ch->updates = 0;
  ch->late_updates = 0;

  bbp_shadow entry;
  memset(&entry, 0, sizeof(entry));
  bbp_code_rate(ch->w, engine->fcw_if[ch->loop_band], ch->loop_band, ch->loop_div, 0, &entry);
  entry.kind = BBP_SH_START;
  entry.seq = 0;
  entry.gen = ch->loop_gen;
  entry.start_block = start_block;
  entry.code_chip = code_chip;
  entry.code_frac = code_frac & BBP_MASK48;
  entry.ovl_index = ovl_index;
  entry.carr_fcw = ch->w;
  ch->loop_seq = 0;
  present(ch, &entry);
  ch->start_pending = 1;

  lock_clear(ch);
}

/* Stop a running channel
 * If the model has passed the stop block it goes back, and a snapshot taken since then becomes that
 * of an inactive channel. */
static void stop_running(bbp_engine *engine, int channel, long long block) {
  bbp_channel *ch = &engine->channels[channel];
  long long first = block * 4092;
  if (first > ch->time) {
    ch->stop_block = block;
    return;
  }
  ch->active = 0;
  ch->stop_block = -1;
  ch->boundary_pending = 0;
  bbp_engine_unlatch(engine, channel, first);
}

/* Stop at the next restore
 * A dump in block k stops the channel at the restore of block k + 1. The model may have run past
 * that edge while it waited for the design's choice, so it goes back. */
static void stop_served(bbp_engine *engine, int channel, long long block) {
  bbp_channel *ch = &engine->channels[channel];
  char text[192];
  if (ch->stop_seen >= 0 && ch->stop_seen != block) {
    snprintf(text, sizeof(text),
             "channel %d: stop served for block %lld, the scheduler stopped it at block %lld",
             channel, block, ch->stop_seen);
    bbp_engine_error(engine, text);
  }
  if (ch->stop_seen < 0) {
    if (ch->stop_expect_count < BBP_STOP_KEEP) {
      ch->stop_expect[ch->stop_expect_count++] = block;
    } else {
      snprintf(text, sizeof(text),
               "channel %d: %d stops served without one on the round interface", channel,
               ch->stop_expect_count + 1);
      bbp_engine_error(engine, text);
    }
  }
  ch->stop_seen = -1;
  stop_running(engine, channel, block);
}

/* Take a monitored stop */
int bbp_loop_stopped(bbp_engine *engine, int channel, long long block) {
  bbp_channel *ch = &engine->channels[channel];
  char text[192];
  if (ch->stop_open >= 0) {
    long long open = ch->stop_open;
    /* Find the restore of a write
     * Rounds end one to three blocks after the time base leaves their block, so the restore after a
     * write in block kw belongs to one of blocks kw - 3 to kw. */
    long long first = ch->stop_open_write / 4092 - 3;
    if (block < ch->stop_open || block < first || block > first + 3) {
      snprintf(text, sizeof(text),
               "channel %d: stop written at time %lld took effect at block %lld, outside blocks "
               "%lld to %lld",
               channel, ch->stop_open_write, block, first, first + 3);
      bbp_engine_error(engine, text);
    }
    ch->stop_open = -1;
    if (ch->active && ch->start_sample != 4092 * open) return -2;
    stop_running(engine, channel, block);
    return 0;
  }
  if (ch->stop_expect_count > 0) {
    long long expect = ch->stop_expect[0];
    if (expect != block) {
      snprintf(text, sizeof(text),
               "channel %d: stop served for block %lld, the scheduler stopped it at block %lld",
               channel, expect, block);
      bbp_engine_error(engine, text);
    }
    for (int k = 1; k < ch->stop_expect_count; k++) ch->stop_expect[k - 1] = ch->stop_expect[k];
    ch->stop_expect_count--;
    return 0;
  }
  if (ch->cmd_pending && ch->cmd_kind == BBP_CMD_STOP && ch->stop_seen < 0) {
    ch->stop_seen = block;
    return 0;
  }
  snprintf(text, sizeof(text), "channel %d: scheduler stopped it at block %lld without a stop",
           channel, block);
  bbp_engine_error(engine, text);
  return 0;
}

/* Oldest unshown stop */
long long bbp_loop_stop_unseen(const bbp_engine *engine, int channel) {
  const bbp_channel *ch = &engine->channels[channel];
  return ch->stop_expect_count > 0 ? ch->stop_expect[0] : -1;
}

/* Unresolved immediate stop */
long long bbp_loop_stop_open(const bbp_engine *engine, int channel) {
  return engine->channels[channel].stop_open;
}

/* Stop a starting channel */
int bbp_loop_stop_at_once(bbp_engine *engine, int channel, long long time_index) {
  bbp_channel *ch = &engine->channels[channel];
  bbp_shadow entry;
  memset(&entry, 0, sizeof(entry));
  entry.kind = BBP_SH_STOP;
  ch->loop_seq = (ch->loop_seq + 1) & 0xff;
  entry.seq = ch->loop_seq;
  entry.gen = ch->loop_gen;
  present(ch, &entry);
  ch->loop_state = BBP_LOOP_STOPPED;
  ch->start_pending = 0;

  /* Leave it to the monitor
   * Once the start sample has passed, the scheduler either cancels the start or stops the channel
   * at the restore after the write. */
  if (ch->active) {
    if (engine->loop_only) {
      stop_running(engine, channel, time_index / 4092);
    } else {
      ch->stop_open = ch->start_sample / 4092;
      ch->stop_open_write = time_index;
    }
  }
  complete(ch, BBP_CMD_STOP, 1, 0, entry.seq, 0);

  /* Allow an early monitor
   * The round monitor may show the stop before the design's report says how it was served. */
  if (ch->stop_seen >= 0) {
    long long block = ch->stop_seen;
    ch->stop_seen = -1;
    if (bbp_loop_stopped(engine, channel, block) < 0) return -2;
  }
  return 1;
}

/* Tell whether a dump may be taken
 * A dump of the starting generation is queued and its block was complete at the write. */
static int first_dump_may_be_taken(const bbp_channel *ch, long long time_index) {
  for (int k = 0; k < ch->loop_count; k++) {
    const bbp_dump *d = &ch->loop_queue[k];
    if (d->gen == ch->loop_gen && d->boundary_time < 4092 * (time_index / 4092)) return 1;
  }
  return 0;
}

int bbp_loop_command(bbp_engine *engine, int channel, long long time_index, int opcode,
                     int64_t fcw, int profile, long long epoch, int index) {
  bbp_channel *ch = &engine->channels[channel];

  if (ch->cmd_pending) return -4;
  if (ch->loop_state == BBP_LOOP_STOPPED) {
    complete(ch, opcode, 2, 0, 0, 0);
    return 2;
  }

  ch->cmd_kind = opcode;
  ch->cmd_time = time_index;
  ch->cmd_fcw = wrap_signed(fcw, 48);
  ch->cmd_profile = profile & 7;
  ch->cmd_epoch_arg = (uint32_t)epoch;
  ch->cmd_index = index & 0x7ff;
  ch->cmd_ovl_len = ch->cfg.ovl_pilot_len & 0xfff;
  ch->cmd_periods = ch->cfg.int_periods ? ch->cfg.int_periods : 1;
  ch->report_valid = 0;

  /* Stop an unstarted channel
   * The design's report or record decides when its first dump may already be taken. */
  if (opcode == BBP_CMD_STOP && ch->loop_state == BBP_LOOP_STARTING) {
    if (engine->loop_only || !first_dump_may_be_taken(ch, time_index)) {
      return bbp_loop_stop_at_once(engine, channel, time_index);
    }
    ch->cmd_pending = 1;
    ch->cmd_undecided = 1;
    return 0;
  }

  ch->cmd_pending = 1;
  ch->cmd_undecided = 0;
  return 0;
}

/* Design decisions */

/* Tell whether the model completed it */
static int served_at(const bbp_channel *ch, const bbp_decision *d) {
  for (int k = 0; k < BBP_SERVED_KEEP; k++) {
    const bbp_decision *s = &ch->served[k];
    if (s->valid && s->gen == d->gen && s->epoch == d->epoch && s->opcode == d->opcode) return 1;
  }
  return 0;
}

void bbp_loop_decision(bbp_engine *engine, int channel, int gen, uint32_t epoch, int opcode) {
  bbp_channel *ch = &engine->channels[channel];
  bbp_decision *d = &ch->decisions[ch->decision_next];
  ch->decision_next = (ch->decision_next + 1) % BBP_DECISIONS;
  d->valid = 1;
  d->gen = gen & 15;
  d->epoch = epoch;
  d->opcode = opcode & 7;

  /* Check for an early report
   * A command served by a dump taken before the write shows here rather than as a wrong record. An
   * update at which the model completed the earlier command is skipped, because its record can be
   * checked after the next write. */
  if (d->opcode && ch->cmd_pending && ch->taken_valid && d->gen == ch->taken_gen &&
      (int32_t)(ch->taken_epoch - epoch) >= 0 && !served_at(ch, d)) {
    char text[192];
    snprintf(text, sizeof(text),
             "channel %d: command %d served at epoch %u, which the model took before the write",
             channel, d->opcode, epoch);
    bbp_engine_error(engine, text);
  }
}

/* Opcode the design completed */
static int decision_of(const bbp_channel *ch, const bbp_dump *dump) {
  uint32_t epoch = (uint32_t)dump->epoch;
  for (int k = 0; k < BBP_DECISIONS; k++) {
    const bbp_decision *d = &ch->decisions[k];
    if (d->valid && d->gen == dump->gen && d->epoch == epoch) return d->opcode;
  }
  if (ch->report_valid && ch->report_gen == dump->gen) {
    if (ch->report_epoch == epoch) return ch->cmd_kind;
    if ((int32_t)(ch->report_epoch - epoch) > 0) return 0;
  }
  return -1;
}

int bbp_loop_report(bbp_engine *engine, int channel, long long status, long long epoch) {
  bbp_channel *ch = &engine->channels[channel];
  int by_update = (int)((status >> 22) & 1);
  if (!ch->cmd_pending) return 0;
  if (ch->cmd_undecided && !by_update) return bbp_loop_stop_at_once(engine, channel, ch->cmd_time);
  if (by_update) {
    int gen = (int)((status >> 16) & 15);
    if (ch->taken_valid && gen == ch->taken_gen && (int32_t)(ch->taken_epoch - (uint32_t)epoch) >= 0) {
      char text[192];
      snprintf(text, sizeof(text),
               "channel %d: command %d served at epoch %u, which the model took before the write",
               channel, ch->cmd_kind, (uint32_t)epoch);
      bbp_engine_error(engine, text);
    }
    ch->cmd_undecided = 0;
    ch->report_valid = 1;
    ch->report_gen = (int)((status >> 16) & 15);
    ch->report_epoch = (uint32_t)epoch;
  }
  return 0;
}

/* Secondary index outcome
 * 1 done, 3 refused, 0 wait. */
static int secondary_outcome(const bbp_channel *ch, uint32_t e, int *index) {
  int n = ch->cmd_periods;
  int len = ch->cmd_ovl_len;
  int32_t d = (int32_t)(ch->cmd_epoch_arg - e - (uint32_t)n);
  if (len == 0 || ch->cmd_index >= len || d < 0 || d >= 65536) return 3;
  if (d >= n) return 0;
  *index = ((ch->cmd_index - d) % len + len) % len;
  return 1;
}

/* Correlation record */

typedef struct {
  int seq_written;
  int opcode;
  int result;
  int use_c;
  int32_t c_i;
  int32_t c_q;
} record_tail;

static void corr_record(bbp_engine *engine, int channel, const bbp_dump *dump, int flags,
                        const record_tail *extra) {
  bbp_record *rec = (bbp_record *)calloc(1, sizeof(*rec));
  if (rec == NULL) return;
  rec->type = BBP_REC_CORR;
  rec->channel = channel;
  rec->beats = 6;
  bbp_record_put(rec, 0, 0, 8, BBP_REC_CORR);
  bbp_record_put(rec, 0, 8, 8, 6);
  bbp_record_put(rec, 0, 16, 8, (uint64_t)channel);
  bbp_record_put(rec, 0, 24, 8, (uint64_t)flags);
  bbp_record_put(rec, 0, 32, 32, (uint64_t)dump->epoch);
  bbp_record_put(rec, 0, 64, 64, (uint64_t)dump->boundary_time);
  for (int k = 0; k < BBP_NUM_CORR; k++) {
    int beat = 1 + k / 2;
    int base = (k & 1) ? 64 : 0;
    bbp_record_put(rec, beat, base, 32, (uint32_t)dump->sum_i[k]);
    bbp_record_put(rec, beat, base + 32, 32, (uint32_t)dump->sum_q[k]);
  }
  bbp_record_put(rec, 5, 0, 8, (uint64_t)extra->seq_written);
  bbp_record_put(rec, 5, 8, 4, (uint64_t)dump->gen);
  bbp_record_put(rec, 5, 16, 8, (uint64_t)dump->seq);
  bbp_record_put(rec, 5, 24, 3, (uint64_t)extra->opcode);
  bbp_record_put(rec, 5, 28, 2, (uint64_t)extra->result);
  bbp_record_put(rec, 5, 32, 11, (uint64_t)dump->ovl_index);
  if (extra->use_c) {
    bbp_record_put(rec, 5, 64, 32, (uint32_t)extra->c_i);
    bbp_record_put(rec, 5, 96, 32, (uint32_t)extra->c_q);
  }
  bbp_engine_push_record(engine, rec);
}

/* CBOC-matched prompt */
static int32_t cboc_prompt(int64_t p, int64_t b, int v, int w) {
  int64_t sum = (int64_t)v * (int32_t)p + (int64_t)w * (int32_t)b;
  return (int32_t)wrap_signed(floor_shift(sum, 15), 32);
}

/* Dump processing */

static long long block_of(long long time_index) { return time_index / 4092; }

int bbp_loop_dump(bbp_engine *engine, int channel, const bbp_dump *dump) {
  bbp_channel *ch = &engine->channels[channel];
  int dump_flags = dump->flags & 0xf;
  record_tail extra;
  memset(&extra, 0, sizeof(extra));

  /* Drop stale dumps */
  if (dump->gen != ch->loop_gen || ch->loop_state == BBP_LOOP_STOPPED) return 0;

  const bbp_loop_profile *prof = &engine->loop_profiles[ch->loop_profile];
  extra.use_c = prof->prompt_pll || prof->prompt_cn0;
  extra.c_i = cboc_prompt(dump->sum_i[BBP_CORR_P], dump->sum_i[BBP_CORR_B61], prof->cboc_v,
                          prof->cboc_w);
  extra.c_q = cboc_prompt(dump->sum_q[BBP_CORR_P], dump->sum_q[BBP_CORR_B61], prof->cboc_v,
                          prof->cboc_w);

  /* Record flagged dumps */
  if (dump_flags & 0xe) {
    extra.use_c = 0;
    if (ch->corr_rec_en) corr_record(engine, channel, dump, dump_flags | 0x40, &extra);
    return 0;
  }

  /* Learn the design's choice */
  int late = ch->late_next;
  int considered = ch->cmd_pending && !late;
  int design_op = 0;
  if (considered && !engine->loop_only) {
    design_op = decision_of(ch, dump);
    if (design_op < 0) return 1;
    ch->cmd_undecided = 0;
  }
  ch->late_next = 0;

  /* Discriminators */
  uint64_t mag_p, mag_e, mag_l, mag_n, mag_c = 0;
  int phi_p, phi_c = 0, phi_unused;
  bbp_cordic(dump->sum_i[BBP_CORR_P], dump->sum_q[BBP_CORR_P], &mag_p, &phi_p);
  if (extra.use_c) bbp_cordic(extra.c_i, extra.c_q, &mag_c, &phi_c);
  bbp_cordic(dump->sum_i[BBP_CORR_E], dump->sum_q[BBP_CORR_E], &mag_e, &phi_unused);
  bbp_cordic(dump->sum_i[BBP_CORR_L], dump->sum_q[BBP_CORR_L], &mag_l, &phi_unused);
  bbp_cordic(dump->sum_i[BBP_CORR_N], dump->sum_q[BBP_CORR_N], &mag_n, &phi_unused);
  int phi_pll = prof->prompt_pll ? phi_c : phi_p;
  uint64_t mag_lock = prof->prompt_cn0 ? mag_c : mag_p;

  int ph = prof->mode ? fold(phi_pll) : phi_pll;
  int dph_valid = ch->prev_valid;
  int dph = 0;
  if (dph_valid) {
    dph = (int)wrap_signed(phi_pll - ch->prev_phi, 16);
    if (prof->mode) dph = fold(dph);
  }

  int e = 0;
  int64_t num = (int64_t)mag_e - (int64_t)mag_l;
  int64_t den = (int64_t)mag_e + (int64_t)mag_l;
  int64_t abs_num = num < 0 ? -num : num;
  if (den == 0) e = 0;
  else if (abs_num >= den) e = num < 0 ? -32767 : 32767;
  else e = (int)((num < 0 ? -1 : 1) * ((abs_num << 15) / den));

  /* Decide the pending command */
  int kind = 0;
  int result = 0;
  int new_index = 0;
  long long kb = block_of(dump->boundary_time);
  long long kw = block_of(ch->cmd_time);
  char text[256];
  if (considered && ch->cmd_kind == BBP_CMD_SECONDARY) {
    result = secondary_outcome(ch, (uint32_t)dump->epoch, &new_index);
    if (!engine->loop_only && design_op && result == 0) {
      snprintf(text, sizeof(text),
               "channel %d: secondary index completed at epoch %lld, %d periods before its boundary",
               channel, dump->epoch, (int)(ch->cmd_epoch_arg - (uint32_t)dump->epoch));
      bbp_engine_error(engine, text);
      result = 3;
    }
    if (!engine->loop_only && !design_op && result != 0) {
      if (kb >= kw) {
        snprintf(text, sizeof(text),
                 "channel %d: secondary index not completed at boundary %lld, written in block "
                 "%lld",
                 channel, dump->boundary_time, kw);
        bbp_engine_error(engine, text);
      }
      result = 0;
    }
    if (result) kind = BBP_CMD_SECONDARY;
  } else if (considered) {
    int served = engine->loop_only ? 1 : design_op != 0;
    if (!engine->loop_only && served && kb < kw - 3) {
      snprintf(text, sizeof(text),
               "channel %d: command %d served at boundary %lld, before block %lld of the window",
               channel, ch->cmd_kind, dump->boundary_time, kw - 3);
      bbp_engine_error(engine, text);
    }
    if (!engine->loop_only && !served && kb >= kw) {
      snprintf(text, sizeof(text),
               "channel %d: command %d not served at boundary %lld, written in block %lld",
               channel, ch->cmd_kind, dump->boundary_time, kw);
      bbp_engine_error(engine, text);
    }
    if (served) {
      kind = ch->cmd_kind;
      result = 1;
    }
  }

  /* Discard a late update */
  ch->taken_valid = 1;
  ch->taken_gen = dump->gen & 15;
  ch->taken_epoch = (uint32_t)dump->epoch;
  ch->updates++;
  if (late) ch->late_updates++;
  bbp_engine_update_made(engine, channel, dump->boundary_time);
  if (!late) {
    /* Filters */
    int64_t v_next, w_next, fcw;
    if (kind == BBP_CMD_RETUNE) {
      v_next = 0;
      w_next = ch->cmd_fcw;
      fcw = ch->cmd_fcw;
    } else {
      v_next = wrap_signed(ch->v + filter_term(ph, prof->c_pll_a, prof->s_pll_a), 48);
      w_next = wrap_signed(ch->w + v_next + filter_term(ph, prof->c_pll_i, prof->s_pll_i) +
                               filter_term(dph, prof->c_fll, prof->s_fll),
                           48);
      fcw = wrap_signed(w_next + filter_term(ph, prof->c_pll_p, prof->s_pll_p), 48);
    }
    int64_t dll = filter_term(e, prof->c_dll, prof->s_dll);

    /* Write the shadow entry */
    bbp_shadow entry;
    memset(&entry, 0, sizeof(entry));
    ch->loop_seq = (ch->loop_seq + 1) & 0xff;
    entry.seq = ch->loop_seq;
    entry.gen = ch->loop_gen;
    if (kind == BBP_CMD_STOP) {
      entry.kind = BBP_SH_STOP;
      ch->loop_state = BBP_LOOP_STOPPED;
      stop_served(engine, channel, kb + 1);
    } else {
      entry.kind = BBP_SH_UPDATE;
      entry.carr_fcw = fcw;
      bbp_code_rate(fcw, engine->fcw_if[ch->loop_band], ch->loop_band, ch->loop_div, dll, &entry);
      if (kind == BBP_CMD_SECONDARY && result == 1) {
        entry.ovl_set = 1;
        entry.ovl_index = new_index;
      }
      ch->loop_state = BBP_LOOP_RUNNING;
    }
    present(ch, &entry);
    extra.seq_written = entry.seq;

    ch->v = v_next;
    ch->w = w_next;
    ch->prev_phi = phi_pll;
    ch->prev_valid = (kind != BBP_CMD_RETUNE);
    if (kind == BBP_CMD_PROFILE) ch->next_profile_pending = 1;
    if (kind) {
      bbp_decision *done = &ch->served[ch->served_next];
      ch->served_next = (ch->served_next + 1) % BBP_SERVED_KEEP;
      done->valid = 1;
      done->gen = dump->gen & 15;
      done->epoch = (uint32_t)dump->epoch;
      done->opcode = kind;
      complete(ch, kind, result, 1, entry.seq, (uint32_t)dump->epoch);
      extra.opcode = kind;
      extra.result = result;
    }
  }

  /* Pass the update on */
  bbp_lock_input in;
  memset(&in, 0, sizeof(in));
  in.ph = ph;
  in.dph = dph;
  in.dph_valid = dph_valid;
  in.mag_p = mag_lock;
  in.mag_n = mag_n;
  in.epoch = (uint32_t)dump->epoch;
  in.ovl_index = dump->ovl_index;
  in.sign_p = (int)(((uint32_t)dump->sum_i[BBP_CORR_P] >> 31) & 1);
  in.sign_dp = (int)(((uint32_t)dump->sum_i[BBP_CORR_DP] >> 31) & 1);
  lock_update(ch, prof, dump->boundary_time, &in);

  if (ch->next_profile_pending) {
    ch->loop_profile = ch->cmd_profile;
    ch->next_profile_pending = 0;
  }

  if (ch->corr_rec_en) {
    int flags = dump_flags | (late ? 0x10 : 0) | (extra.opcode ? 0x20 : 0);
    corr_record(engine, channel, dump, flags, &extra);
  }
  return 0;
}

/* Status registers */

long long bbp_loop_status(bbp_engine *engine, int channel, const char *field) {
  const bbp_channel *ch = &engine->channels[channel];
  const bbp_lock_result *r = &ch->results[0];
  if (!strcmp(field, "cmd_status")) {
    return (long long)ch->cmd_pending | ((long long)(ch->cmd_pending ? ch->cmd_kind : 0) << 1) |
           ((long long)ch->cmd_last_op << 4) | ((long long)ch->cmd_last_result << 8) |
           ((long long)ch->loop_gen << 16) | ((long long)ch->loop_state << 20) |
           ((long long)ch->cmd_last_by_update << 22) | ((long long)ch->cmd_last_seq << 24);
  }
  if (!strcmp(field, "cmd_epoch")) return (long long)ch->cmd_last_epoch;
  if (!ch->started) return 0;
  if (!strcmp(field, "cn0")) return r->valid ? r->cn0 : 0;
  if (!strcmp(field, "lock")) {
    if (!r->valid) return 0;
    return (long long)r->phase_lock | ((long long)r->code_lock << 1) |
           ((long long)(r->slip_count != ch->slip_answered) << 2) | (1ll << 3);
  }
  if (!strcmp(field, "pli")) return r->valid ? r->pli : 0;
  if (!strcmp(field, "counts")) {
    return (ch->updates & 0xffff) | ((long long)(ch->late_updates & 0xff) << 16) |
           ((long long)(ch->slip_count & 0xff) << 24);
  }
  if (!strcmp(field, "time")) return r->valid ? r->boundary_time : 0;
  if (!strcmp(field, "sync_status")) {
    if (!r->valid) return 0;
    return (long long)r->bit_sync | ((long long)r->sym_lock << 1) |
           ((long long)r->bit_offset << 8) | ((long long)r->sym_offset << 16);
  }
  if (!strcmp(field, "sym_epoch")) return (long long)ch->sync.sym_epoch;
  if (!strcmp(field, "sym_index")) return (long long)ch->sync.sym_index;
  return -1;
}
