/* Bobr-BBP reference model API */

#ifndef BBP_MODEL_H
#define BBP_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Every function that returns int gives a negative value for a bad handle, index or field name.
 * Handles are opaque (chandle on the SystemVerilog side). A 128-bit beat is four 32-bit words,
 * word 0 holding bits 31:0, which is how DPI passes bit [127:0]. */

/* Signal kinds for bbp_model_sat_add */
enum bbp_signal_kind {
  BBP_SIG_BPSK1 = 0, /* 1.023 Mcps code with 50 bps data, C/A-like */
  BBP_SIG_BPSK10 = 1, /* 10.23 Mcps data and pilot in quadrature, L5/E5a-like */
  BBP_SIG_BOC11 = 2, /* BOC(1,1) pilot and data */
  BBP_SIG_CBOC = 3, /* V*BOC(1,1) +/- W*BOC(6,1), E1-like */
  BBP_SIG_TMBOC = 4, /* time-multiplexed pilot, BOC(1,1) data, L1C-like */
  BBP_SIG_L2CM = 5 /* CM at 511.5 kcps with CL chips interleaved */
};

/* Record types, as in the record header */
enum bbp_record_type {
  BBP_REC_CORR = 1,
  BBP_REC_MEAS_HEADER = 2,
  BBP_REC_MEAS_CHANNEL = 3,
  BBP_REC_ACQ_RESULT = 4,
  BBP_REC_ACQ_SURFACE = 5
};

/* Correlator order in dumps and records */
enum bbp_corr_index {
  BBP_CORR_VE = 0,
  BBP_CORR_E = 1,
  BBP_CORR_P = 2,
  BBP_CORR_L = 3,
  BBP_CORR_VL = 4,
  BBP_CORR_DP = 5,
  BBP_CORR_B61 = 6,
  BBP_CORR_N = 7
};

/* Scenario */

/* Create a model whose every random stream derives from seed. */
void *bbp_model_create(long long seed, int num_bands);

/* Free a model. */
void bbp_model_destroy(void *model);

/* Set a generator parameter of a band: noise_rms (LSB per component, also the reference for
 * C/N0), noise (0 leaves the noise out), if_hz, cutoff_hz (0 for no band-limiting filter),
 * jammer_hz, jammer_amp (LSB), jammer2_hz, jammer2_amp (a second tone), pulse_first,
 * pulse_period, pulse_width (samples), pulse_amp (LSB rms). Set the scenario before the first
 * sample is generated. */
int bbp_model_band_set(void *model, int band, const char *field, double value);

/* Fill a code slot with random codes of the given lengths, drawn from the seed and the slot. The
 * data overlay starts at bit ovl_data_base of the overlay area, and the generator reads each
 * overlay at its own length. */
int bbp_model_slot_codes(void *model, int slot, int pilot_len, int data_len, int ovl_pilot_len,
                         int ovl_data_len, int ovl_data_base);

/* Overwrite or read one bit of a slot's overlay area (0 to 2047), for example to store a known
 * secondary code. Call it after bbp_model_slot_codes and before the slot is loaded or its first
 * sample is generated. */
int bbp_model_slot_ovl_set(void *model, int slot, int bit, int value);
int bbp_model_slot_ovl_get(void *model, int slot, int bit);

/* Return code store word (0 to 1023) of a slot, laid out as the code store holds it. */
unsigned int bbp_model_code_word(void *model, int slot, int word);

/* Add a satellite on a band using the codes of a slot. Returns the satellite index. */
int bbp_model_sat_add(void *model, int band, int slot, int kind, double cn0_dbhz);

/* Set a satellite parameter: cn0_dbhz, doppler_hz, doppler_rate_hz_s, code_phase_chips (received
 * pilot chip at generator sample 0), ovl_index (pilot overlay bit at generator sample 0, where
 * the data overlay bit is ovl_index modulo the data overlay length),
 * carrier_phase_cycles, chip_div (D), cboc_v, cboc_w, pilot_share, tm_mask, tm_period,
 * data_phase_cycles, data_bits (0 or 1), symbol_epochs (primary periods per data symbol), mp_amp,
 * mp_delay_chips, mp_phase_cycles. */
int bbp_model_sat_set(void *model, int sat, const char *field, double value);

