// Acquisition engine checks

module bbp_acq_sva #(
    parameter int unsigned FFT_PATHS = 2,
    parameter int unsigned POS_W     = 14
) (
    input logic             clk,
    input logic             rst_n,
    input logic             regs_req,
    input logic             regs_ack,
    input logic             record_valid,
    input logic             record_ready,
    input logic             record_last,
    input logic [    127:0] record_data,
    input logic             result_valid,
    input logic             surface_valid,
    input logic             surface_start,
    input logic             code_req,
    input logic             code_gnt,
    input logic [     15:0] code_addr,
    input logic             fft_in_valid,
    input logic [POS_W-1:0] fft_in_position,
    input logic [      1:0] mode,
    input logic             frame_active,
    input logic             copy_valid,
    input logic             capture_cmd,
    input logic             capturing,
    input logic             snapshot_held,
    input logic             arm,
    input logic [      2:0] blocks_written,
    input logic             capture_pending,
    input logic             capture_sample,
    input logic             queue_full,
    input logic [      2:0] queue_level,
    input logic             irq_acq_done
);

  localparam int unsigned FRAME = 1 << (POS_W + 1 - FFT_PATHS);
  localparam int unsigned BLOCKS = 5;
  localparam logic [1:0] MODE_CAPTURE = 2'd1;
  localparam logic [1:0] MODE_SEARCH = 2'd3;

  logic was_capturing;
  logic was_held;
  logic was_frame_active;
  logic [2:0] was_blocks_written;
  logic capture_launch;
  logic [2:0] new_written;
  logic [2:0] new_launched;

  // Register bus answers one cycle after each request
  a_ack_follows_req :
  assert property (@(posedge clk) disable iff (!rst_n) regs_req |=> regs_ack);
  a_no_spurious_ack :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ack |-> $past(regs_req));

  // Record beats stay presented until taken, and a record is never abandoned
  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && !(record_ready && record_last) |=> record_valid);
  a_record_stable :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid && !record_ready |=> $stable(
      record_data
  ));

  // Surface records and the result record never meet, and a bin's surface starts only when idle
  a_records_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(result_valid && surface_valid));
  a_surface_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      surface_start |-> !surface_valid && !frame_active);

  // Code requests hold their address until granted
  a_code_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_req && !code_gnt |=> code_req && $stable(
      code_addr
  ));

  // FFT frames start at slot 0 and advance one slot a cycle
  a_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n) fft_in_valid && !$past(
      fft_in_valid
  ) |-> fft_in_position == '0);
  a_frame_step :
  assert property (@(posedge clk) disable iff (!rst_n) fft_in_valid && $past(
      fft_in_valid
  ) |-> fft_in_position == (($past(
      fft_in_position
  ) == POS_W'(FRAME - 1)) ? '0 : $past(
      fft_in_position
  ) + 1'b1));

  // Copies into the spectrum store never meet search reads
  a_copy_not_during_search :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_valid |-> !(frame_active && (mode == MODE_SEARCH)));

  // Count the blocks of the new snapshot written and launched since its capture started
  assign capture_launch = frame_active && !was_frame_active && (mode == MODE_CAPTURE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      was_capturing <= 1'b0;
      was_held <= 1'b0;
      was_frame_active <= 1'b0;
      was_blocks_written <= '0;
      new_written <= '0;
      new_launched <= '0;
    end else begin
      was_capturing <= capturing;
      was_held <= snapshot_held;
      was_frame_active <= frame_active;
      was_blocks_written <= blocks_written;
      if (capturing && !was_capturing) begin
        new_written  <= '0;
        new_launched <= '0;
      end else begin
        if (blocks_written == was_blocks_written + 3'd1) new_written <= new_written + 3'd1;
        if (capture_launch) new_launched <= new_launched + 3'd1;
      end
    end
  end

  // A capture transforms only blocks it has written, keeps arm until all five are written and
  // holds the snapshot only after transforming all five
  a_capture_launch_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_launch |-> new_launched < new_written);
  a_capture_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      capturing && was_capturing && (new_written < 3'(BLOCKS)) |-> arm);
  a_snapshot_launched :
  assert property (@(posedge clk) disable iff (!rst_n)
      snapshot_held && !was_held |-> new_launched == 3'(BLOCKS));

  // An accepted capture starts in the next cycle, also when a queued search was picked as it came
  a_capture_taken :
  assert property (@(posedge clk) disable iff (!rst_n) capture_cmd |=> capturing);

  // A packed capture word is written before the next resampled sample arrives
  a_capture_word_free :
  assert property (@(posedge clk) disable iff (!rst_n) capture_pending |-> !capture_sample);

  // Queue level stays within its depth
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_level <= 3'd4);
  a_queue_full :
  assert property (@(posedge clk) disable iff (!rst_n) queue_full == (queue_level == 3'd4));

  // Done interrupt is a single-cycle pulse
  a_irq_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) irq_acq_done |=> !irq_acq_done);

  // Every search finishes
  c_search_done :
  cover property (@(posedge clk) irq_acq_done);

endmodule

bind bbp_acq bbp_acq_sva #(
    .FFT_PATHS(FFT_PATHS)
) u_acq_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .regs_req       (regs.req),
    .regs_ack       (regs.ack),
    .record_valid   (records.valid[PROD_INDEX]),
    .record_ready   (records.ready[PROD_INDEX]),
    .record_last    (records.last[PROD_INDEX]),
    .record_data    (records.data[PROD_INDEX]),
    .result_valid   (result_valid),
    .surface_valid  (surface_valid),
    .surface_start  (surface_start),
    .code_req       (code.req[REQ_INDEX]),
    .code_gnt       (code.gnt[REQ_INDEX]),
    .code_addr      (code.addr[REQ_INDEX]),
    .fft_in_valid   (fft_in_tag[0]),
    .fft_in_position(fft_in_position),
    .mode           (mode),
    .frame_active   (frame_active),
    .copy_valid     (copy_valid),
    .capture_cmd    (capture_cmd),
    .capturing      (capturing),
    .snapshot_held  (snapshot_held),
    .arm            (arm),
    .blocks_written (blocks_written),
    .capture_pending(u_capture.pending),
    .capture_sample (front_valid),
    .queue_full     (queue_full),
    .queue_level    (queue_level),
    .irq_acq_done   (irq_acq_done)
);
