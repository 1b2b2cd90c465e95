// Bobr-BBP reference model imports

`ifndef BBP_MODEL_DPI_SVH
`define BBP_MODEL_DPI_SVH

// Scenario
import "DPI-C" function chandle bbp_model_create(
  input longint seed,
  input int num_bands
);
import "DPI-C" function void bbp_model_destroy(input chandle model);
import "DPI-C" function int bbp_model_band_set(
  input chandle model,
  input int band,
  input string field,
  input real value
);
import "DPI-C" function int bbp_model_slot_codes(
  input chandle model,
  input int slot,
  input int pilot_len,
  input int data_len,
  input int ovl_pilot_len,
  input int ovl_data_len,
  input int ovl_data_base
);
import "DPI-C" function int bbp_model_slot_ovl_set(
  input chandle model,
  input int slot,
  input int bit_index,
  input int value
);
import "DPI-C" function int bbp_model_slot_ovl_get(
  input chandle model,
  input int slot,
  input int bit_index
);
import "DPI-C" function int unsigned bbp_model_code_word(
  input chandle model,
  input int slot,
  input int word
);
import "DPI-C" function int bbp_model_sat_add(
  input chandle model,
  input int band,
  input int slot,
  input int kind,
  input real cn0_dbhz
);
import "DPI-C" function int bbp_model_sat_set(
  input chandle model,
  input int sat,
  input string field,
  input real value
);
import "DPI-C" function int bbp_model_rf_next(input chandle model);
import "DPI-C" function longint bbp_model_rf_index(input chandle model);
import "DPI-C" function int bbp_model_time_map(
  input chandle model,
  input longint time_index,
  input longint gen_index
);

// Engine configuration
import "DPI-C" function int bbp_model_fe_set(
  input chandle model,
  input int band,
  input string field,
  input longint value
);
import "DPI-C" function int bbp_model_profile_set(
  input chandle model,
  input int profile,
  input string field,
  input longint value
);
import "DPI-C" function int bbp_model_loop_profile_set(
  input chandle model,
  input int profile,
  input string field,
  input longint value
);
import "DPI-C" function int bbp_model_channel_set(
  input chandle model,
  input int channel,
  input string field,
  input longint value
);
import "DPI-C" function int bbp_model_channel_start(
  input chandle model,
  input int channel,
  input longint time_index,
  input longint start_block,
  input int code_chip,
  input longint code_frac,
  input int ovl_index,
  input longint carr_fcw
);
import "DPI-C" function int bbp_model_command(
  input chandle model,
  input int channel,
  input longint time_index,
  input string kind,
  input longint value,
  input longint value2
);
import "DPI-C" function int bbp_model_meas_set(
  input chandle model,
  input string  field,
  input longint value
);
import "DPI-C" function longint bbp_model_fe_stat(
  input chandle model,
  input int band,
  input longint window,
  input string field
);
import "DPI-C" function int bbp_model_core_reset(
  input chandle model,
  input longint gen_index
);
import "DPI-C" function int bbp_model_run_to(
  input chandle model,
  input longint time_index
);

// Records
import "DPI-C" function int bbp_model_record_beat(
  input chandle model,
  input bit [127:0] beat
);
import "DPI-C" function int bbp_model_record_check(input chandle model);
import "DPI-C" function string bbp_model_diff(input chandle model);
import "DPI-C" function int bbp_model_expect_beat(
  input chandle model,
  input int rec_type,
  input int channel,
  input int beat,
  output bit [127:0] value
);
import "DPI-C" function int bbp_model_pending(
  input chandle model,
  input int rec_type,
  input int channel
);

// Dumps
import "DPI-C" function int bbp_model_dump_next(
  input chandle model,
  input int channel
);
import "DPI-C" function longint bbp_model_dump_get(
  input chandle model,
  input string field,
  input int corr
);

// Loop unit runs
import "DPI-C" function int bbp_model_loop_only(
  input chandle model,
  input int enable
);
import "DPI-C" function int bbp_model_loop_dump(
  input chandle model,
  input bit [511:0] sums,
  input int channel,
  input int gen,
  input int seq,
  input longint boundary_time,
  input longint epoch,
  input int ovl_index,
  input int flags
);
import "DPI-C" function longint bbp_model_shadow_get(
  input chandle model,
  input int channel,
  input string field
);
import "DPI-C" function int bbp_model_lock_query(
  input chandle model,
  input int channel,
  input longint time_index
);
import "DPI-C" function longint bbp_model_lock_field(
  input chandle model,
  input string  field
);

import "DPI-C" function int bbp_model_design_reports(
  input chandle model,
  input int enable
);
import "DPI-C" function int bbp_model_restore(
  input chandle model,
  input longint block
);
import "DPI-C" function int bbp_model_command_report(
  input chandle model,
  input int channel,
  input longint status,
  input longint epoch
);
import "DPI-C" function int bbp_model_ready(
  input chandle model,
  input int rec_type,
  input int channel,
  input longint sample_time
);
import "DPI-C" function int bbp_model_waiting(input chandle model);
import "DPI-C" function string bbp_model_error(input chandle model);

import "DPI-C" function longint bbp_model_status(
  input chandle model,
  input int channel,
  input string field
);

// Analytic correlator mode
import "DPI-C" function int bbp_model_analytic_set(
  input chandle model,
  input string field,
  input real value
);
import "DPI-C" function int bbp_model_analytic_run(input chandle model);
import "DPI-C" function int bbp_model_analytic_sum(
  input chandle model,
  input int corr,
  input int q
);
import "DPI-C" function real bbp_model_analytic_real(
  input chandle model,
  input int corr,
  input int q
);
import "DPI-C" function real bbp_model_envelope(
  input chandle model,
  input real delay_chips,
  input real mp_phase_cycles
);

// Acquisition truth
import "DPI-C" function real bbp_model_acq_code_phase(
  input chandle model,
  input int sat,
  input longint snap_index,
  input int snap_phase
);
import "DPI-C" function real bbp_model_acq_doppler(
  input chandle model,
  input int sat,
  input longint time_index,
  input longint center_word
);
import "DPI-C" function int bbp_model_acq_bin(input real offset_hz);
import "DPI-C" function int bbp_model_acq_dump(
  input chandle model,
  input int band,
  input longint first,
  input int count,
  input string path
);

`endif
