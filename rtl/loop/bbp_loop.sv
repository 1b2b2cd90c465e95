// Loop engine

module bbp_loop
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned PROD_INDEX = 0,
    parameter int unsigned NUM_PROD   = 3
) (
    input  logic                  clk,
    input  logic                  rst_n,
           bbp_regbus_if.unit     regs,
           bbp_dump_if.loop       dump,
           bbp_shadow_if.loop     shadow,
           bbp_round_if.monitor   round,
           bbp_lock_if.loop       lock,
           bbp_record_if.producer records,
    output logic                  irq_cmd_done,
    output logic                  irq_loop_late
);

  localparam int unsigned NUM_CH = NUM_SLICES * CH_PER_SLICE;

  if (PROD_INDEX >= NUM_PROD) begin : g_bad_producer
    $error("bbp_loop: PROD_INDEX must be below NUM_PROD");
  end

  localparam int unsigned QUEUE_DEPTH = 32;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned ARG_ADDR_W = $clog2(NUM_CH) + 4;

  loop_profile_t [LOOP_PROFILES-1:0]            profile;
  logic          [    MAX_BANDS-1:0][FCW_W-1:0] fcw_if;
  logic          [       NUM_CH-1:0][GEN_W-1:0] chan_gen;
  logic          [       NUM_CH-1:0][      1:0] chan_state;
  logic          [       NUM_CH-1:0]            chan_pending;
  logic          [       NUM_CH-1:0][      2:0] chan_op;
  logic          [       NUM_CH-1:0]            chan_rec_en;
  logic                                         imm_valid;
  logic          [       CHAN_W-1:0]            imm_channel;

  bbp_loop_event_if #(.NUM_SLICES(NUM_SLICES)) events ();

  logic                                   arg_req;
  logic      [ ARG_ADDR_W-1:0]            arg_addr;
  logic      [ REG_DATA_W-1:0]            arg_rdata;

  logic                                   count_update;
  logic                                   count_stale;
  logic                                   count_late;
  logic                                   record_busy;
  logic                                   cycles_valid;
  logic      [           15:0]            cycles;

  logic                                   queue_pop;
  logic                                   queue_not_empty;
  // Leave the inflight flag open, because only the formal harness of the queue reads it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   queue_inflight;
  /* verilator lint_on UNUSEDSIGNAL */
  dump_t                                  queue_dump;
  logic      [      TAG_W-1:0]            queue_tag;
  logic      [    COUNT_W-1:0]            queue_count;
  logic      [    COUNT_W-1:0]            queue_peak;

  logic                                   record_push;
  logic      [            7:0]            record_flags;
  logic      [     CHAN_W-1:0]            record_channel;
  logic      [    EPOCH_W-1:0]            record_epoch;
  logic      [     TIME_W-1:0]            record_time;
  corr_sum_t [   NUM_CORR-1:0]            record_sums;
  logic      [      SEQ_W-1:0]            record_entry_seq;
  logic      [      GEN_W-1:0]            record_gen;
  logic      [      SEQ_W-1:0]            record_dump_seq;
  logic      [            2:0]            record_cmd_op;
  logic      [            1:0]            record_cmd_result;
  logic      [      OVL_W-1:0]            record_ovl_index;
  corr_sum_t                              record_cboc;

  logic                                   engine_idle;

  // Round monitor
  logic                                   restore_q;
  logic                                   restore_edge;
  logic      [     ROUNDS-1:0][TAG_W-1:0] restore_count;
  logic      [     ROUNDS-1:0][TAG_W-1:0] restore_count_now;
  logic      [     ROUNDS-1:0]            snapshot;
  logic                                   block_valid;
  logic      [BLOCK_NUM_W-1:0]            block_plus_two;

  // Count restores per round
  assign restore_edge = round.restore && !restore_q;

  always_comb begin
    restore_count_now = restore_count;
    if (restore_edge) begin
      restore_count_now[round.round] = restore_count[round.round] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restore_q <= 1'b0;
      restore_count <= '0;
      snapshot <= '0;
      block_valid <= 1'b0;
      block_plus_two <= '0;
    end else begin
      restore_q <= round.restore;
      restore_count <= restore_count_now;
      // Mark the round in its snapshot. The scheduler holds shadow.ready low only in a snapshot
      // (and in the cycle after reset) and raises the restore of the same round right after it.
      for (int r = 0; r < ROUNDS; r++) begin
        snapshot[r] <= !shadow.ready && (round.round == ROUND_W'(r));
      end
      if (restore_edge) begin
        block_valid <= 1'b1;
        block_plus_two <= round.block + BLOCK_NUM_W'(2);
      end
    end
  end

  // Compare dump boundaries in 24 bits, enough for dumps within 2,048 blocks
  localparam int unsigned DONE_BOUND_W = 24;

  logic                                    entry_open;
  logic                                    entry_finished;
  logic [NUM_SLICES-1:0][DONE_BOUND_W-1:0] dump_boundary;

  // Count entries as the engine finishes them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_open <= 1'b0;
    end else begin
      entry_open <= queue_pop || (entry_open && !engine_idle);
    end
  end

  assign entry_finished = entry_open && engine_idle;

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      dump_boundary[s] = dump.dump[s].boundary_time[DONE_BOUND_W-1:0];
    end
  end

  // Publish drained blocks in dump order
  bbp_loop_done #(
      .NUM_SLICES(NUM_SLICES),
      .BOUND_W   (DONE_BOUND_W)
  ) u_done (
      .clk          (clk),
      .rst_n        (rst_n),
      .dump_valid   (dump.valid),
      .dump_ready   (dump.ready),
      .dump_boundary(dump_boundary),
      .block        (round.block),
      .finished     (entry_finished),
      .done_valid   (lock.done_valid),
      .done_block   (lock.done_block)
  );

  // Decode the registers and commands
  bbp_loop_regs #(
      .NUM_SLICES(NUM_SLICES)
  ) u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .regs        (regs),
      .profile     (profile),
      .fcw_if      (fcw_if),
      .chan_gen    (chan_gen),
      .chan_state  (chan_state),
      .chan_pending(chan_pending),
      .chan_op     (chan_op),
      .chan_rec_en (chan_rec_en),
      .imm_valid   (imm_valid),
      .imm_channel (imm_channel),
      .events      (events),
      .arg_req     (arg_req),
      .arg_addr    (arg_addr),
      .arg_rdata   (arg_rdata),
      .count_update(count_update),
      .count_stale (count_stale),
      .count_late  (count_late),

      .cycles_valid(cycles_valid),
      .cycles      (cycles),
      .queue_peak  (6'(queue_peak)),
      .irq_cmd_done(irq_cmd_done)
  );

  // Queue the dumps
  bbp_loop_queue #(
      .NUM_SLICES(NUM_SLICES),
      .DEPTH     (QUEUE_DEPTH),
      .TAG_W     (TAG_W)
  ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .dump         (dump),
      .restore_count(restore_count),
      .pop          (queue_pop),
      .head_dump    (queue_dump),
      .head_tag     (queue_tag),
      .not_empty    (queue_not_empty),
      .inflight     (queue_inflight),
      .count        (queue_count),
      .peak         (queue_peak)
  );

  // Run the loop updates
  bbp_loop_engine #(
      .NUM_SLICES(NUM_SLICES),
      .TAG_W     (TAG_W)
  ) u_engine (
      .clk                (clk),
      .rst_n              (rst_n),
      .queue_not_empty    (queue_not_empty),
      .queue_pop          (queue_pop),
      .queue_dump         (queue_dump),
      .queue_tag          (queue_tag),
      .restore_count      (restore_count),
      .restore_count_now  (restore_count_now),
      .snapshot           (snapshot),
      .block_valid        (block_valid),
      .block_plus_two     (block_plus_two),
      .profile            (profile),
      .fcw_if             (fcw_if),
      .chan_gen           (chan_gen),
      .chan_state         (chan_state),
      .chan_pending       (chan_pending),
      .chan_op            (chan_op),
      .chan_rec_en        (chan_rec_en),
      .imm_valid          (imm_valid),
      .imm_channel        (imm_channel),
      .events             (events),
      .arg_req            (arg_req),
      .arg_addr           (arg_addr),
      .arg_rdata          (arg_rdata),
      .shadow_valid       (shadow.valid),
      .shadow_channel     (shadow.channel),
      .shadow_entry       (shadow.entry),
      .shadow_ready       (shadow.ready),
      .lock_valid         (lock.valid),
      .lock_ready         (lock.ready),
      .lock_clear         (lock.clear),
      .lock_channel       (lock.channel),
      .lock_time          (lock.boundary_time),
      .lock_phase         (lock.phase),
      .lock_dphase        (lock.dphase),
      .lock_dphase_valid  (lock.dphase_valid),
      .lock_mag_prompt    (lock.mag_prompt),
      .lock_mag_noise     (lock.mag_noise),
      .lock_late          (lock.late),
      .lock_avg_shift     (lock.avg_shift),
      .lock_cn0_offset    (lock.cn0_offset),
      .lock_cn0_threshold (lock.cn0_threshold),
      .lock_pli_threshold (lock.pli_threshold),
      .lock_slip_threshold(lock.slip_threshold),
      .lock_epoch         (lock.epoch),
      .lock_ovl_index     (lock.ovl_index),
      .lock_sign_p        (lock.sign_p),
      .lock_sign_dp       (lock.sign_dp),
      .record_busy        (record_busy),
      .record_push        (record_push),
      .record_flags       (record_flags),
      .record_channel     (record_channel),
      .record_epoch       (record_epoch),
      .record_time        (record_time),
      .record_sums        (record_sums),
      .record_entry_seq   (record_entry_seq),
      .record_gen         (record_gen),
      .record_dump_seq    (record_dump_seq),
      .record_cmd_op      (record_cmd_op),
      .record_cmd_result  (record_cmd_result),
      .record_ovl_index   (record_ovl_index),
      .record_cboc        (record_cboc),
      .count_update       (count_update),
      .count_stale        (count_stale),
      .count_late         (count_late),
      .cycles_valid       (cycles_valid),
      .cycles             (cycles),
      .idle               (engine_idle),
      .irq_loop_late      (irq_loop_late)
  );

  // Buffer the correlation records
  bbp_loop_record #(
      .PROD_INDEX(PROD_INDEX)
  ) u_record (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (record_push),
      .flags        (record_flags),
      .channel      (record_channel),
      .epoch        (record_epoch),
      .boundary_time(record_time),
      .sums         (record_sums),
      .entry_seq    (record_entry_seq),
      .gen          (record_gen),
      .dump_seq     (record_dump_seq),
      .cmd_op       (record_cmd_op),
      .cmd_result   (record_cmd_result),
      .ovl_index    (record_ovl_index),
      .cboc         (record_cboc),
      .busy         (record_busy),
      .records      (records)
  );

endmodule
