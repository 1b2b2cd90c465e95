// Lock engine

module bbp_lock
  import bbp_pkg::*;
  import bbp_lock_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16
) (
    input logic              clk,
    input logic              rst_n,
          bbp_regbus_if.unit regs,
          bbp_lock_if.lock   lock,
          bbp_lockq_if.lock  query
);

  localparam int unsigned NUM_CH = NUM_SLICES * CH_PER_SLICE;
  localparam int unsigned CH_IDX_W = $clog2(NUM_CH);

  // Update pipeline
  logic                       accept;
  lock_state_e                state;
  logic        [CH_IDX_W-1:0] channel;
  logic                       pair_we;
  lock_pair_t                 pair_wdata;

  bbp_lock_est_if estimate ();

  // Settings and results store
  sync_cfg_t                       cfg;
  logic        [  NUM_CH-1:0]      bit_en;
  logic        [  NUM_CH-1:0]      sym_en;
  logic                            query_read;
  lock_tally_t                     status;
  logic        [  NUM_CH-1:0]      started;
  logic        [  NUM_CH-1:0][7:0] reported_slips;
  logic                            status_read;
  logic        [CH_IDX_W-1:0]      status_channel;

  // Sequence updates and keep the channel state
  bbp_lock_update #(
      .NUM_SLICES(NUM_SLICES)
  ) u_update (
      .clk       (clk),
      .rst_n     (rst_n),
      .lock      (lock),
      .accept    (accept),
      .state     (state),
      .channel   (channel),
      .cfg       (cfg),
      .bit_en    (bit_en),
      .sym_en    (sym_en),
      .estimate  (estimate),
      .pair_we   (pair_we),
      .pair_wdata(pair_wdata)
  );

  // Estimate C/N0 and decide the lock flags
  bbp_lock_detect u_detect (
      .clk           (clk),
      .accept        (accept),
      .state         (state),
      .phase         (lock.phase),
      .dphase        (lock.dphase),
      .dphase_valid  (lock.dphase_valid),
      .mag_prompt    (lock.mag_prompt),
      .mag_noise     (lock.mag_noise),
      .avg_shift     (lock.avg_shift),
      .cn0_offset    (lock.cn0_offset),
      .cn0_threshold (lock.cn0_threshold),
      .pli_threshold (lock.pli_threshold),
      .slip_threshold(lock.slip_threshold),
      .estimate      (estimate)
  );

  // Store the results and answer queries
  bbp_lock_query #(
      .NUM_SLICES(NUM_SLICES)
  ) u_query (
      .clk           (clk),
      .rst_n         (rst_n),
      .query         (query),
      .pair_we       (pair_we),
      .pair_waddr    (channel),
      .pair_wdata    (pair_wdata),
      .clear         (state == L_CLEAR),
      .status_read   (status_read),
      .status_channel(status_channel),
      .query_read    (query_read),
      .status        (status),
      .started       (started),
      .reported_slips(reported_slips)
  );

  // Pass drained blocks on behind the updates
  bbp_lock_done u_done (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept       (accept),
      .state        (state),
      .drained_valid(lock.done_valid),
      .drained_block(lock.done_block),
      .done_valid   (query.done_valid),
      .done_block   (query.done_block)
  );

  // Serve the status and synchronization registers
  bbp_lock_regs #(
      .NUM_SLICES(NUM_SLICES)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs          (regs),
      .update_accept (accept),
      .update_channel(CH_IDX_W'(lock.channel)),
      .cfg           (cfg),
      .bit_en        (bit_en),
      .sym_en        (sym_en),
      .query_read    (query_read),
      .status        (status),
      .started       (started),
      .reported_slips(reported_slips),
      .status_read   (status_read),
      .status_channel(status_channel)
  );

endmodule
