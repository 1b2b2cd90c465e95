// Acquisition engine

module bbp_acq
  import bbp_pkg::*;
#(
    parameter int unsigned FFT_PATHS  = 2,
    parameter int unsigned NUM_BANDS  = 3,
    parameter int unsigned PROD_INDEX = 2,
    parameter int unsigned NUM_PROD   = 3,
    parameter int unsigned NUM_REQ    = 17
) (
    input  logic                  clk,
    input  logic                  rst_n,
           bbp_regbus_if.unit     regs,
           bbp_fe_if.sink         fe_in,
           bbp_code_if.requester  code,
           bbp_record_if.producer records,
    output logic                  irq_acq_done
);

  localparam int unsigned POS_W = 14;
  localparam int unsigned IN_W = 18;
  localparam int unsigned DATA_W = 18;
  localparam int unsigned VALUE_W = 32;
  localparam int unsigned SUM_W = 48;
  localparam int unsigned WORD_W = 256;
  localparam int unsigned FRAME = 1 << (POS_W + 1 - FFT_PATHS);
  localparam int unsigned REQ_INDEX = NUM_REQ - 1;
  localparam int unsigned RECORD_BEATS = 4;
  localparam logic [1:0] MODE_CAPTURE = 2'd1;
  localparam logic [1:0] MODE_REPLICA = 2'd2;
  localparam logic [1:0] MODE_SEARCH = 2'd3;

  // Configuration
  logic [BAND_W-1:0] band;
  logic [3:0] requant_shift;
  logic [31:0] center_fcw;

  // Register bus
  logic capture_cmd;
  logic search_push;
  logic [23:0] search_word;
  logic queue_full;
  logic [2:0] queue_level;
  logic capturing;
  logic snapshot_held;
  logic searching;
  logic discontinuity_seen;

  // Front and capture
  logic arm;
  logic started;
  logic [TIME_W-1:0] start_index;
  logic [12:0] start_phase;
  logic [TIME_W-1:0] snap_index;
  logic [12:0] snap_phase;
  logic front_valid;
  logic signed [3:0] front_re;
  logic signed [3:0] front_im;
  logic capture_restart;
  logic [2:0] blocks_written;

  // Frames
  logic [1:0] mode;
  logic [POS_W-1:0] position;
  logic frame_active;
  logic frame_first;
  logic frame_last;
  logic [2:0] frame_block;
  logic signed [7:0] frame_bin;
  logic [3:0] frame_shift;

  // Feeders
  logic [2:0] capture_tag;
  logic [POS_W-1:0] capture_position;
  logic signed [FFT_PATHS-1:0][IN_W-1:0] capture_re;
  logic signed [FFT_PATHS-1:0][IN_W-1:0] capture_im;
  logic [2:0] replica_tag;
  logic [POS_W-1:0] replica_position;
  logic signed [FFT_PATHS-1:0][IN_W-1:0] replica_re;
  logic signed [FFT_PATHS-1:0][IN_W-1:0] replica_im;
  logic [2:0] search_tag;
  logic [POS_W-1:0] search_position;
  logic signed [FFT_PATHS-1:0][IN_W-1:0] search_re;
  logic signed [FFT_PATHS-1:0][IN_W-1:0] search_im;

  // FFT
  logic fft_ready;
  logic [2:0] fft_in_tag;
  logic [POS_W-1:0] fft_in_position;
  logic signed [FFT_PATHS-1:0][IN_W-1:0] fft_in_re;
  logic signed [FFT_PATHS-1:0][IN_W-1:0] fft_in_im;
  logic [2:0] fft_out_tag;
  logic [POS_W-1:0] fft_out_position;
  logic signed [FFT_PATHS-1:0][DATA_W-1:0] fft_out_re;
  logic signed [FFT_PATHS-1:0][DATA_W-1:0] fft_out_im;
  logic fft_frame_out;

  // Copies, replica and accumulator
  logic copy_valid;
  logic [9:0] copy_addr;
  logic [WORD_W-1:0] copy_word;
  logic copy_done;
  logic [3:0] copy_exponent;
  logic [2:0] copy_block;
  logic fetch_start;
  logic fetch_done;
  logic [SLOT_W-1:0] slot;
  logic boc;
  logic short_code;
  logic flip;
  logic [POS_W-1:0] flip_below;
  logic frame_done;
  logic [VALUE_W-1:0] frame_probe;
  logic result_moved;
  logic fetch_req;
  logic [CODE_ADDR_W-1:0] fetch_addr;
  logic accum_clear;
  logic [POS_W-1:0] probe_phase;
  logic bin_done;
  logic [VALUE_W-1:0] bin_peak_value;
  logic [POS_W-1:0] bin_peak_phase;
  logic [VALUE_W-1:0] bin_probe_value;
  logic [VALUE_W-1:0] bin_second_value;
  logic [POS_W-1:0] bin_second_phase;
  logic [SUM_W-1:0] bin_surface_sum;
  logic [VALUE_W-1:0] bin_before_value;
  logic [VALUE_W-1:0] bin_after_value;
  logic saturated;

  // Surface records
  logic surface_start;
  logic signed [7:0] surface_bin;
  logic surface_done;
  logic surface_read_req;
  logic surface_read_bank;
  logic [9:0] surface_read_word;
  logic [WORD_W-1:0] surface_read_data;
  logic surface_valid;
  logic [REC_W-1:0] surface_data;
  logic surface_last;

  // Result
  logic result_valid;
  logic result_taken;
  logic signed [7:0] result_bin;
  logic [POS_W-1:0] result_phase;
  logic [VALUE_W-1:0] result_peak;
  logic [VALUE_W-1:0] result_previous;
  logic [VALUE_W-1:0] result_next;
  logic [VALUE_W-1:0] result_second;
  logic [POS_W-1:0] result_second_phase;
  logic [SUM_W-1:0] result_sum;
  logic [VALUE_W-1:0] result_before;
  logic [VALUE_W-1:0] result_after;
  logic [POS_W-1:0] result_peak_phase;
  logic [POS_W+7:0] result_refined_phase;
  logic signed [15:0] result_refined_doppler;
  logic [7:0] result_exponent;
  logic [31:0] result_cycles;
  logic done_pulse;
  logic [1:0] beat;
  logic [RECORD_BEATS-1:0][REC_W-1:0] record_beats;
  logic [7:0] record_flags;

  if (PROD_INDEX >= NUM_PROD) begin : g_bad_producer
    $error("PROD_INDEX must be below NUM_PROD");
  end

  // Decode the registers
  bbp_acq_regs #(
      .NUM_BANDS(NUM_BANDS)
  ) u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs                  (regs),
      .band                  (band),
      .requant_shift         (requant_shift),
      .center_fcw            (center_fcw),
      .capture_cmd           (capture_cmd),
      .search_push           (search_push),
      .search_word           (search_word),
      .queue_full            (queue_full),
      .queue_level           (queue_level),
      .capturing             (capturing),
      .snapshot_held         (snapshot_held),
      .searching             (searching),
      .fe_valid              (fe_in.valid),
      .fe_discontinuity      (fe_in.discontinuity),
      .started               (started),
      .start_index           (start_index),
      .start_phase           (start_phase),
      .snap_index            (snap_index),
      .snap_phase            (snap_phase),
      .discontinuity_seen    (discontinuity_seen),
      .result_taken          (result_taken),
      .done_pulse            (done_pulse),
      .slot                  (slot),
      .result_bin            (result_bin),
      .result_phase          (result_phase),
      .result_peak           (result_peak),
      .result_previous       (result_previous),
      .result_next           (result_next),
      .result_second         (result_second),
      .result_second_phase   (result_second_phase),
      .result_sum            (result_sum),
      .result_exponent       (result_exponent),
      .result_cycles         (result_cycles),
      .result_refined_phase  (result_refined_phase),
      .result_refined_doppler(result_refined_doppler),
      .saturated             (saturated),
      .irq_acq_done          (irq_acq_done)
  );

  // Mix and resample the input
  bbp_acq_front #(
      .NUM_BANDS(NUM_BANDS)
  ) u_front (
      .clk          (clk),
      .rst_n        (rst_n),
      .band         (band),
      .center_fcw   (center_fcw),
      .requant_shift(requant_shift),
      .arm          (arm),
      .fe_valid     (fe_in.valid),
      .fe_sample    (fe_in.sample),
      .started      (started),
      .start_index  (start_index),
      .start_phase  (start_phase),
      .out_valid    (front_valid),
      .out_re       (front_re),
      .out_im       (front_im)
  );

  // Capture the snapshot
  bbp_acq_capture #(
      .PATHS(FFT_PATHS)
  ) u_capture (
      .clk           (clk),
      .rst_n         (rst_n),
      .restart       (capture_restart),
      .in_valid      (front_valid),
      .in_re         (front_re),
      .in_im         (front_im),
      .blocks_written(blocks_written),
      .feed_active   (frame_active && (mode == MODE_CAPTURE)),
      .position      (position),
      .feed_tag      (capture_tag),
      .feed_position (capture_position),
      .feed_re       (capture_re),
      .feed_im       (capture_im)
  );

  // Generate the replica
  bbp_acq_replica #(
      .PATHS(FFT_PATHS)
  ) u_replica (
      .clk          (clk),
      .rst_n        (rst_n),
      .fetch_start  (fetch_start),
      .slot         (slot),
      .short_code   (short_code),
      .boc          (boc),
      .flip         (flip),
      .flip_below   (flip_below),
      .fetch_done   (fetch_done),
      .code_req     (fetch_req),
      .code_addr    (fetch_addr),
      .code_gnt     (code.gnt[REQ_INDEX]),
      .code_rvalid  (code.rvalid[REQ_INDEX]),
      .code_rdata   (code.rdata),
      .feed_active  (frame_active && (mode == MODE_REPLICA)),
      .position     (position),
      .feed_tag     (replica_tag),
      .feed_position(replica_position),
      .feed_re      (replica_re),
      .feed_im      (replica_im)
  );

  assign code.req[REQ_INDEX]  = fetch_req;
  assign code.addr[REQ_INDEX] = fetch_addr;

  // Multiply the stored spectra
  bbp_acq_spectra #(
      .PATHS(FFT_PATHS)
  ) u_spectra (
      .clk          (clk),
      .rst_n        (rst_n),
      .copy_valid   (copy_valid),
      .copy_replica (mode == MODE_REPLICA),
      .copy_block   (copy_block),
      .copy_addr    (copy_addr),
      .copy_word    (copy_word),
      .feed_active  (frame_active && (mode == MODE_SEARCH)),
      .feed_first   (frame_first),
      .feed_last    (frame_last),
      .position     (position),
      .block        (frame_block),
      .bin          (frame_bin),
      .shift        (frame_shift),
      .feed_tag     (search_tag),
      .feed_position(search_position),
      .feed_re      (search_re),
      .feed_im      (search_im)
  );

  // Select the FFT input
  always_comb begin
    unique case (mode)
      MODE_REPLICA: begin
        fft_in_tag = replica_tag;
        fft_in_position = replica_position;
        fft_in_re = replica_re;
        fft_in_im = replica_im;
      end
      MODE_SEARCH: begin
        fft_in_tag = search_tag;
        fft_in_position = search_position;
        fft_in_re = search_re;
        fft_in_im = search_im;
      end
      default: begin
        fft_in_tag = capture_tag;
        fft_in_position = capture_position;
        fft_in_re = capture_re;
        fft_in_im = capture_im;
      end
    endcase
  end

  // Transform the frames
  bbp_acq_fft #(
      .PATHS (FFT_PATHS),
      .IN_W  (IN_W),
      .DATA_W(DATA_W)
  ) u_fft (
      .clk         (clk),
      .rst_n       (rst_n),
      .ready       (fft_ready),
      .in_tag      (fft_in_tag),
      .in_position (fft_in_position),
      .in_re       (fft_in_re),
      .in_im       (fft_in_im),
      .out_tag     (fft_out_tag),
      .out_position(fft_out_position),
      .out_re      (fft_out_re),
      .out_im      (fft_out_im)
  );

  assign fft_frame_out = fft_out_tag[0] && (fft_out_position == POS_W'(FRAME - 1));

  // Reorder and requantize the spectra
  bbp_acq_reorder #(
      .PATHS (FFT_PATHS),
      .DATA_W(DATA_W)
  ) u_reorder (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     ((mode == MODE_CAPTURE) || (mode == MODE_REPLICA)),
      .in_valid   (fft_out_tag[0]),
      .in_position(fft_out_position),
      .in_re      (fft_out_re),
      .in_im      (fft_out_im),
      .copy_valid (copy_valid),
      .copy_addr  (copy_addr),
      .copy_word  (copy_word),
      .copy_done  (copy_done),
      .exponent   (copy_exponent)
  );

  // Accumulate the surface
  bbp_acq_accum #(
      .PATHS (FFT_PATHS),
      .DATA_W(DATA_W)
  ) u_accum (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (mode == MODE_SEARCH),
      .clear       (accum_clear),
      .in_valid    (fft_out_tag[0]),
      .in_first    (fft_out_tag[1]),
      .in_last     (fft_out_tag[2]),
      .in_position (fft_out_position),
      .in_re       (fft_out_re),
      .in_im       (fft_out_im),
      .probe_phase (probe_phase),
      .read_req    (surface_read_req),
      .read_bank   (surface_read_bank),
      .read_word   (surface_read_word),
      .read_data   (surface_read_data),
      .frame_done  (frame_done),
      .frame_probe (frame_probe),
      .bin_done    (bin_done),
      .peak_value  (bin_peak_value),
      .peak_phase  (bin_peak_phase),
      .probe_value (bin_probe_value),
      .before_value(bin_before_value),
      .after_value (bin_after_value),
      .second_value(bin_second_value),
      .second_phase(bin_second_phase),
      .surface_sum (bin_surface_sum),
      .saturated   (saturated)
  );

  // Sequence captures and searches
  bbp_acq_ctrl #(
      .PATHS(FFT_PATHS)
  ) u_ctrl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .capture_cmd           (capture_cmd),
      .search_push           (search_push),
      .search_slot           (search_word[SLOT_W-1:0]),
      .search_boc            (search_word[6]),
      .search_short          (search_word[7]),
      .search_first_bin      (search_word[15:8]),
      .search_bins           (search_word[22:16]),
      .search_surface        (search_word[23]),
      .queue_full            (queue_full),
      .queue_level           (queue_level),
      .capturing             (capturing),
      .snapshot_held         (snapshot_held),
      .searching             (searching),
      .fft_ready             (fft_ready),
      .fft_frame_out         (fft_frame_out),
      .mode                  (mode),
      .position              (position),
      .frame_active          (frame_active),
      .frame_first           (frame_first),
      .frame_last            (frame_last),
      .frame_block           (frame_block),
      .frame_bin             (frame_bin),
      .frame_shift           (frame_shift),
      .arm                   (arm),
      .capture_restart       (capture_restart),
      .blocks_written        (blocks_written),
      .copy_done             (copy_done),
      .copy_exponent         (copy_exponent),
      .copy_block            (copy_block),
      .fetch_start           (fetch_start),
      .fetch_done            (fetch_done),
      .slot                  (slot),
      .boc                   (boc),
      .short_code            (short_code),
      .flip                  (flip),
      .flip_below            (flip_below),
      .accum_clear           (accum_clear),
      .surface_start         (surface_start),
      .surface_bin           (surface_bin),
      .surface_done          (surface_done),
      .probe_phase           (probe_phase),
      .frame_done            (frame_done),
      .frame_probe           (frame_probe),
      .bin_done              (bin_done),
      .bin_peak_value        (bin_peak_value),
      .bin_peak_phase        (bin_peak_phase),
      .bin_probe_value       (bin_probe_value),
      .bin_before_value      (bin_before_value),
      .bin_after_value       (bin_after_value),
      .bin_second_value      (bin_second_value),
      .bin_second_phase      (bin_second_phase),
      .bin_surface_sum       (bin_surface_sum),
      .result_valid          (result_valid),
      .result_taken          (result_taken),
      .result_bin            (result_bin),
      .result_phase          (result_phase),
      .result_peak           (result_peak),
      .result_previous       (result_previous),
      .result_next           (result_next),
      .result_second         (result_second),
      .result_second_phase   (result_second_phase),
      .result_sum            (result_sum),
      .result_before         (result_before),
      .result_after          (result_after),
      .result_peak_phase     (result_peak_phase),
      .result_refined_phase  (result_refined_phase),
      .result_refined_doppler(result_refined_doppler),
      .result_exponent       (result_exponent),
      .result_cycles         (result_cycles),
      .result_moved          (result_moved),
      .done_pulse            (done_pulse)
  );

  // Form the result record
  assign record_flags = {5'd0, result_moved, discontinuity_seen, saturated};
  assign record_beats[0] = {
    snap_index,
    result_exponent,
    result_bin,
    2'b00,
    result_phase,
    record_flags,
    2'b00,
    slot,
    8'(RECORD_BEATS),
    REC_ACQ_RESULT
  };
  assign record_beats[1] = {result_second, result_next, result_previous, result_peak};
  assign record_beats[2] = {
    result_cycles, 19'd0, snap_phase, 2'b00, result_second_phase, result_sum
  };
  assign record_beats[3] = {
    2'b00,
    result_peak_phase,
    result_refined_doppler,
    10'd0,
    result_refined_phase,
    result_after,
    result_before
  };

  // Emit the surface records
  bbp_acq_surface u_surface (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (surface_start),
      .bin       (surface_bin),
      .slot      (slot),
      .flags     ({6'd0, discontinuity_seen, saturated}),
      .exponent  (result_exponent),
      .snap_index(snap_index),
      .done      (surface_done),
      .read_req  (surface_read_req),
      .read_bank (surface_read_bank),
      .read_word (surface_read_word),
      .read_data (surface_read_data),
      .rec_valid (surface_valid),
      .rec_data  (surface_data),
      .rec_last  (surface_last),
      .rec_ready (records.ready[PROD_INDEX])
  );

  // Present the result record beat by beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
    end else if (result_valid && records.ready[PROD_INDEX]) begin
      beat <= (beat == 2'(RECORD_BEATS - 1)) ? '0 : beat + 1'b1;
    end
  end

  // Share the record port, because surface records and the result record never overlap
  assign records.valid[PROD_INDEX] = result_valid || surface_valid;
  assign records.data[PROD_INDEX] = surface_valid ? surface_data : record_beats[beat];
  assign records.last[PROD_INDEX] = surface_valid ? surface_last : (beat == 2'(RECORD_BEATS - 1));
  assign result_taken = result_valid && records.ready[PROD_INDEX] && (beat == 2'(RECORD_BEATS - 1));

endmodule
