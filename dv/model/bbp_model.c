/* Bobr-BBP model API */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bbp_engine.h"
#include "bbp_model_internal.h"

#define MODEL(handle) ((bbp_model *)(handle))

/* Scenario */

void *bbp_model_create(long long seed, int num_bands) {
  if (num_bands < 1 || num_bands > BBP_MAX_BANDS) return NULL;
  bbp_model *model = (bbp_model *)calloc(1, sizeof(*model));
  if (model == NULL) return NULL;
  model->seed = (uint64_t)seed;
  model->num_bands = num_bands;
  bbp_gen_init(model);
  bbp_analytic_init(&model->analytic, model->seed);
  model->engine = bbp_engine_create(model);
  return model;
}

void bbp_model_destroy(void *handle) {
  bbp_model *model = MODEL(handle);
  if (model == NULL) return;
  bbp_engine_free(model->engine);
  bbp_gen_free(model);
  for (int s = 0; s < BBP_SLOTS; s++) free(model->slots[s]);
  free(model);
}

int bbp_model_band_set(void *handle, int band, const char *field, double value) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || band < 0 || band >= model->num_bands || field == NULL) return -1;
  bbp_gen_band *gb = &model->bands[band];

  if (!strcmp(field, "noise_rms")) gb->noise_rms = value;
  else if (!strcmp(field, "noise")) gb->noise_on = value != 0.0;
  else if (!strcmp(field, "if_hz")) gb->if_hz = value;
  else if (!strcmp(field, "cutoff_hz")) {
    gb->cutoff_hz = value;
    gb->fir_ready = 0;
  } else if (!strcmp(field, "jammer_hz")) gb->jammer_hz = value;
  else if (!strcmp(field, "jammer_amp")) gb->jammer_amp = value;
  else if (!strcmp(field, "jammer2_hz")) gb->jammer2_hz = value;
  else if (!strcmp(field, "jammer2_amp")) gb->jammer2_amp = value;
  else if (!strcmp(field, "pulse_first")) gb->pulse_first = (long long)value;
  else if (!strcmp(field, "pulse_period")) gb->pulse_period = (long long)value;
  else if (!strcmp(field, "pulse_width")) gb->pulse_width = (long long)value;
  else if (!strcmp(field, "pulse_amp")) gb->pulse_amp = value;
  else return -1;
  return 0;
}

int bbp_model_slot_codes(void *handle, int slot, int pilot_len, int data_len, int ovl_pilot_len,
                         int ovl_data_len, int ovl_data_base) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || slot < 0 || slot >= BBP_SLOTS) return -1;
  if (pilot_len < 0 || pilot_len > BBP_CODE_MAX) return -1;
  if (data_len < 0 || data_len > BBP_CODE_MAX) return -1;
  if (ovl_pilot_len < 0 || ovl_data_len < 0 || ovl_data_base < 0) return -1;
  if (ovl_pilot_len > BBP_OVL_MAX || ovl_data_base + ovl_data_len > BBP_OVL_MAX) return -1;

  bbp_slot *s = model->slots[slot];
  if (s == NULL) s = model->slots[slot] = (bbp_slot *)calloc(1, sizeof(*s));
  if (s == NULL) return -1;
  memset(s, 0, sizeof(*s));
  s->valid = 1;
  s->pilot_len = pilot_len;
  s->data_len = data_len;
  s->ovl_pilot_len = ovl_pilot_len;
  s->ovl_data_len = ovl_data_len;
  s->ovl_data_base = ovl_data_base;

  /* Seed every bit stream */
  bbp_rng rng;
  bbp_rng_seed(&rng, model->seed, 0x1000 + slot);
  for (int k = 0; k < pilot_len; k++) s->pilot[k] = bbp_rng_next(&rng) >> 63;
  for (int k = 0; k < data_len; k++) s->data[k] = bbp_rng_next(&rng) >> 63;
  for (int k = 0; k < ovl_pilot_len; k++) s->ovl[k] = bbp_rng_next(&rng) >> 63;
  for (int k = 0; k < ovl_data_len; k++) s->ovl[ovl_data_base + k] = bbp_rng_next(&rng) >> 63;
  return 0;
}

