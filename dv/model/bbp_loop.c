/* Bobr-BBP loop and lock engine model */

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

/* Scale a 16-bit discriminator value by a profile coefficient and shift. */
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
}

static uint64_t average(uint64_t avg, uint64_t sample, int k) {
  int64_t diff = (int64_t)sample - (int64_t)avg;
  return (uint64_t)((int64_t)avg + floor_shift(diff, k));
}

static void lock_update(bbp_engine *engine, bbp_channel *ch, const bbp_loop_profile *prof,
                        long long boundary_time, const bbp_lock_input *in) {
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

  ch->results[1] = ch->results[0];
  ch->results[0] = result;
  (void)engine;
}

/* Report a slip once, to the first query whose answer carries a new slip count. */
bbp_lock_result bbp_lock_query(bbp_engine *engine, int channel, long long time_index) {
  bbp_channel *ch = &engine->channels[channel];
  bbp_lock_result none;
  memset(&none, 0, sizeof(none));

  for (int k = 0; k < BBP_RESULTS_KEEP; k++) {
    if (ch->results[k].valid && ch->results[k].boundary_time <= time_index) {
      bbp_lock_result answer = ch->results[k];
      answer.slip = answer.slip_count != ch->slip_answered;
      ch->slip_answered = answer.slip_count;
      return answer;
    }
  }
  return none;
}

/* Shadow entries */

