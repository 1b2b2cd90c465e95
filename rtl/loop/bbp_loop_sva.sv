// Loop engine checks

module bbp_loop_sva
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned QUEUE_DEPTH = 32,
    localparam int unsigned NUM_CH = NUM_SLICES * CH_PER_SLICE,
    localparam int unsigned CH_IDX_W = $clog2(NUM_CH),
    localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic         [NUM_SLICES-1:0]            dump_valid,
    input logic         [NUM_SLICES-1:0]            dump_ready,
    input logic         [   COUNT_W-1:0]            queue_count,
    input logic                                     queue_pop,
    input logic                                     queue_not_empty,
    input logic                                     shadow_valid,
    input logic                                     shadow_ready,
    input logic         [    CHAN_W-1:0]            shadow_channel,
    input shadow_kind_e                             shadow_kind,
    input logic         [     GEN_W-1:0]            shadow_gen,
    input logic         [     GEN_W-1:0]            engine_dump_gen,
    input logic                                     engine_dump_job,
    input logic                                     engine_late_now,
    input logic         [    NUM_CH-1:0][GEN_W-1:0] chan_gen,
    input logic                                     lock_valid,
    input logic                                     lock_ready,
    input logic                                     record_valid,
    input logic                                     record_ready,
    input logic                                     record_last,
    input logic                                     regs_ack,
    input logic                                     shadow_ovl_set,
    input logic                                     cboc_done,
    input logic         [           2:0]            cordic_index,
    input logic                                     index_busy,
    input logic                                     engine_shadow_step,
    input logic                                     round_restore,
    input logic         [   ROUND_W-1:0]            round_index,
    input logic                                     round_coast,
    input logic                                     issue_valid,
    input logic         [           2:0]            issue_op,
    input logic         [  CH_IDX_W-1:0]            issue_channel
);

  // Queue never overflows
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= COUNT_W'(QUEUE_DEPTH));

  a_accept_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|(dump_valid & dump_ready)) |-> (queue_count < COUNT_W'(QUEUE_DEPTH)));

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dump_ready));

  // Grants are registered, follow an offer and never repeat back to back
  a_grant_offered :
  assert property (@(posedge clk) disable iff (!rst_n) (dump_ready != '0) |-> ((dump_ready & ~$past(
      dump_valid
  )) == '0));

  a_grant_single :
  assert property (@(posedge clk) disable iff (!rst_n) (dump_ready != '0) |=> ((dump_ready & $past(
      dump_ready
  )) == '0));

  // A slice holds its offer until the grant, so every grant meets a valid dump
  a_grant_meets_offer :
  assert property (@(posedge clk) disable iff (!rst_n) (dump_ready & ~dump_valid) == '0);

  // Reset clears the registered grant and the shadow offer by the next cycle
  logic reset_before;

  always_ff @(posedge clk) begin
    reset_before <= !rst_n;
  end

  a_reset_clears_ready :
  assert property (@(posedge clk)
      (rst_n && reset_before) |-> ((dump_ready == '0) && !shadow_valid));

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_not_empty);

  // Stale generations never reach the shadow
  a_update_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
      (shadow_valid && (shadow_kind == SH_UPDATE)) |->
      (engine_dump_job && (shadow_gen == engine_dump_gen) &&
       (shadow_gen == chan_gen[shadow_channel])));

  // The scheduler never takes an update that is late by then
  a_shadow_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      (shadow_valid && shadow_ready && engine_dump_job) |-> !engine_late_now);

  a_stop_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
      (shadow_valid && (shadow_kind == SH_STOP)) |->
      (shadow_gen == chan_gen[shadow_channel]));

  // Handshakes hold
  a_lock_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (lock_valid && !lock_ready) |=> lock_valid);

  a_shadow_hold_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      (shadow_valid && !shadow_ready && (shadow_kind == SH_START)) |=> shadow_valid);

  a_record_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (record_valid && !(record_ready && record_last)) |=> record_valid);

  // Side results are ready before they are used
  a_cboc_during_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) cboc_done |-> (cordic_index == 3'd0));

  a_index_before_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) engine_shadow_step |-> !index_busy);

  a_index_on_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      (shadow_valid && shadow_ovl_set) |-> (shadow_kind == SH_UPDATE));

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ack |=> !regs_ack);

  // Queue at its depth
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_count == COUNT_W'(QUEUE_DEPTH));

  // Follow stops accepted by the scheduler until the restore that delivers them
  logic [NUM_CH-1:0] stop_in_flight;
  logic              restore_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_in_flight <= '0;
      restore_before <= 1'b0;
    end else begin
      restore_before <= round_restore;
      for (int channel = 0; channel < NUM_CH; channel++) begin
        if (round_restore && !restore_before && ROUND_W'(channel) == round_index) begin
          stop_in_flight[channel] <= 1'b0;
        end
      end
      if (shadow_valid && shadow_ready && shadow_kind == SH_STOP) begin
        stop_in_flight[shadow_channel[CH_IDX_W-1:0]] <= 1'b1;
      end
    end
  end

  // Places where a command write can land
  logic [4:0] landing;
  assign landing = {
    stop_in_flight[issue_channel],
    round_coast,
    round_restore && round_index == '0,
    queue_count >= COUNT_W'(2),
    round_restore && round_index == issue_channel[ROUND_W-1:0]
  };

  // Command writes by where they land
  c_start_own_restore :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_START && landing[0]);

  c_start_dump_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_START && landing[1]);

  c_start_block_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_START && landing[2]);

  c_start_coasted_round :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_START && landing[3]);

  c_start_stop_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_START && landing[4]);

  c_stop_own_restore :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_STOP && landing[0]);

  c_stop_dump_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_STOP && landing[1]);

  c_stop_block_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_STOP && landing[2]);

  c_stop_coasted_round :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_STOP && landing[3]);

  c_stop_stop_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_STOP && landing[4]);

  c_retune_own_restore :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_RETUNE && landing[0]);

  c_retune_dump_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_RETUNE && landing[1]);

  c_retune_block_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_RETUNE && landing[2]);

  c_retune_coasted_round :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_RETUNE && landing[3]);

  c_retune_stop_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_RETUNE && landing[4]);

  c_secondary_own_restore :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_SECONDARY && landing[0]);

  c_secondary_dump_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_SECONDARY && landing[1]);

  c_secondary_block_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_SECONDARY && landing[2]);

  c_secondary_coasted_round :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_SECONDARY && landing[3]);

  c_secondary_stop_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_SECONDARY && landing[4]);

  c_profile_own_restore :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_PROFILE && landing[0]);

  c_profile_dump_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_PROFILE && landing[1]);

  c_profile_block_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_PROFILE && landing[2]);

  c_profile_coasted_round :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_PROFILE && landing[3]);

  c_profile_stop_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_PROFILE && landing[4]);

