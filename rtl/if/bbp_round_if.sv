// Round control between the scheduler and the slices

interface bbp_round_if #(
    parameter int unsigned NUM_SLICES = 16
);
  import bbp_pkg::*;

  // Scheduler to slices
  logic                           restore;
  logic         [    ROUND_W-1:0] round;
  logic         [BLOCK_NUM_W-1:0] block;
  logic         [ NUM_SLICES-1:0] active;
  logic         [ NUM_SLICES-1:0] start;
  logic         [ NUM_SLICES-1:0] stop;
  logic         [ NUM_SLICES-1:0] coast;
  chan_cfg_t    [ NUM_SLICES-1:0] cfg;
  rep_profile_t [ NUM_SLICES-1:0] profile;
  shadow_t      [ NUM_SLICES-1:0] shadow;
  logic                           run;

  // Slices to scheduler
  logic         [ NUM_SLICES-1:0] ready;
  logic         [ NUM_SLICES-1:0] saved;

  modport sched(
      output restore,
      output round,
      output block,
      output active,
      output start,
      output stop,
      output coast,
      output cfg,
      output profile,
      output shadow,
      output run,
      input ready,
      input saved
  );

  modport slice(
      input restore,
      input round,
      input block,
      input active,
      input start,
      input stop,
      input coast,
      input cfg,
      input profile,
      input shadow,
      input run,
      output ready,
      output saved
  );

  modport monitor(
      input restore,
      input round,
      input block,
      input active,
      input start,
      input stop,
      input coast,
      input run,
      input ready,
      input saved
  );
endinterface