unsigned int bbp_model_code_word(void *handle, int slot, int word) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || slot < 0 || slot >= BBP_SLOTS) return 0;
  if (word < 0 || word >= BBP_SLOT_WORDS) return 0;
  const bbp_slot *s = model->slots[slot];
  if (s == NULL) return 0;

  const uint8_t *bits = NULL;
  int len = 0;
  int first = 0;
  if (word < BBP_DATA_BASE) {
    bits = s->pilot;
    len = s->pilot_len;
    first = (word - BBP_PILOT_BASE) * 32;
  } else if (word < BBP_OVL_BASE) {
    bits = s->data;
    len = s->data_len;
    first = (word - BBP_DATA_BASE) * 32;
  } else {
    bits = s->ovl;
    len = BBP_OVL_MAX;
    first = (word - BBP_OVL_BASE) * 32;
  }

  unsigned int value = 0;
  for (int k = 0; k < 32; k++) {
    if (first + k < len && bits[first + k]) value |= 1u << k;
  }
  return value;
}

int bbp_model_sat_add(void *handle, int band, int slot, int kind, double cn0_dbhz) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || band < 0 || band >= model->num_bands) return -1;
  if (slot < 0 || slot >= BBP_SLOTS || kind < BBP_SIG_BPSK1 || kind > BBP_SIG_L2CM) return -1;
  if (model->num_sats >= BBP_MAX_SATS) return -1;
  bbp_sat *sat = &model->sats[model->num_sats];
  bbp_gen_sat_defaults(sat, band, kind);
  sat->slot = slot;
  sat->cn0_dbhz = cn0_dbhz;
  return model->num_sats++;
}

int bbp_model_sat_set(void *handle, int index, const char *field, double value) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || index < 0 || index >= model->num_sats || field == NULL) return -1;
  bbp_sat *sat = &model->sats[index];

  if (!strcmp(field, "cn0_dbhz")) sat->cn0_dbhz = value;
  else if (!strcmp(field, "doppler_hz")) sat->doppler_hz = value;
  else if (!strcmp(field, "doppler_rate_hz_s")) sat->doppler_rate = value;
  else if (!strcmp(field, "code_phase_chips")) sat->code_phase = value;
  else if (!strcmp(field, "ovl_index")) sat->ovl_index = value;
  else if (!strcmp(field, "carrier_phase_cycles")) sat->carrier_phase = value;
  else if (!strcmp(field, "chip_div")) sat->chip_div = value;
  else if (!strcmp(field, "cboc_v")) sat->cboc_v = value;
  else if (!strcmp(field, "cboc_w")) sat->cboc_w = value;
  else if (!strcmp(field, "pilot_share")) sat->pilot_share = value;
  else if (!strcmp(field, "tm_mask")) sat->tm_mask = (uint64_t)value;
  else if (!strcmp(field, "tm_period")) sat->tm_period = (int)value;
  else if (!strcmp(field, "data_phase_cycles")) sat->data_phase = value;
  else if (!strcmp(field, "data_bits")) sat->data_bits = value != 0.0;
  else if (!strcmp(field, "symbol_epochs")) sat->symbol_epochs = (int)value;
  else if (!strcmp(field, "mp_amp")) sat->mp_amp = value;
  else if (!strcmp(field, "mp_delay_chips")) sat->mp_delay = value;
  else if (!strcmp(field, "mp_phase_cycles")) sat->mp_phase = value;
  else return -1;

  if (sat->chip_div <= 0.0 || sat->pilot_share < 0.0 || sat->pilot_share > 1.0) return -1;
  return 0;
}

int bbp_model_rf_next(void *handle) {
  bbp_model *model = MODEL(handle);
  if (model == NULL) return 0;
  int packed = 0;

  for (int b = 0; b < model->num_bands; b++) {
    int i = 0, q = 0;
    bbp_gen_sample(model, b, model->rf_cursor, &i, &q);
    packed |= (((i & 0xf) << 4) | (q & 0xf)) << (8 * b);
  }
  model->rf_cursor++;
  return packed;
}

long long bbp_model_rf_index(void *handle) {
  bbp_model *model = MODEL(handle);
  return model ? model->rf_cursor : -1;
}

int bbp_model_time_map(void *handle, long long time_index, long long gen_index) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || model->map_count >= 64 || time_index < 0 || gen_index < 0) return -1;
  if (model->map_count > 0) {
    int last = model->map_count - 1;
    if (time_index < model->map_time[last] || gen_index < model->map_gen[last]) return -1;
  }
  if (model->engine && time_index < bbp_engine_fe_time(model->engine)) return -2;
  model->map_time[model->map_count] = time_index;
  model->map_gen[model->map_count] = gen_index;
  model->map_count++;
  return 0;
}