/* Generate the next RF sample on every band. Bits 8b+7:8b+4 hold rf_i and 8b+3:8b hold rf_q of
 * band b. */
int bbp_model_rf_next(void *model);

/* Return the generator index of the sample that the next bbp_model_rf_next call gives. */
long long bbp_model_rf_index(void *model);

/* Declare that time-base sample time_index is generator sample gen_index. Call it once for time
 * zero and again after every discontinuity, with nondecreasing arguments, before any record past
 * time_index is checked. Returns -2 if the front end has already run past time_index. */
int bbp_model_time_map(void *model, long long time_index, long long gen_index);

/* Engine configuration */

/* Set a front-end register field of a band: enable, dc_shift, t1, t2, t3, blank_thresh,
 * blank_hold, window_log2, or whole band_ctrl, band_thresh, band_blank, band_agc_ctrl,
 * notch0_ctrl, notch0_zero, notch1_ctrl and notch1_zero words, or fcw_if (the band's FCW_IF loop
 * register). */
int bbp_model_fe_set(void *model, int band, const char *field, long long value);

/* Set a replica profile field, named as in rep_profile_t (early_late_mode, early_late_neg,
 * prompt_mode, prompt_neg, data_mode, data_neg, tm_mask, tm_period, cboc_v, cboc_w, tap_early,
 * tap_prompt, tap_late, tap_very_late). */
int bbp_model_profile_set(void *model, int profile, const char *field, long long value);

/* Set a loop profile field by its register field name in lower case (mode, c_pll_p, s_pll_p,
 * cn0_shift and so on). */
int bbp_model_loop_profile_set(void *model, int profile, const char *field, long long value);

/* Set a channel configuration field, named as in chan_cfg_t (band, slot, code_len, data_en,
 * ovl_pilot_len, ovl_data_len, ovl_data_base, code_div, rep_profile, loop_profile, int_periods,
 * corr_rec_en), late_next (1 makes the channel's next update late, as when the scheduler has
 * already restored its round), or a synchronization setting of the lock engine (bit_en,
 * bit_source, sym_en, sym_source, sym_length, sync_pattern, bit_window, bit_min, bit_margin,
 * sym_window, sym_min, sym_margin). The ARG_OVERLAY values of a secondary-index command are taken
 * from ovl_pilot_len and int_periods. */
int bbp_model_channel_set(void *model, int channel, const char *field, long long value);

/* Start a channel by command written at time_index. Returns 0, -2 if the model has already run
 * past time_index or the start block, -3 if the start is refused (D is 0, band 3, or start_block
 * less than the block of the latest restore given by bbp_model_restore plus 2) and -4 if a command
 * is pending. */
int bbp_model_channel_start(void *model, int channel, long long time_index, long long start_block,
                            int code_chip, long long code_frac, int ovl_index, long long carr_fcw);

/* Issue another channel command written at time_index: stop, retune (value is the carrier FCW),
 * profile (value is the loop profile), secondary (value is the epoch count, value2 the index), or
 * tell the model that the scheduler coasts the channel over block value (kind coast, before any
 * record of that block is checked).
 * Kind stopped tells the model that the scheduler asserted stop for the channel at
 * the restore of block value, as a monitor of the round interface sees it. Kind updated tells it
 * that the design has passed the update of the channel's dump with boundary time value to the
 * lock engine, as a monitor of the lock interface sees it. Every update is reported in boundary
 * order, and bbp_model_error reports one that the model made but the design skipped, one that
 * the design reported but the model did not make, and a report out of order.
 * Returns 0 if it is pending, 1 if done at once, 2 if rejected, -2 if the model has already run
 * past time_index and -4 if a command is pending. With design reports on (see
 * bbp_model_design_reports), the model takes a dump that gives a full update only once the design
 * has reported it, its record is checked or a measurement set needs it, so that every dump
 * reported before a command write is taken before the command and every later one is open to it.
 * Without them it takes each dump as late as the slice allows. Which update serves a pending
 * command is the design's choice, read from the correlation record of each update (or from
 * bbp_model_command_report), and the model applies the command at that update. A stop served by the update of a dump in block k stops the channel at
 * block k + 1. A stop served at once to a started channel stops it at the block that the round
 * monitor reports (see bbp_model_status field stop_open), and the start block itself means that
 * the start was cancelled. A choice outside the window of the command timing table, a
 * monitored stop that disagrees with the served one, and a command that the design served with a
 * dump the model had already taken, are reported by bbp_model_error. A channel
 * whose update waits for that choice holds back the measurement sets that need it (see
 * bbp_model_waiting). */
