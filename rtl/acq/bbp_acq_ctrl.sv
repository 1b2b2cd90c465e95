// Acquisition sequencer and search queue

module bbp_acq_ctrl
  import bbp_pkg::*;
#(
    parameter  int unsigned PATHS       = 2,
    localparam int unsigned POS_W       = 14,
    localparam int unsigned VALUE_W     = 32,
    localparam int unsigned SUM_W       = 48,
    localparam int unsigned BLOCKS      = 5,
    localparam int unsigned QUEUE_DEPTH = 4
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // Commands
    input  logic                      capture_cmd,
    input  logic                      search_push,
    input  logic        [ SLOT_W-1:0] search_slot,
    input  logic                      search_boc,
    input  logic                      search_short,
    input  logic signed [        7:0] search_first_bin,
    input  logic        [        6:0] search_bins,
    input  logic                      search_surface,
    output logic                      queue_full,
    output logic        [        2:0] queue_level,
    output logic                      capturing,
    output logic                      snapshot_held,
    output logic                      searching,
    // Frame sequencing
    input  logic                      fft_ready,
    input  logic                      fft_frame_out,
    output logic        [        1:0] mode,
    output logic        [  POS_W-1:0] position,
    output logic                      frame_active,
    output logic                      frame_first,
    output logic                      frame_last,
    output logic        [        2:0] frame_block,
    output logic signed [        7:0] frame_bin,
    output logic        [        3:0] frame_shift,
    // Capture, replica and copies
    output logic                      arm,
    output logic                      capture_restart,
    input  logic        [        2:0] blocks_written,
    input  logic                      copy_done,
    input  logic        [        3:0] copy_exponent,
    output logic        [        2:0] copy_block,
    output logic                      fetch_start,
    input  logic                      fetch_done,
    output logic        [ SLOT_W-1:0] slot,
    output logic                      boc,
    output logic                      short_code,
    output logic                      flip,
    output logic        [  POS_W-1:0] flip_below,
    // Accumulator
    output logic                      accum_clear,
    output logic        [  POS_W-1:0] probe_phase,
    input  logic                      frame_done,
    input  logic        [VALUE_W-1:0] frame_probe,
    input  logic                      bin_done,
    input  logic        [VALUE_W-1:0] bin_peak_value,
    input  logic        [  POS_W-1:0] bin_peak_phase,
    input  logic        [VALUE_W-1:0] bin_probe_value,
    input  logic        [VALUE_W-1:0] bin_before_value,
    input  logic        [VALUE_W-1:0] bin_after_value,
    input  logic        [VALUE_W-1:0] bin_second_value,
    input  logic        [  POS_W-1:0] bin_second_phase,
    input  logic        [  SUM_W-1:0] bin_surface_sum,
    // Surface records
    output logic                      surface_start,
    output logic signed [        7:0] surface_bin,
    input  logic                      surface_done,
    // Result
    output logic                      result_valid,
    input  logic                      result_taken,
    output logic signed [        7:0] result_bin,
    output logic        [  POS_W-1:0] result_phase,
    output logic        [VALUE_W-1:0] result_peak,
    output logic        [VALUE_W-1:0] result_previous,
    output logic        [VALUE_W-1:0] result_next,
    output logic        [VALUE_W-1:0] result_second,
    output logic        [  POS_W-1:0] result_second_phase,
    output logic        [  SUM_W-1:0] result_sum,
    output logic        [VALUE_W-1:0] result_before,
    output logic        [VALUE_W-1:0] result_after,
    output logic        [  POS_W-1:0] result_peak_phase,
    output logic        [  POS_W+7:0] result_refined_phase,
    output logic signed [       15:0] result_refined_doppler,
    output logic        [        7:0] result_exponent,
    output logic        [       31:0] result_cycles,
    output logic                      result_moved,
    output logic                      done_pulse
);

  localparam int unsigned FRAME = 1 << (POS_W + 1 - PATHS);
  localparam int unsigned COMMAND_W = SLOT_W + 2 + 8 + 7 + 1;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam logic [1:0] MODE_IDLE = 2'd0;
  localparam logic [1:0] MODE_CAPTURE = 2'd1;
  localparam logic [1:0] MODE_REPLICA = 2'd2;
  localparam logic [1:0] MODE_SEARCH = 2'd3;
  localparam int unsigned RERUN_BINS = 3;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_START,
    ST_CAPTURE,
    ST_FETCH,
    ST_REPLICA,
    ST_SCAN,
    ST_RERUN,
    ST_FLIP_REPLICA,
    ST_FLIP_RERUN,
    ST_SURFACE,
    ST_REFINE,
    ST_REPORT
  } state_e;

  state_e state;

  // Queue
  logic [QUEUE_DEPTH-1:0][COMMAND_W-1:0] queue;
  logic [QUEUE_W-1:0] queue_head;
  logic [QUEUE_W-1:0] queue_tail;
  logic [QUEUE_W:0] queue_count;
  logic queue_pop;
  logic [COMMAND_W-1:0] command;

  // Frames
  logic [15:0] frames_fed;
  logic [15:0] frames_out;
  logic [9:0] frames_left;
  logic drained;
  logic launch;
  logic [9:0] launch_frames;
  logic [6:0] bin_count;
  logic [6:0] bin_index;
  logic [1:0] rerun_index;
  logic [2:0] blocks_copied;
  logic [2:0] blocks_launched;
  logic surface_mode;
  logic scan_over;

  // Exponents
  logic [BLOCKS-1:0][3:0] block_exponent;
  logic [3:0] replica_exponent;
  logic [3:0] max_exponent;
  logic [BLOCKS-1:0][3:0] block_shift;

  // Overlay check at the peak phase
  logic [RERUN_BINS*BLOCKS-1:0][VALUE_W-1:0] plain_power;
  logic [3:0] probe_count;
  logic [2:0] probe_block;
  logic [1:0] probe_bin;
  logic [RERUN_BINS-1:0][VALUE_W+2:0] overlay_metric;
  logic [3:0] flip_exponent;
  logic [4:0] plain_drop;
  logic [4:0] flip_drop;
  logic [2:0] overlay_step;
  logic [1:0] step_bin;
  logic [1:0] sum_bin;
  logic [VALUE_W-1:0] plain_sample;
  logic [VALUE_W-1:0] flip_sample;
  logic [VALUE_W-1:0] plain_aligned;
  logic [VALUE_W-1:0] flip_aligned;
  logic [VALUE_W-1:0] stronger;
  logic metrics_done;
  logic [1:0] choice;
  logic [1:0] chosen;
  logic refine_start;
  logic refine_done;
  logic offset_above;
  logic two_sided;
  logic [VALUE_W+2:0] strong_metric;
  logic [VALUE_W+2:0] weak_metric;

  // Best bin
  logic signed [7:0] first_bin;
  logic best_valid;
  logic [VALUE_W-1:0] best_value;
  logic [POS_W-1:0] best_phase;
  logic [6:0] best_index;

  // Push and pop the queue
  assign queue_full = (queue_count == (QUEUE_W + 1)'(QUEUE_DEPTH));
  assign queue_level = 3'(queue_count);
  assign command = queue[queue_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      if (search_push && !queue_full) begin
        queue_tail <= queue_tail + 1'b1;
      end
      if (queue_pop) begin
        queue_head <= queue_head + 1'b1;
      end
      queue_count <= queue_count + (QUEUE_W + 1)'(search_push && !queue_full) -
          (QUEUE_W + 1)'(queue_pop);
    end
  end

  // Store the command
  always_ff @(posedge clk) begin
    if (search_push && !queue_full) begin
      queue[queue_tail] <= {
        search_surface, search_bins, search_first_bin, search_short, search_boc, search_slot
      };
    end
  end

  // Find the common block exponent
  always_ff @(posedge clk) begin
    logic [3:0] largest;
    largest = block_exponent[0];
    for (int b = 1; b < BLOCKS; b++) begin
      if (block_exponent[b] > largest) largest = block_exponent[b];
    end
    max_exponent <= largest;
    for (int b = 0; b < BLOCKS; b++) begin
      block_shift[b] <= max_exponent - block_exponent[b];
    end
  end

  // Count frames in and out of the FFT
  assign drained = (frames_fed == frames_out) && !frame_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames_out <= '0;
    end else if (fft_frame_out) begin
      frames_out <= frames_out + 1'b1;
    end
  end

  // Launch runs of frames and step the frame parameters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position <= '0;
      frame_active <= 1'b0;
      frames_fed <= '0;
      frames_left <= '0;
      frame_first <= 1'b0;
      frame_last <= 1'b0;
      frame_block <= '0;
      frame_bin <= '0;
    end else begin
      position <= (position == POS_W'(FRAME - 1)) ? '0 : position + 1'b1;
      if (launch) begin
        position <= '0;
        frame_active <= 1'b1;
        frames_fed <= frames_fed + 1'b1;
        frames_left <= launch_frames - 1'b1;
        frame_block <= '0;
        frame_first <= 1'b1;
        frame_last <= 1'b0;
        frame_bin <= (state == ST_SCAN) ? first_bin + 8'(bin_index) :
            8'(best_index) + first_bin - 8'sd1;
      end else if (frame_active && (position == POS_W'(FRAME - 1))) begin
        if (frames_left == '0) begin
          frame_active <= 1'b0;
        end else begin
          frames_left <= frames_left - 1'b1;
          frames_fed  <= frames_fed + 1'b1;
          if (frame_block == 3'(BLOCKS - 1)) begin
            frame_block <= '0;
            frame_first <= 1'b1;
            frame_last  <= 1'b0;
            frame_bin   <= frame_bin + 8'sd1;
          end else begin
            frame_block <= frame_block + 1'b1;
            frame_first <= 1'b0;
            frame_last  <= (frame_block == 3'(BLOCKS - 2));
          end
        end
      end
    end
  end

  assign frame_shift = block_shift[frame_block];

  // Sequence capture and search
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      arm <= 1'b0;
      capture_restart <= 1'b0;
      blocks_copied <= '0;
      blocks_launched <= '0;
      snapshot_held <= 1'b0;
      fetch_start <= 1'b0;
      queue_pop <= 1'b0;
      accum_clear <= 1'b0;
      result_valid <= 1'b0;
      done_pulse <= 1'b0;
      launch <= 1'b0;
      launch_frames <= '0;
      best_valid <= 1'b0;
      rerun_index <= '0;
      bin_count <= '0;
      bin_index <= '0;
      result_cycles <= '0;
      block_exponent <= '0;
      replica_exponent <= '0;
      flip <= 1'b0;
      probe_count <= '0;
      probe_block <= '0;
      probe_bin <= '0;
      overlay_metric <= '0;
      flip_exponent <= '0;
      overlay_step <= '0;
      surface_mode <= 1'b0;
      surface_start <= 1'b0;
      scan_over <= 1'b0;
      metrics_done <= 1'b0;
      refine_start <= 1'b0;
    end else begin
      surface_start <= 1'b0;
      metrics_done <= 1'b0;
      refine_start <= metrics_done;
      overlay_step <= {overlay_step[1:0], (state == ST_FLIP_RERUN) && frame_done};
      capture_restart <= 1'b0;
      fetch_start <= 1'b0;
      queue_pop <= 1'b0;
      accum_clear <= 1'b0;
      done_pulse <= 1'b0;
      launch <= 1'b0;
      if (state != ST_IDLE && state != ST_CAPTURE && state != ST_REPORT) begin
        result_cycles <= result_cycles + 1'b1;
      end

      unique case (state)
        // Start a queued search a cycle after picking it
        // The registers accept a capture write on the flags of its decode cycle, so a capture
        // written in the cycle the search was picked arrives in ST_START and goes first.
        ST_IDLE, ST_START: begin
          if (capture_cmd) begin
            state <= ST_CAPTURE;
            arm <= 1'b1;
            capture_restart <= 1'b1;
            snapshot_held <= 1'b0;
            blocks_copied <= '0;
            blocks_launched <= '0;
          end else if (state == ST_IDLE) begin
            if (queue_count != '0 && snapshot_held && fft_ready && !queue_pop) begin
              state <= ST_START;
            end
          end else begin
            state <= ST_FETCH;
            queue_pop <= 1'b1;
            fetch_start <= 1'b1;
            accum_clear <= 1'b1;
            slot <= command[SLOT_W-1:0];
            boc <= command[SLOT_W];
            short_code <= command[SLOT_W+1];
            first_bin <= command[SLOT_W+9:SLOT_W+2];
            bin_count <= command[COMMAND_W-2:SLOT_W+10];
            surface_mode <= command[COMMAND_W-1];
            result_cycles <= '0;
            flip <= 1'b0;
          end
        end

        ST_CAPTURE: begin
          // Skip the block count in the first capture cycle
          // The capture buffer clears it at the end of this cycle, so until then it still counts
          // the blocks of the snapshot being replaced.
          if (!capture_restart && (blocks_written == 3'(BLOCKS))) begin
            arm <= 1'b0;
          end
          if (!capture_restart && (blocks_launched < blocks_written) && drained && fft_ready &&
              !launch && (blocks_launched == blocks_copied)) begin
            launch <= 1'b1;
            launch_frames <= 10'd1;
            blocks_launched <= blocks_launched + 1'b1;
          end
          if (copy_done) begin
            block_exponent[blocks_copied] <= copy_exponent;
            blocks_copied <= blocks_copied + 1'b1;
            if (blocks_copied == 3'(BLOCKS - 1)) begin
              snapshot_held <= 1'b1;
              state <= ST_IDLE;
            end
          end
        end

        ST_FETCH: begin
          if (fetch_done && drained && !launch && !fetch_start) begin
            state <= ST_REPLICA;
            launch <= 1'b1;
            launch_frames <= 10'd1;
          end
        end

        ST_REPLICA: begin
          if (copy_done) begin
            replica_exponent <= copy_exponent;
            state <= ST_SCAN;
            launch <= 1'b1;
            launch_frames <= surface_mode ? 10'(BLOCKS) : 10'(bin_count) * 10'(BLOCKS);
            best_valid <= 1'b0;
            bin_index <= '0;
          end
        end

        ST_SCAN: begin
          if (bin_done) begin
            if (!best_valid || (bin_peak_value > best_value)) begin
              best_valid <= 1'b1;
              best_value <= bin_peak_value;
              best_phase <= bin_peak_phase;
              best_index <= bin_index;
            end
            bin_index <= bin_index + 1'b1;
            scan_over <= 1'b0;
            if (bin_index == bin_count - 1'b1) begin
              scan_over <= 1'b1;
              if (!surface_mode) begin
                state <= ST_RERUN;
                launch <= 1'b1;
                launch_frames <= 10'(RERUN_BINS * BLOCKS);
                rerun_index <= '0;
                probe_count <= '0;
              end
            end
            if (surface_mode) begin
              state <= ST_SURFACE;
              surface_start <= 1'b1;
              surface_bin <= first_bin + 8'(bin_index);
            end
          end
        end

        // Hold the next bin until its surface records are taken
        ST_SURFACE: begin
          if (surface_done) begin
            launch <= 1'b1;
            if (scan_over) begin
              state <= ST_RERUN;
              launch_frames <= 10'(RERUN_BINS * BLOCKS);
              rerun_index <= '0;
              probe_count <= '0;
            end else begin
              state <= ST_SCAN;
              launch_frames <= 10'(BLOCKS);
            end
          end
        end

        ST_RERUN: begin
          if (frame_done) begin
            plain_power[probe_count] <= frame_probe;
            probe_count <= probe_count + 1'b1;
          end
          if (bin_done) begin
            rerun_index <= rerun_index + 1'b1;
            unique case (rerun_index)
              2'd0: result_previous <= bin_probe_value;
              2'd1: begin
                result_before <= bin_before_value;
                result_after <= bin_after_value;
                result_second <= bin_second_value;
                result_second_phase <= bin_second_phase;
                result_sum <= bin_surface_sum;
              end
              default: begin
                result_next <= bin_probe_value;
                state <= ST_FLIP_REPLICA;
                flip <= 1'b1;
                launch <= 1'b1;
                launch_frames <= 10'd1;
              end
            endcase
          end
        end

        ST_FLIP_REPLICA: begin
          if (copy_done) begin
            flip_exponent <= copy_exponent;
            state <= ST_FLIP_RERUN;
            launch <= 1'b1;
            launch_frames <= 10'(RERUN_BINS * BLOCKS);
            probe_count <= '0;
            probe_block <= '0;
            probe_bin <= '0;
            overlay_metric <= '0;
          end
        end

        ST_FLIP_RERUN: begin
          if (overlay_step[2]) begin
            overlay_metric[sum_bin] <= overlay_metric[sum_bin] + (VALUE_W + 3)'(stronger);
          end
          if (frame_done) begin
            probe_count <= probe_count + 1'b1;
            if (probe_block == 3'(BLOCKS - 1)) begin
              probe_block <= '0;
              probe_bin   <= probe_bin + 1'b1;
            end else begin
              probe_block <= probe_block + 1'b1;
            end
          end
          if (overlay_step[2] && (probe_count == 4'(RERUN_BINS * BLOCKS))) begin
            state <= ST_REFINE;
            metrics_done <= 1'b1;
          end
        end

        ST_REFINE: begin
          if (refine_done) begin
            state <= ST_REPORT;
            result_valid <= 1'b1;
          end
        end

        ST_REPORT: begin
          if (result_taken) begin
            result_valid <= 1'b0;
            done_pulse <= 1'b1;
            state <= ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // Bring the plain and flipped powers to one exponent, then keep the stronger per block
  assign plain_drop = (flip_exponent > replica_exponent) ?
      {flip_exponent - replica_exponent, 1'b0} : 5'd0;
  assign flip_drop = (replica_exponent > flip_exponent) ?
      {replica_exponent - flip_exponent, 1'b0} : 5'd0;

  always_ff @(posedge clk) begin
    if (frame_done) begin
      plain_sample <= plain_power[probe_count];
      flip_sample <= frame_probe;
      step_bin <= probe_bin;
    end
    plain_aligned <= plain_sample >> plain_drop;
    flip_aligned <= flip_sample >> flip_drop;
    stronger <= (flip_aligned > plain_aligned) ? flip_aligned : plain_aligned;
    if (overlay_step[1]) begin
      sum_bin <= step_bin;
    end
  end

  // Move to a neighbour bin only when it beats the peak bin outright
  always_comb begin
    choice = 2'd1;
    if (overlay_metric[0] > overlay_metric[1] && overlay_metric[0] >= overlay_metric[2]) begin
      choice = 2'd0;
    end else if (overlay_metric[2] > overlay_metric[1] &&
                 overlay_metric[2] > overlay_metric[0]) begin
      choice = 2'd2;
    end
  end

  // Register the choice and the reported bin
  // The refinement starts a cycle after the last overlay sum for this, because the comparison
  // and the bin sum are too long for the result outputs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chosen <= 2'd1;
    end else if (metrics_done) begin
      chosen <= choice;
    end
  end

  always_ff @(posedge clk) begin
    if (metrics_done) begin
      result_bin <= first_bin + 8'(best_index) + 8'(choice) - 8'sd1;
    end
  end

  // Pick the bins for the Doppler refinement
  always_comb begin
    offset_above = overlay_metric[2] >= overlay_metric[0];
    if (chosen == 2'd1) begin
      two_sided = 1'b1;
      strong_metric = offset_above ? overlay_metric[2] : overlay_metric[0];
      weak_metric = offset_above ? overlay_metric[0] : overlay_metric[2];
    end else begin
      two_sided = 1'b0;
      offset_above = (chosen == 2'd0);
      strong_metric = overlay_metric[chosen];
      weak_metric = overlay_metric[1];
    end
  end

  // Refine the peak phase and Doppler
  bbp_acq_refine u_refine (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (refine_start),
      .peak_value     (best_value),
      .before_value   (result_before),
      .after_value    (result_after),
      .peak_phase     (best_phase),
      .strong_metric  (strong_metric),
      .weak_metric    (weak_metric),
      .two_sided      (two_sided),
      .offset_above   (offset_above),
      .chosen_bin     (result_bin),
      .done           (refine_done),
      .refined_phase  (result_refined_phase),
      .refined_doppler(result_refined_doppler)
  );

  // Drive the result fields
  assign result_moved = (chosen != 2'd1);
  assign flip_below = POS_W'(0) - best_phase;
  assign result_phase = POS_W'((result_refined_phase + (POS_W + 8)'(128)) >> 8);
  assign result_peak_phase = best_phase;
  assign result_peak = best_value;
  assign result_exponent = 8'({max_exponent, 1'b0}) + 8'({replica_exponent, 1'b0});
  assign probe_phase = best_phase;
  assign mode = (state == ST_CAPTURE) ? MODE_CAPTURE :
      (state == ST_REPLICA || state == ST_FLIP_REPLICA) ? MODE_REPLICA :
      (state == ST_SCAN || state == ST_RERUN || state == ST_FLIP_RERUN || state == ST_SURFACE ||
       state == ST_REFINE || state == ST_REPORT) ? MODE_SEARCH : MODE_IDLE;
  assign copy_block = blocks_copied;
  assign capturing = (state == ST_CAPTURE);
  assign searching = (state != ST_IDLE) && (state != ST_CAPTURE);

endmodule