/* Engine configuration */

int bbp_model_fe_set(void *handle, int band, const char *field, long long value) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || band < 0 || band >= model->num_bands || field == NULL) return -1;
  return bbp_engine_fe_set(model->engine, band, field, value);
}

int bbp_model_profile_set(void *handle, int profile, const char *field, long long value) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || profile < 0 || profile >= BBP_REP_PROFILES || field == NULL) return -1;
  return bbp_engine_profile_set(model->engine, profile, field, value);
}

int bbp_model_loop_profile_set(void *handle, int profile, const char *field, long long value) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || profile < 0 || profile >= BBP_LOOP_PROFILES || field == NULL) return -1;
  return bbp_engine_loop_profile_set(model->engine, profile, field, value);
}

int bbp_model_channel_set(void *handle, int channel, const char *field, long long value) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || channel < 0 || channel >= BBP_CHANNELS || field == NULL) return -1;
  return bbp_engine_channel_set(model->engine, channel, field, value);
}

int bbp_model_channel_start(void *handle, int channel, long long time_index, long long start_block,
                            int code_chip, long long code_frac, int ovl_index, long long carr_fcw) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || channel < 0 || channel >= BBP_CHANNELS) return -1;
  return bbp_engine_start(model->engine, channel, time_index, start_block, code_chip, code_frac,
                          ovl_index, carr_fcw);
}

int bbp_model_command(void *handle, int channel, long long time_index, const char *kind,
                      long long value, long long value2) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || channel < 0 || channel >= BBP_CHANNELS || kind == NULL) return -1;
  return bbp_engine_command(model->engine, channel, time_index, kind, value, value2);
}

int bbp_model_meas_set(void *handle, const char *field, long long value) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || field == NULL) return -1;
  return bbp_engine_meas_set(model->engine, field, value);
}

int bbp_model_core_reset(void *handle, long long gen_index) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || gen_index < 0) return -1;
  bbp_engine_free(model->engine);
  model->engine = bbp_engine_create(model);
  if (model->engine == NULL) return -1;
  model->engine->design_reports = model->design_reports;
  model->map_count = 0;
  model->observed_beats = 0;
  return bbp_model_time_map(model, 0, gen_index);
}

int bbp_model_run_to(void *handle, long long time_index) {
  bbp_model *model = MODEL(handle);
  if (model == NULL) return -1;
  return bbp_engine_run_to(model->engine, time_index);
}

/* Records */

int bbp_model_record_beat(void *handle, const uint32_t *beat) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || beat == NULL) return -1;
  if (model->observed_beats >= BBP_REC_MAX_BEATS) return -1;
  memcpy(model->observed[model->observed_beats], beat, 4 * sizeof(uint32_t));
  return ++model->observed_beats;
}

static void print_beat(char *out, size_t size, const uint32_t *beat) {
  snprintf(out, size, "%08x_%08x_%08x_%08x", beat[3], beat[2], beat[1], beat[0]);
}

int bbp_model_record_check(void *handle) {
  bbp_model *model = MODEL(handle);
  if (model == NULL) return -1;
  model->diff[0] = '\0';

  int beats = model->observed_beats;
  model->observed_beats = 0;
  if (beats == 0) {
    snprintf(model->diff, sizeof(model->diff), "no beats collected");
    return -1;
  }

  int type = model->observed[0][0] & 0xff;
  int length = (model->observed[0][0] >> 8) & 0xff;
  int channel = (model->observed[0][0] >> 16) & 0xff;
  uint64_t time_bits = ((uint64_t)model->observed[0][3] << 32) | model->observed[0][2];
  long long sample_time = (long long)time_bits;

  /* Learn a record's command */
  if (type == BBP_REC_CORR && length == 6 && beats >= 6 && channel < BBP_CHANNELS) {
    int gen = (int)((model->observed[5][0] >> 8) & 15);
    int opcode = (int)((model->observed[5][0] >> 24) & 7);
    bbp_loop_decision(model->engine, channel, gen, model->observed[0][1], opcode);
  }
  if (bbp_engine_prepare(model->engine, type, channel, sample_time) < 0) {
    snprintf(model->diff, sizeof(model->diff), "model could not run to sample time %lld",
             sample_time);
    return -1;
  }
  bbp_record *expected = bbp_engine_take(model->engine, type, channel);
  if (expected == NULL) {
    snprintf(model->diff, sizeof(model->diff),
             "type %d channel %d length %d: no record of this type and channel expected", type,
             channel, length);
    return -1;
  }

  /* Compare beat by beat */
  size_t used = 0;
  int mismatches = 0;
  int total = beats > expected->beats ? beats : expected->beats;
  for (int k = 0; k < total; k++) {
    char seen[40] = "-", want[40] = "-";
    int differ = 1;
    if (k < beats) print_beat(seen, sizeof(seen), model->observed[k]);
    if (k < expected->beats) print_beat(want, sizeof(want), expected->data[k]);
    if (k < beats && k < expected->beats) {
      differ = memcmp(model->observed[k], expected->data[k], 4 * sizeof(uint32_t)) != 0;
    }
    if (differ) {
      mismatches++;
      if (used < sizeof(model->diff) - 120) {
        used += (size_t)snprintf(model->diff + used, sizeof(model->diff) - used,
                                 "type %d ch %d beat %d: seen %s expected %s\n", type, channel, k,
                                 seen, want);
      }
    }
  }
  free(expected);
  return mismatches == 0 ? 1 : 0;
}