int bbp_model_command(void *model, int channel, long long time_index, const char *kind,
                      long long value, long long value2);

/* Let the model take full updates only as the design reports them (1), for runs against the
 * design. The setting survives bbp_model_core_reset. */
int bbp_model_design_reports(void *model, int enable);

/* Tell the model the block of the latest restore that the round monitor saw since the last core
 * reset. It decides which start blocks the loop engine refuses. */
int bbp_model_restore(void *model, long long block);

/* Tell the model the CMD_STATUS and CMD_EPOCH that a channel shows once its command has
 * completed, for channels without correlation records and for a stop that met a starting channel
 * whose first dump the design may already have taken. */
int bbp_model_command_report(void *model, int channel, long long status, long long epoch);

/* Run the model as a check of a record of this type, channel and sample time would, and return 1
 * if the expected record is there, 0 if it is not (yet). */
int bbp_model_ready(void *model, int rec_type, int channel, long long sample_time);

/* Return the number of channels whose next update waits for the design's command choice. */
int bbp_model_waiting(void *model);

/* Return the command timing errors found since the last call, one a line, and clear them. */
const char *bbp_model_error(void *model);

/* Set a measurement parameter: period_ms, offset_blocks, offset_sample, enable_time (the time
 * index of the next MEAS_CTRL write) and enable (1 arms at enable_time, 0 stops arming). */
int bbp_model_meas_set(void *model, const char *field, long long value);

/* Follow a core reset: clear the engine as the reset clears the block (channels stopped,
 * generation 0, time base 0, registers at their reset values, queued records dropped) and map
 * time index 0 to generator sample gen_index. The generator keeps its codes, satellites and
 * cursor. */
int bbp_model_core_reset(void *model, long long gen_index);

/* Return a statistic of AGC window number window (0 is the first complete window after a core
 * reset) of a band: power, hist0 to hist3, or blanked (BAND_BLANKED at the window's last sample).
 * The front end runs as far as needed. Returns -1 if the window is no longer kept. */
long long bbp_model_fe_stat(void *model, int band, long long window, const char *field);

/* Run every channel up to time_index, queueing the records it produces. Record checks run the
 * model as far as they need, so call this only for times whose coasts the model already knows,
 * for example three blocks behind the time base. */
int bbp_model_run_to(void *model, long long time_index);

/* Records */

/* Append one beat of an observed record. Returns the number of beats collected. */
int bbp_model_record_beat(void *model, const uint32_t *beat);

/* Compare the collected record with the next expected record of its type and channel, running the
 * model forward as far as needed. Returns 1 on a match, 0 on a mismatch and -1 if no record of
 * that type and channel is expected. The collected beats are cleared. */
int bbp_model_record_check(void *model);

/* Return the printable difference of the last check. */
const char *bbp_model_diff(void *model);

/* Copy beat number beat of the next expected record of a type and channel into value without
 * consuming it. Only records queued so far are seen (bbp_model_run_to queues more). Returns the
 * record length in beats, or -1. */
int bbp_model_expect_beat(void *model, int rec_type, int channel, int beat, uint32_t *value);

/* Return how many expected records of a type and channel are queued. */
int bbp_model_pending(void *model, int rec_type, int channel);

/* Dumps */

/* Take the next dump of a channel into the current dump. Returns 1, or 0 if none is queued. */
int bbp_model_dump_next(void *model, int channel);

/* Return a field of the current dump: boundary_time, epoch, ovl_index, seq, gen, flags, sum_i,
 * sum_q (corr selects the correlator for the sums). */
long long bbp_model_dump_get(void *model, const char *field, int corr);

/* Loop unit runs */

/* Let the engine time jump without processing samples (1), for runs that feed dumps directly. */
int bbp_model_loop_only(void *model, int enable);

/* Feed one dump to the loop model as the slices would deliver it. sums holds the eight sums as
 * dump_t packs them (correlator k in bits 64k+63:64k, I above Q). flags uses the correlation
 * record order: bit 0 start, 1 overrun, 2 discontinuity, 3 late_code. Returns 0. */
