// Tracking slice checker

module bbp_slice_sva
  import bbp_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   restore,
    input logic                   run,
    input logic                   ready,
    input logic                   saved,
    input logic                   take_sample,
    input logic [BLOCK_POS_W-1:0] pos,
    input logic                   last,
    input logic                   runs,
    input logic                   coast,
    input logic                   latch_hit,
    input logic                   integrated,
    input logic                   late,
    input logic                   snap_push,
    input logic                   code_req,
    input logic                   code_gnt,
    input logic [CODE_ADDR_W-1:0] code_addr,
    input logic                   window_live,
    input logic                   priming,
    input logic                   index_step,
    input logic                   index_set,
    input logic [      OVL_W-1:0] index_now,
    input logic [      OVL_W-1:0] data_index_now,
    input logic                   data_wait,
    input logic [      OVL_W-1:0] data_base,
    input logic [            1:0] overlay_used,
    input logic [      OVL_W-1:0] window_pilot_ovl,
    input logic [      OVL_W-1:0] window_data_ovl,
    input logic                   set_pending,
    input logic [            1:0] set_pilot_valid,
    input logic [            1:0] set_data_valid,
    input logic                   code_step,
    input logic                   carry_held,
    input logic                   carry_exact,
    input logic                   code_rollover,
    input logic                   secondary_rollover,
    input logic                   dump_boundary,
    input logic [BLOCK_POS_W-1:0] step_pos
);

  logic [BLOCK_POS_W:0] next_pos;
  logic [BLOCK_POS_W:0] integrated_count;
  logic [          1:0] snap_count;
  logic                 in_round;
  logic                 streamed;

  // Track the round
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_pos <= '0;
      integrated_count <= '0;
      snap_count <= '0;
      in_round <= 1'b0;
      streamed <= 1'b0;
    end else begin
      if (restore && !in_round) begin
        in_round <= 1'b1;
        next_pos <= '0;
        integrated_count <= '0;
        snap_count <= '0;
        streamed <= 1'b0;
      end
      if (saved) begin
        in_round <= 1'b0;
      end
      if (take_sample) begin
        next_pos <= next_pos + 1'b1;
        streamed <= 1'b1;
      end
      if (integrated) begin
        integrated_count <= integrated_count + 1'b1;
      end
      if (snap_push) begin
        snap_count <= snap_count + 1'b1;
      end
    end
  end

  // Check sample order
  a_pos_order :
  assert property (@(posedge clk) disable iff (!rst_n) take_sample |-> pos == next_pos[BLOCK_POS_W-1:0]);

  a_last_pos :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_sample && last |-> pos == BLOCK_POS_W'(BLOCK_SAMPLES - 1));

  // Check every sample is integrated once
  a_integrate_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    saved && runs && streamed |-> integrated_count == (BLOCK_POS_W + 1)'(BLOCK_SAMPLES));

  a_integrate_none :
  assert property (@(posedge clk) disable iff (!rst_n)
    saved && (!runs || coast) |-> integrated_count == '0);

  // Check one snapshot per latched round
  a_snapshot_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    saved |-> snap_count == (latch_hit ? 2'd1 : 2'd0));

  // Check code words are never late
  a_code_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) !late);

  // Check the held remainder carry
  a_rem_carry :
  assert property (@(posedge clk) disable iff (!rst_n) code_step |-> carry_held == carry_exact);

  // Check code requests hold until granted
  a_code_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    code_req && !code_gnt |=> code_req && $stable(
      code_addr
  ));

  // Check the round control pulses
  a_saved_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) saved |=> !saved);

  a_ready_until_run :
  assert property (@(posedge clk) disable iff (!rst_n) ready && !run |=> ready);

  a_saved_after_run :
  assert property (@(posedge clk) disable iff (!rst_n) saved |-> in_round);

  // Check the overlay window follows the indices
  a_overlay_window_tracks :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_live |-> window_pilot_ovl == index_now &&
      (data_wait || window_data_ovl == OVL_W'(data_index_now + data_base)));

  a_index_set_prepared :
  assert property (@(posedge clk) disable iff (!rst_n)
    index_step && index_set |-> set_pending &&
      (!overlay_used[0] || &set_pilot_valid) && (!overlay_used[1] || &set_data_valid));

  // Cover index sets, rollovers and a coasted latch
  c_index_set_stream :
  cover property (@(posedge clk) disable iff (!rst_n) index_step && index_set && !priming);

  c_index_set_priming :
  cover property (@(posedge clk) disable iff (!rst_n) index_step && index_set && priming);

  c_rollover_secondary_dump :
  cover property (@(posedge clk) disable iff (!rst_n)
    code_rollover && secondary_rollover && dump_boundary);

  c_rollover_secondary_dump_block :
  cover property (@(posedge clk) disable iff (!rst_n)
    code_rollover && secondary_rollover && dump_boundary && step_pos == '0);

  c_coast_latch :
  cover property (@(posedge clk) disable iff (!rst_n) saved && coast && runs && latch_hit);

endmodule

bind bbp_slice bbp_slice_sva u_slice_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .restore           (round.restore),
    .run               (round.run),
    .ready             (ready_q),
    .saved             (saved_q),
    .take_sample       (take_sample),
    .pos               (stream_pos),
    .last              (stream_last),
    .runs              (runs_q),
    .coast             (coast_q),
    .latch_hit         (latch_hit),
    .integrated        (u_corr.c3_valid),
    .late              (u_rep.s1_late),
    .snap_push         (u_output.snap_push),
    .code_req          (code.req[SLICE_INDEX]),
    .code_gnt          (code.gnt[SLICE_INDEX]),
    .code_addr         (code.addr[SLICE_INDEX]),
    .window_live       (fetch_en),
    .priming           (replay_mode),
    .index_step        (u_rep.step && u_rep.epoch_step),
    .index_set         (u_rep.index_set),
    .index_now         (u_rep.state.ovl_index),
    .data_index_now    (u_rep.data_ovl_index),
    .data_wait         (u_rep.u_fetch.data_wait),
    .data_base         (u_rep.cfg.ovl_data_base),
    .overlay_used      (u_rep.u_fetch.need_ovl),
    .window_pilot_ovl  (u_rep.u_fetch.ovl_idx[0][0]),
    .window_data_ovl   (u_rep.u_fetch.ovl_idx[1][0]),
    .set_pending       (u_rep.u_fetch.set_pending),
    .set_pilot_valid   (u_rep.u_fetch.set_valid[0]),
    .set_data_valid    (u_rep.u_fetch.set_valid[1]),
    .code_step         (u_rep.step),
    .carry_held        (u_rep.rem_carry_q),
    .carry_exact       (u_rep.rem_sum >= {1'b0, u_rep.divisor}),
    .code_rollover     (u_rep.step && u_rep.epoch_step),
    .secondary_rollover(!u_rep.ovl_off && u_rep.state.ovl_index == u_rep.ovl_last),
    .dump_boundary     (u_rep.state_next.boundary),
    .step_pos          (u_rep.step_pos)
);