endmodule

bind bbp_loop bbp_loop_sva #(
    .NUM_SLICES(NUM_SLICES)
) u_loop_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .dump_valid        (dump.valid),
    .dump_ready        (dump.ready),
    .queue_count       (u_queue.count),
    .queue_pop         (queue_pop),
    .queue_not_empty   (queue_not_empty),
    .shadow_valid      (shadow.valid),
    .shadow_ready      (shadow.ready),
    .shadow_channel    (shadow.channel),
    .shadow_kind       (shadow.entry.kind),
    .shadow_gen        (shadow.entry.gen),
    .engine_dump_gen   (u_engine.dump.gen),
    .engine_dump_job   (u_engine.job == JOB_DUMP),
    .engine_late_now   (u_engine.late_now),
    .chan_gen          (chan_gen),
    .lock_valid        (lock.valid),
    .lock_ready        (lock.ready),
    .record_valid      (records.valid[PROD_INDEX]),
    .record_ready      (records.ready[PROD_INDEX]),
    .record_last       (records.last[PROD_INDEX]),
    .regs_ack          (regs.ack),
    .shadow_ovl_set    (shadow.entry.ovl_set),
    .cboc_done         (u_engine.u_disc.cboc_done),
    .cordic_index      (u_engine.u_disc.cordic_index),
    .index_busy        (u_engine.u_command.u_index_div.busy),
    .engine_shadow_step(u_engine.state == E_SHADOW),
    .round_restore     (round.restore),
    .round_index       (round.round),
    .round_coast       (|round.coast),
    .issue_valid       (u_regs.issue_valid),
    .issue_op          (u_regs.command),
    .issue_channel     (u_regs.page_index)
);