int bbp_model_loop_dump(void *model, const uint32_t *sums, int channel, int gen, int seq,
                        long long boundary_time, long long epoch, int ovl_index, int flags);

/* Return a field of the shadow entry now presented for a channel: valid, kind, seq, gen,
 * start_block, code_chip, code_frac, ovl_index, carr_fcw, code_rate_int, code_rate_rem,
 * code_block_int, code_block_rem. */
long long bbp_model_shadow_get(void *model, int channel, const char *field);

/* Query the lock state of a channel at a latch time, as the measurement unit does (this clears a
 * reported slip flag). Returns 1 if a result qualifies, else 0. */
int bbp_model_lock_query(void *model, int channel, long long time_index);

/* Return a field of the last lock query: cn0, pli, phase_lock, code_lock, bit_sync, bit_offset,
 * sym_lock, sym_offset, slip, slip_count, boundary_time. */
long long bbp_model_lock_field(void *model, const char *field);

/* Return the expected value of a channel register once the updates and commands given to the
 * model so far have been processed: cmd_status (CMD_STATUS), cmd_epoch (CMD_EPOCH), cn0, lock,
 * pli, counts, time, sync_status, sym_epoch and sym_index (the lock engine's CN0, LOCK, PLI,
 * COUNTS, BOUNDARY_LO/HI, SYNC_STATUS, SYM_EPOCH and SYM_INDEX), or stop_open, the start block
 * of a started channel whose stop was served at once and whose stop block is not known yet
 * (-1 if none), or stop_unseen, the block at which a stop served by an update stops the channel
 * while the round monitor has not shown it yet (-1 if none), or unreported, the updates the
 * model made that the design has not reported yet. The lock registers of a channel not started
 * since reset read 0. */
long long bbp_model_status(void *model, int channel, const char *field);

/* Analytic correlator mode */

/* Set an analytic parameter: kind, cn0_dbhz, samples, noise_rms, phase_cycles, freq_hz,
 * code_chips, mp_amp, mp_delay_chips, mp_phase_cycles, cboc_v, cboc_w, pilot_share, alpha,
 * spacing_chips, very_spacing_chips, cutoff_hz, noise (0 or 1), data_bits (1 draws a data symbol
 * per run, on the data prompt or, for BPSK(1) and L2C CM, on every correlator), scale, seed. */
int bbp_model_analytic_set(void *model, const char *field, double value);

/* Compute one set of eight complex correlator sums with fresh noise. */
int bbp_model_analytic_run(void *model);

/* Return a correlator sum of the last run, rounded to an integer (q selects the Q part). */
int bbp_model_analytic_sum(void *model, int corr, int q);

/* Return a correlator value of the last run without rounding or noise. */
double bbp_model_analytic_real(void *model, int corr, int q);

/* Return the floating-point code multipath error in chips for one reflection of the configured
 * amplitude at delay_chips and phase mp_phase_cycles. */
double bbp_model_envelope(void *model, double delay_chips, double mp_phase_cycles);

/* Acquisition truth */

/* Return the code phase that a search of a snapshot should report, from the generator: the
 * position of the next pilot primary epoch of satellite sat, in samples at 4.096 Msps from the
 * snapshot start at time index snap_index with resampler phase snap_phase, modulo 16,384. The
 * peak itself is expected about half a sample earlier. Returns -1 for a bad satellite. */
double bbp_model_acq_code_phase(void *model, int sat, long long snap_index, int snap_phase);

/* Return the carrier of satellite sat at time_index in Hz from the acquisition mixer frequency
 * given by the CENTER word. */
double bbp_model_acq_doppler(void *model, int sat, long long time_index, long long center_word);

/* Return the Doppler bin nearest a frequency offset in Hz. */
int bbp_model_acq_bin(double offset_hz);

/* Write count front-end output samples of a band from time index first to a file, as signed byte
 * pairs (I, Q), running the front end as far as needed. Returns count, or -1 if a sample is no
 * longer held or the file cannot be written. */
int bbp_model_acq_dump(void *model, int band, long long first, int count, const char *path);

#ifdef __cplusplus
}
#endif

#endif