const char *bbp_model_diff(void *handle) {
  bbp_model *model = MODEL(handle);
  return model ? model->diff : "no model";
}

int bbp_model_expect_beat(void *handle, int rec_type, int channel, int beat, uint32_t *value) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || value == NULL) return -1;
  const bbp_record *expected = bbp_engine_peek(model->engine, rec_type, channel);
  if (expected == NULL || beat < 0 || beat >= expected->beats) return -1;
  memcpy(value, expected->data[beat], 4 * sizeof(uint32_t));
  return expected->beats;
}

int bbp_model_pending(void *handle, int rec_type, int channel) {
  bbp_model *model = MODEL(handle);
  if (model == NULL) return -1;
  return bbp_engine_pending(model->engine, rec_type, channel);
}

/* Dumps */

int bbp_model_dump_next(void *handle, int channel) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || channel < 0 || channel >= BBP_CHANNELS) return -1;
  return bbp_engine_dump_next(model->engine, channel);
}

long long bbp_model_dump_get(void *handle, const char *field, int corr) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || field == NULL) return -1;
  return bbp_engine_dump_get(model->engine, field, corr);
}

/* Design reports */

int bbp_model_design_reports(void *handle, int enable) {
  bbp_model *model = MODEL(handle);
  if (model == NULL) return -1;
  model->design_reports = enable != 0;
  model->engine->design_reports = model->design_reports;
  return 0;
}

int bbp_model_restore(void *handle, long long block) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || block < 0) return -1;
  if (block > model->engine->restore_block) model->engine->restore_block = block;
  return 0;
}

/* Loop unit runs */

int bbp_model_loop_only(void *handle, int enable) {
  bbp_model *model = MODEL(handle);
  if (model == NULL) return -1;
  model->engine->loop_only = enable != 0;
  return 0;
}

int bbp_model_loop_dump(void *handle, const uint32_t *sums, int channel, int gen, int seq,
                        long long boundary_time, long long epoch, int ovl_index, int flags) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || sums == NULL || channel < 0 || channel >= BBP_CHANNELS) return -1;
  if (boundary_time < model->engine->time) return -2;
  if (bbp_engine_run_to(model->engine, boundary_time) < 0) return -1;

  bbp_dump dump;
  memset(&dump, 0, sizeof(dump));
  dump.channel = channel;
  dump.gen = gen & 15;
  dump.seq = seq & 0xff;
  dump.boundary_time = boundary_time;
  dump.epoch = epoch & 0xffffffffll;
  dump.ovl_index = ovl_index & 0x7ff;
  dump.flags = flags & 15;
  for (int k = 0; k < BBP_NUM_CORR; k++) {
    dump.sum_q[k] = (int32_t)sums[2 * k];
    dump.sum_i[k] = (int32_t)sums[2 * k + 1];
  }
  bbp_loop_dump(model->engine, channel, &dump);
  return 0;
}

