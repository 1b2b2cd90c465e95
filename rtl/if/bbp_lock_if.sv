// Loop updates to the lock engine

interface bbp_lock_if;
  import bbp_pkg::*;

  // Update or clear handshake
  logic                           valid;
  logic                           ready;
  logic                           clear;
  // Builds with fewer than 16 slices leave the upper channel bits unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [      CHAN_W-1:0] channel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      TIME_W-1:0] boundary_time;
  logic signed [LOOP_PHASE_W-1:0] phase;
  logic signed [LOOP_PHASE_W-1:0] dphase;
  logic                           dphase_valid;
  logic        [  LOOP_MAG_W-1:0] mag_prompt;
  logic        [  LOOP_MAG_W-1:0] mag_noise;
  logic                           late;

  // Synchronization inputs
  logic        [     EPOCH_W-1:0] epoch;
  logic        [       OVL_W-1:0] ovl_index;
  logic                           sign_p;
  logic                           sign_dp;

  // Profile lock settings
  logic        [             3:0] avg_shift;
  logic signed [       CN0_W-1:0] cn0_offset;
  logic        [       CN0_W-1:0] cn0_threshold;
  logic        [       PLI_W-1:0] pli_threshold;
  logic        [LOOP_PHASE_W-1:0] slip_threshold;

  // Every dump with its boundary in a block up to done_block has been passed on.
  logic                           done_valid;
  logic        [ BLOCK_NUM_W-1:0] done_block;

  modport loop(
      output valid,
      input ready,
      output clear,
      output channel,
      output boundary_time,
      output phase,
      output dphase,
      output dphase_valid,
      output mag_prompt,
      output mag_noise,
      output late,
      output epoch,
      output ovl_index,
      output sign_p,
      output sign_dp,
      output avg_shift,
      output cn0_offset,
      output cn0_threshold,
      output pli_threshold,
      output slip_threshold,
      output done_valid,
      output done_block
  );

  modport lock(
      input valid,
      output ready,
      input clear,
      input channel,
      input boundary_time,
      input phase,
      input dphase,
      input dphase_valid,
      input mag_prompt,
      input mag_noise,
      input late,
      input epoch,
      input ovl_index,
      input sign_p,
      input sign_dp,
      input avg_shift,
      input cn0_offset,
      input cn0_threshold,
      input pli_threshold,
      input slip_threshold,
      input done_valid,
      input done_block
  );
endinterface
