// Estimator exchange inside the lock engine

interface bbp_lock_est_if;
  import bbp_pkg::*;
  import bbp_lock_pkg::*;

  // channel state read for the update
  lock_avg_t             loaded;
  logic                  loaded_valid;
  logic                  was_locked;

  // averages and decisions of the update
  lock_avg_t             average;
  logic      [CN0_W-1:0] cn0;
  logic      [PLI_W-1:0] pli;
  logic                  phase_lock;
  logic                  code_lock;
  logic                  slip_now;

  modport update(
      output loaded,
      output loaded_valid,
      output was_locked,
      input average,
      input cn0,
      input pli,
      input phase_lock,
      input code_lock,
      input slip_now
  );

  modport detect(
      input loaded,
      input loaded_valid,
      input was_locked,
      output average,
      output cn0,
      output pli,
      output phase_lock,
      output code_lock,
      output slip_now
  );
endinterface