long long bbp_model_shadow_get(void *handle, int channel, const char *field) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || field == NULL || channel < 0 || channel >= BBP_CHANNELS) return -1;
  const bbp_channel *ch = &model->engine->channels[channel];
  const bbp_shadow *e = &ch->shadow;
  if (!strcmp(field, "valid")) return ch->shadow_valid;
  if (!strcmp(field, "kind")) return e->kind;
  if (!strcmp(field, "seq")) return e->seq;
  if (!strcmp(field, "gen")) return e->gen;
  if (!strcmp(field, "start_block")) return e->start_block;
  if (!strcmp(field, "code_chip")) return e->code_chip;
  if (!strcmp(field, "code_frac")) return (long long)e->code_frac;
  if (!strcmp(field, "ovl_index")) return e->ovl_index;
  if (!strcmp(field, "carr_fcw")) return e->carr_fcw;
  if (!strcmp(field, "code_rate_int")) return (long long)e->rate_int;
  if (!strcmp(field, "code_rate_rem")) return e->rate_rem;
  if (!strcmp(field, "code_block_int")) return (long long)e->block_int;
  if (!strcmp(field, "code_block_rem")) return e->block_rem;
  return -1;
}

int bbp_model_lock_query(void *handle, int channel, long long time_index) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || channel < 0 || channel >= BBP_CHANNELS) return -1;
  /* Search the kept results
   * A direct query is made at once. */
  model->engine->lock_answer = bbp_lock_query(model->engine, channel, time_index, BBP_RESULTS_DESIGN);
  return model->engine->lock_answer.valid;
}

long long bbp_model_lock_field(void *handle, const char *field) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || field == NULL) return -1;
  const bbp_lock_result *r = &model->engine->lock_answer;
  if (!strcmp(field, "cn0")) return r->cn0;
  if (!strcmp(field, "pli")) return r->pli;
  if (!strcmp(field, "phase_lock")) return r->phase_lock;
  if (!strcmp(field, "code_lock")) return r->code_lock;
  if (!strcmp(field, "bit_sync")) return r->bit_sync;
  if (!strcmp(field, "bit_offset")) return r->bit_offset;
  if (!strcmp(field, "sym_lock")) return r->sym_lock;
  if (!strcmp(field, "sym_offset")) return r->sym_offset;
  if (!strcmp(field, "slip")) return r->slip;
  if (!strcmp(field, "slip_count")) return r->slip_count;
  if (!strcmp(field, "boundary_time")) return r->boundary_time;
  return -1;
}

/* Front-end statistics */

long long bbp_model_fe_stat(void *handle, int band, long long window, const char *field) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || band < 0 || band >= model->num_bands || field == NULL) return -1;
  long long value = -1;
  if (bbp_engine_fe_stat(model->engine, band, window, field, &value) < 0) return -1;
  return value;
}

/* Channel status registers */

long long bbp_model_status(void *handle, int channel, const char *field) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || field == NULL || channel < 0 || channel >= BBP_CHANNELS) return -1;
  if (!strcmp(field, "stop_open")) return bbp_loop_stop_open(model->engine, channel);
  if (!strcmp(field, "stop_unseen")) return bbp_loop_stop_unseen(model->engine, channel);
  if (!strcmp(field, "unreported")) return model->engine->channels[channel].made_count;
  bbp_engine_settle(model->engine, channel);
  return bbp_loop_status(model->engine, channel, field);
}

/* Command timing */

int bbp_model_command_report(void *handle, int channel, long long status, long long epoch) {
  bbp_model *model = MODEL(handle);
  if (model == NULL || channel < 0 || channel >= BBP_CHANNELS) return -1;
  return bbp_loop_report(model->engine, channel, status, epoch);
}

int bbp_model_ready(void *handle, int rec_type, int channel, long long sample_time) {
  bbp_model *model = MODEL(handle);
  if (model == NULL) return -1;
  if (bbp_engine_prepare(model->engine, rec_type, channel, sample_time) < 0) return -1;
  return bbp_engine_pending(model->engine, rec_type, channel) > 0;
}

int bbp_model_waiting(void *handle) {
  bbp_model *model = MODEL(handle);
  if (model == NULL) return -1;
  return bbp_engine_waiting(model->engine);
}

const char *bbp_model_error(void *handle) {
  bbp_model *model = MODEL(handle);
  if (model == NULL) return "no model";
  strncpy(model->error_copy, model->engine->error, sizeof(model->error_copy) - 1);
  model->error_copy[sizeof(model->error_copy) - 1] = '\0';
  model->engine->error[0] = '\0';
  return model->error_copy;
}