static void present(bbp_channel *ch, const bbp_shadow *entry) {
  ch->shadow = *entry;
  ch->shadow_valid = 1;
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
  ch->cmd_pending = 0;
  ch->cmd_last_op = BBP_CMD_START;
  ch->cmd_last_result = 1;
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

/* Estimate the block of the channel's next restore after a write at time_index. Block k is
 * replayed while block k + 1 is written, and round r restores about 472 samples of time after the
 * block starts, so a write early in block j still meets the restore of block j - 1. */
static long long next_restore_block(int channel, long long time_index) {
  long long block = time_index / 4092;
  long long position = time_index % 4092;
  return position < 472 * (channel % 8) ? block - 1 : block;
}

/* Stop a channel that the slices still run, going back to the stop block if the model has
 * already passed it. A snapshot taken since then becomes that of an inactive channel. */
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

int bbp_loop_command(bbp_engine *engine, int channel, long long time_index, int opcode,
                     int64_t fcw, int profile) {
  bbp_channel *ch = &engine->channels[channel];

  if (ch->cmd_pending) return -4;
  ch->cmd_last_op = opcode;
  if (opcode == BBP_CMD_SECONDARY) {
    ch->cmd_last_result = 3;
    return 3;
  }
  if (ch->loop_state == BBP_LOOP_STOPPED) {
    ch->cmd_last_result = 2;
    return 2;
  }

  /* Stop a channel that has not been updated yet at once */
  if (opcode == BBP_CMD_STOP && ch->loop_state == BBP_LOOP_STARTING) {
    bbp_shadow entry;
    memset(&entry, 0, sizeof(entry));
    entry.kind = BBP_SH_STOP;
    ch->loop_seq = (ch->loop_seq + 1) & 0xff;
    entry.seq = ch->loop_seq;
    entry.gen = ch->loop_gen;
    present(ch, &entry);
    ch->loop_state = BBP_LOOP_STOPPED;
    ch->start_pending = 0;
    if (ch->active) stop_running(engine, channel, next_restore_block(channel, time_index));
    ch->cmd_last_result = 1;
    return 1;
  }

  ch->cmd_pending = 1;
  ch->cmd_kind = opcode;
  ch->cmd_time = time_index;
  ch->cmd_fcw = wrap_signed(fcw, 48);
  ch->cmd_profile = profile & 7;
  return 0;
}

/* Correlation record */

static void corr_record(bbp_engine *engine, int channel, const bbp_dump *dump, int flags) {
  bbp_record *rec = (bbp_record *)calloc(1, sizeof(*rec));
  if (rec == NULL) return;
  rec->type = BBP_REC_CORR;
  rec->channel = channel;
  rec->beats = 5;
  bbp_record_put(rec, 0, 0, 8, BBP_REC_CORR);
  bbp_record_put(rec, 0, 8, 8, 5);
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
  bbp_engine_push_record(engine, rec);
}

/* Dump processing */

void bbp_loop_dump(bbp_engine *engine, int channel, const bbp_dump *dump) {
  bbp_channel *ch = &engine->channels[channel];
  int dump_flags = dump->flags & 0xf;

  /* Drop stale dumps */
  if (dump->gen != ch->loop_gen || ch->loop_state == BBP_LOOP_STOPPED) return;

  /* Record flagged dumps without an update */
  if (dump_flags & 0xe) {
    if (ch->corr_rec_en) corr_record(engine, channel, dump, dump_flags | 0x40);
    return;
  }

  const bbp_loop_profile *prof = &engine->loop_profiles[ch->loop_profile];

  /* Discriminators */
  uint64_t mag_p, mag_e, mag_l, mag_n;
  int phi_p, phi_unused;
  bbp_cordic(dump->sum_i[2], dump->sum_q[2], &mag_p, &phi_p);
  bbp_cordic(dump->sum_i[1], dump->sum_q[1], &mag_e, &phi_unused);
  bbp_cordic(dump->sum_i[3], dump->sum_q[3], &mag_l, &phi_unused);
  bbp_cordic(dump->sum_i[7], dump->sum_q[7], &mag_n, &phi_unused);

  int ph = prof->mode ? fold(phi_p) : phi_p;
  int dph_valid = ch->prev_valid;
  int dph = 0;
  if (dph_valid) {
    dph = (int)wrap_signed(phi_p - ch->prev_phi, 16);
    if (prof->mode) dph = fold(dph);
  }

  int e = 0;
  int64_t num = (int64_t)mag_e - (int64_t)mag_l;
  int64_t den = (int64_t)mag_e + (int64_t)mag_l;
  int64_t abs_num = num < 0 ? -num : num;
  if (den == 0) e = 0;
  else if (abs_num >= den) e = num < 0 ? -32767 : 32767;
  else e = (int)((num < 0 ? -1 : 1) * ((abs_num << 15) / den));

  /* Discard a late update but keep its lock update and record */
  int late = ch->late_next;
  ch->late_next = 0;
  ch->updates++;
  if (late) ch->late_updates++;
  int served = 0;
  if (!late) {
    served = ch->cmd_pending;
    int kind = served ? ch->cmd_kind : 0;
    ch->cmd_pending = 0;
    if (served) ch->cmd_last_result = 1;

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
      ch->stop_block = dump->boundary_time / 4092 + 1;
    } else {
      entry.kind = BBP_SH_UPDATE;
      entry.carr_fcw = fcw;
      bbp_code_rate(fcw, engine->fcw_if[ch->loop_band], ch->loop_band, ch->loop_div, dll, &entry);
      ch->loop_state = BBP_LOOP_RUNNING;
    }
    present(ch, &entry);

    ch->v = v_next;
    ch->w = w_next;
    ch->prev_phi = phi_p;
    ch->prev_valid = (kind != BBP_CMD_RETUNE);
    if (kind == BBP_CMD_PROFILE) ch->next_profile_pending = 1;
  }

  /* Pass the update to the lock engine with this update's profile */
  bbp_lock_input in;
  memset(&in, 0, sizeof(in));
  in.ph = ph;
  in.dph = dph;
  in.dph_valid = dph_valid;
  in.mag_p = mag_p;
  in.mag_n = mag_n;
  lock_update(engine, ch, prof, dump->boundary_time, &in);

  if (ch->next_profile_pending) {
    ch->loop_profile = ch->cmd_profile;
    ch->next_profile_pending = 0;
  }

  if (ch->corr_rec_en) {
    corr_record(engine, channel, dump, dump_flags | (late ? 0x10 : 0) | (served ? 0x20 : 0));
  }
}

/* Status registers */

long long bbp_loop_status(bbp_engine *engine, int channel, const char *field) {
  const bbp_channel *ch = &engine->channels[channel];
  const bbp_lock_result *r = &ch->results[0];
  if (!ch->started) return 0;
  if (!strcmp(field, "cmd_status")) {
    return (long long)ch->cmd_pending | ((long long)(ch->cmd_pending ? ch->cmd_kind : 0) << 1) |
           ((long long)ch->cmd_last_op << 4) | ((long long)ch->cmd_last_result << 8) |
           ((long long)ch->loop_gen << 16) | ((long long)ch->loop_state << 20);
  }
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
  return -1;
}
