// Sample path and front ends

module bbp_frontend
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_BANDS = 3
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        clk_sample,
    input  logic                                        rst_sample_n,
    input  logic              [NUM_BANDS-1:0][RF_W-1:0] rf_i,
    input  logic              [NUM_BANDS-1:0][RF_W-1:0] rf_q,
           bbp_regbus_if.unit                           regs,
           bbp_fe_if.source                             fe_out,
    output logic                                        irq_disc
);

  localparam int unsigned FIFO_DEPTH_LOG2 = 3;
  localparam int unsigned FIFO_W = 2 + $bits(rf_sample_t);
  localparam int unsigned GAP_W = $clog2(MIN_CYCLES_PER_SAMPLE);
  localparam int unsigned DC_SHIFT_W = 4;
  localparam int unsigned THRESH_W = 8;
  localparam int unsigned DC_W = RF_W + 16 + 2;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned BLANK_THRESH_W = 4;
  localparam int unsigned BLANK_HOLD_W = 8;
  localparam int unsigned WINDOW_LOG2_W = 5;
  localparam int unsigned LEVELS = 4;
  localparam int unsigned NOTCHES = 2;
  localparam int unsigned POLE_SHIFT_W = 3;
  localparam int unsigned STEP_SHIFT_W = 4;
  localparam int unsigned ZERO_W = 16;

  // Register offsets inside the region
  localparam logic [7:0] BAND_CTRL = 8'h00;
  localparam logic [7:0] BAND_THRESH = 8'h04;
  localparam logic [7:0] BAND_DC_I = 8'h08;
  localparam logic [7:0] BAND_DC_Q = 8'h0C;
  localparam logic [7:0] BAND_BLANK = 8'h10;
  localparam logic [7:0] BAND_BLANKED = 8'h14;
  localparam logic [7:0] BAND_AGC_CTRL = 8'h18;
  localparam logic [7:0] BAND_AGC_POWER = 8'h1C;
  localparam logic [7:0] BAND_AGC_HIST0 = 8'h20;
  localparam logic [7:0] BAND_AGC_HIST1 = 8'h24;
  localparam logic [7:0] BAND_AGC_HIST2 = 8'h28;
  localparam logic [7:0] BAND_AGC_HIST3 = 8'h2C;
  localparam logic [7:0] BAND_AGC_WINDOWS = 8'h30;
  localparam logic [7:0] BAND_NOTCH0_CTRL = 8'h40;
  localparam logic [7:0] BAND_NOTCH0_ZERO = 8'h44;
  localparam logic [7:0] BAND_NOTCH1_CTRL = 8'h48;
  localparam logic [7:0] BAND_NOTCH1_ZERO = 8'h4C;
  localparam logic [3:0] SP_PAGE = 4'hF;
  localparam logic [7:0] SP_STATUS = 8'h00;
  localparam logic [7:0] SP_OVERFLOWS = 8'h04;
  localparam logic [7:0] SP_DISCONTINUITIES = 8'h08;
  localparam logic [7:0] SP_SAMPLES = 8'h0C;
  localparam logic [7:0] SP_CONFIG = 8'h10;
  localparam logic [7:0] SP_RESTART_SAMPLE = 8'h14;
  localparam logic [7:0] SP_RESTART_INDEX = 8'h18;

  // Reset values
  localparam logic [DC_SHIFT_W-1:0] DC_SHIFT_RESET = 4'd10;
  localparam logic [THRESH_W-1:0] THRESH_1_RESET = 8'd8;
  localparam logic [THRESH_W-1:0] THRESH_2_RESET = 8'd24;
  localparam logic [THRESH_W-1:0] THRESH_3_RESET = 8'd40;
  localparam logic [WINDOW_LOG2_W-1:0] WINDOW_LOG2_RESET = 5'd12;
  localparam logic [POLE_SHIFT_W-1:0] POLE_SHIFT_RESET = 3'd5;
  localparam logic [STEP_SHIFT_W-1:0] STEP_SHIFT_RESET = 4'd10;

  typedef struct packed {
    logic               gap_reset;
    logic               gap_overflow;
    rf_sample_t sample;
  } fifo_word_t;

  rf_sample_t  [     NUM_BANDS-1:0]                   capture;
  logic                                               gap_reset;
  logic                                               gap_overflow;
  logic        [     NUM_BANDS-1:0]                   band_full;
  logic        [     NUM_BANDS-1:0]                   band_busy;
  logic                                               write_ready;
  logic                                               capture_valid;
  logic        [       COUNT_W-1:0]                   sample_edges;
  logic        [       COUNT_W-1:0]                   restart_sample_w;
  logic        [       COUNT_W-1:0]                   restart_sample;
  logic        [       COUNT_W-1:0]                   restart_index;

  fifo_word_t  [     NUM_BANDS-1:0]                   head;
  logic        [     NUM_BANDS-1:0]                   band_empty;
  logic                                               pop;
  logic        [         GAP_W-1:0]                   pop_gap;
  logic                                               fresh;
  logic                                               pop_break;
  logic                                               pop_overflow;

  logic        [     NUM_BANDS-1:0]                   band_enable;
  logic        [    DC_SHIFT_W-1:0]                   dc_shift         [NUM_BANDS];
  logic        [      THRESH_W-1:0]                   thresh_1         [NUM_BANDS];
  logic        [      THRESH_W-1:0]                   thresh_2         [NUM_BANDS];
  logic        [      THRESH_W-1:0]                   thresh_3         [NUM_BANDS];
  logic signed [          DC_W-1:0]                   dc_i             [NUM_BANDS];
  logic signed [          DC_W-1:0]                   dc_q             [NUM_BANDS];
  logic        [BLANK_THRESH_W-1:0]                   blank_thresh     [NUM_BANDS];
  logic        [  BLANK_HOLD_W-1:0]                   blank_hold       [NUM_BANDS];
  logic        [ WINDOW_LOG2_W-1:0]                   window_log2      [NUM_BANDS];
  logic        [       COUNT_W-1:0]                   blank_count      [NUM_BANDS];
  logic        [       COUNT_W-1:0]                   agc_power        [NUM_BANDS];
  logic        [        LEVELS-1:0][     COUNT_W-1:0] agc_hist         [NUM_BANDS];
  logic        [       COUNT_W-1:0]                   agc_windows      [NUM_BANDS];
  logic        [       NOTCHES-1:0]                   notch_enable     [NUM_BANDS];
  logic        [       NOTCHES-1:0][POLE_SHIFT_W-1:0] pole_shift       [NUM_BANDS];
  logic        [       NOTCHES-1:0][STEP_SHIFT_W-1:0] step_shift       [NUM_BANDS];
  logic        [       NOTCHES-1:0]                   notch_write      [NUM_BANDS];
  logic        [       NOTCHES-1:0]                   zero_write       [NUM_BANDS];
  logic        [       NOTCHES-1:0][    2*ZERO_W-1:0] notch_zero       [NUM_BANDS];
  logic        [       NOTCHES-1:0]                   notch_lock       [NUM_BANDS];
  logic        [     NUM_BANDS-1:0][     NOTCHES-1:0] notch_settling;
  logic                                               notch_word;
  logic                                               band_write;
  logic                                               notch_select;
  logic                                               band_word_hit;

  // Every band runs the same pipeline, so band 0 supplies the strobe and mark for all.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [     NUM_BANDS-1:0]                   band_out_valid;
  logic        [     NUM_BANDS-1:0]                   band_out_mark;
  /* verilator lint_on UNUSEDSIGNAL */
  sample_t     [     NUM_BANDS-1:0]                   band_out_sample;

  logic                                               status_overflow;
  logic                                               status_disc;
  logic        [       COUNT_W-1:0]                   overflow_count;
  logic        [       COUNT_W-1:0]                   disc_count;
  logic        [       COUNT_W-1:0]                   sample_count;
  logic                                               deliver_break;
  logic                                               status_write;

  logic        [              11:0]                   offset;
  logic                                               region_hit;
  logic        [               3:0]                   page;
  logic        [               7:0]                   word_offset;
  logic                                               band_hit;
  logic        [        BAND_W-1:0]                   page_band;
  logic                                               decode_ok;
  logic        [    REG_DATA_W-1:0]                   read_value;

  // Capture RF samples
  always_ff @(posedge clk_sample) begin
    for (int band = 0; band < NUM_BANDS; band++) begin
      capture[band].i <= rf_i[band];
      capture[band].q <= rf_q[band];
    end
  end

  // Hold writes until the capture register holds a sample taken out of reset
  always_ff @(posedge clk_sample) begin
    if (!rst_sample_n) begin
      capture_valid <= 1'b0;
    end else begin
      capture_valid <= 1'b1;
    end
  end

  // Mark the first sample after a gap
  // Every band is written in the same edge or none is, so the bands stay aligned even though
  // each FIFO synchronizes its pointers on its own.
  assign write_ready = capture_valid && !(|(band_full | band_busy));

  always_ff @(posedge clk_sample) begin
    if (!rst_sample_n) begin
      gap_reset    <= 1'b1;
      gap_overflow <= 1'b0;
    end else if (write_ready) begin
      gap_reset    <= 1'b0;
      gap_overflow <= 1'b0;
    end else if (!capture_valid || (|band_busy)) begin
      gap_reset <= 1'b1;
    end else begin
      gap_overflow <= 1'b1;
    end
  end

  // Number the samples of the sample domain
  always_ff @(posedge clk_sample) begin
    if (!rst_sample_n) begin
      sample_edges     <= '0;
      restart_sample_w <= '0;
    end else begin
      sample_edges <= sample_edges + 1'b1;
      if (write_ready && (gap_reset || gap_overflow)) begin
        restart_sample_w <= sample_edges;
      end
    end
  end

  // Cross the restart sample number
  // The number changes only at a restart, long before firmware reads it, so its bits are
  // synchronized one by one.
  bbp_sync #(
      .WIDTH(COUNT_W)
  ) u_restart_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (restart_sample_w),
      .q    (restart_sample)
  );

  // Band FIFOs
  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_fifo
    fifo_word_t write_word;

    assign write_word = '{
            gap_reset: gap_reset,
            gap_overflow: gap_overflow,
            sample : capture[band]
        };

    bbp_afifo #(
        .WIDTH     (FIFO_W),
        .DEPTH_LOG2(FIFO_DEPTH_LOG2)
    ) u_fifo (
        .wclk  (clk_sample),
        .wrst_n(rst_sample_n),
        .winc  (write_ready),
        .wdata (write_word),
        .wfull (band_full[band]),
        .wbusy (band_busy[band]),
        .rclk  (clk),
        .rrst_n(rst_n),
        .rinc  (pop),
        .rdata (head[band]),
        .rempty(band_empty[band])
    );
  end

  // Pop all bands together
  // The core pops faster than the nominal rate, so a sample clock up to one eighth of clk never
  // fills the FIFOs.
  assign pop = !(|band_empty) && (pop_gap == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_gap <= '0;
    end else if (pop) begin
      pop_gap <= GAP_W'(MIN_CYCLES_PER_SAMPLE - 1);
    end else if (pop_gap != '0) begin
      pop_gap <= pop_gap - 1'b1;
    end
  end

  // Classify the popped sample
  // The first sample after a core reset is not a break, because the time base starts there.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh <= 1'b1;
    end else if (pop) begin
      fresh <= 1'b0;
    end
  end

  assign pop_break = !fresh && (head[0].gap_reset || head[0].gap_overflow);
  assign pop_overflow = !fresh && head[0].gap_overflow;

  // Band front ends
  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_band
    bbp_fe u_fe (
        .clk           (clk),
        .rst_n         (rst_n),
        .in_valid      (pop),
        .in_sample     (head[band].sample),
        .in_mark       (pop_break),
        .enable        (band_enable[band]),
        .dc_shift      (dc_shift[band]),
        .thresh_1      (thresh_1[band]),
        .thresh_2      (thresh_2[band]),
        .thresh_3      (thresh_3[band]),
        .blank_thresh  (blank_thresh[band]),
        .blank_hold    (blank_hold[band]),
        .window_log2   (window_log2[band]),
        .notch_enable  (notch_enable[band]),
        .pole_shift    (pole_shift[band]),
        .step_shift    (step_shift[band]),
        .notch_write   (notch_write[band]),
        .zero_write    (zero_write[band]),
        .zero_wdata    (regs.wdata),
        .zero_wstrb    (regs.wstrb),
        .out_valid     (band_out_valid[band]),
        .out_sample    (band_out_sample[band]),
        .out_mark      (band_out_mark[band]),
        .dc_i          (dc_i[band]),
        .dc_q          (dc_q[band]),
        .blank_count   (blank_count[band]),
        .agc_power     (agc_power[band]),
        .agc_hist      (agc_hist[band]),
        .agc_windows   (agc_windows[band]),
        .notch_zero    (notch_zero[band]),
        .notch_lock    (notch_lock[band]),
        .notch_settling(notch_settling[band])
    );
  end

  // Deliver samples
  assign fe_out.valid = band_out_valid[0];
  assign fe_out.sample = band_out_sample;
  assign fe_out.discontinuity = band_out_valid[0] && band_out_mark[0];
  assign deliver_break = band_out_valid[0] && band_out_mark[0];

  // Decode register address
  assign offset = regs.addr[11:0];
  assign region_hit = regs.addr[REG_ADDR_W-1:12] == REG_BAND_BASE[REG_ADDR_W-1:12];
  assign page = offset[11:8];
  assign word_offset = offset[7:0];
  assign page_band = page[BAND_W-1:0];
  assign notch_word = (word_offset >= BAND_NOTCH0_CTRL) && (word_offset <= BAND_NOTCH1_ZERO);
  assign band_word_hit = (word_offset[1:0] == 2'b00)
      && ((word_offset <= BAND_AGC_WINDOWS) || notch_word);
  assign band_hit = region_hit && (32'(page) < NUM_BANDS) && band_word_hit;
  assign decode_ok = band_hit || (region_hit && (page == SP_PAGE)
      && ((word_offset == SP_STATUS) || (word_offset == SP_OVERFLOWS)
          || (word_offset == SP_DISCONTINUITIES) || (word_offset == SP_SAMPLES)
          || (word_offset == SP_CONFIG) || (word_offset == SP_RESTART_SAMPLE)
          || (word_offset == SP_RESTART_INDEX)));

  // Strobe notch register writes
  // Offsets 0x40 and 0x44 belong to notch 0, 0x48 and 0x4C to notch 1.
  assign band_write = regs.req && regs.we && band_hit;
  assign notch_select = word_offset[3];

  always_comb begin
    for (int band = 0; band < NUM_BANDS; band++) begin
      notch_write[band] = '0;
      zero_write[band]  = '0;
      if (band_write && notch_word && (page_band == BAND_W'(band))) begin
        notch_write[band][notch_select] = 1'b1;
        zero_write[band][notch_select]  = word_offset[2];
      end
    end
  end

  // Write band registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      band_enable <= '1;
      for (int band = 0; band < NUM_BANDS; band++) begin
        notch_enable[band] <= '0;
        pole_shift[band] <= {NOTCHES{POLE_SHIFT_RESET}};
        step_shift[band] <= {NOTCHES{STEP_SHIFT_RESET}};
        dc_shift[band] <= DC_SHIFT_RESET;
        thresh_1[band] <= THRESH_1_RESET;
        thresh_2[band] <= THRESH_2_RESET;
        thresh_3[band] <= THRESH_3_RESET;
        blank_thresh[band] <= '0;
        blank_hold[band] <= '0;
        window_log2[band] <= WINDOW_LOG2_RESET;
      end
    end else if (regs.req && regs.we && band_hit) begin
      for (int band = 0; band < NUM_BANDS; band++) begin
        if (page_band == BAND_W'(band)) begin
          if (word_offset == BAND_CTRL) begin
            if (regs.wstrb[0]) band_enable[band] <= regs.wdata[0];
            if (regs.wstrb[1]) dc_shift[band] <= regs.wdata[11:8];
          end
          if (word_offset == BAND_THRESH) begin
            if (regs.wstrb[0]) thresh_1[band] <= regs.wdata[7:0];
            if (regs.wstrb[1]) thresh_2[band] <= regs.wdata[15:8];
            if (regs.wstrb[2]) thresh_3[band] <= regs.wdata[23:16];
          end
          if (word_offset == BAND_BLANK) begin
            if (regs.wstrb[0]) blank_thresh[band] <= regs.wdata[3:0];
            if (regs.wstrb[1]) blank_hold[band] <= regs.wdata[15:8];
          end
          if (word_offset == BAND_AGC_CTRL) begin
            if (regs.wstrb[0]) window_log2[band] <= regs.wdata[4:0];
          end
          for (int notch = 0; notch < NOTCHES; notch++) begin
            if (word_offset == (BAND_NOTCH0_CTRL | 8'(8 * notch))) begin
              if (regs.wstrb[0]) notch_enable[band][notch] <= regs.wdata[0];
              if (regs.wstrb[1]) pole_shift[band][notch] <= regs.wdata[10:8];
              if (regs.wstrb[2]) step_shift[band][notch] <= regs.wdata[19:16];
            end
          end
        end
      end
    end
  end

  // Keep sticky status and counters
  assign status_write = regs.req && regs.we && region_hit && (page == SP_PAGE)
      && (word_offset == SP_STATUS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_overflow <= 1'b0;
      status_disc     <= 1'b0;
      overflow_count  <= '0;
      disc_count      <= '0;
      sample_count    <= '0;
      restart_index   <= '0;
    end else begin
      if (status_write) begin
        if (regs.wstrb[0] && regs.wdata[0]) status_overflow <= 1'b0;
        if (regs.wstrb[0] && regs.wdata[1]) status_disc <= 1'b0;
      end
      if (pop && pop_overflow) begin
        status_overflow <= 1'b1;
        overflow_count  <= overflow_count + 1'b1;
      end
      if (deliver_break) begin
        status_disc   <= 1'b1;
        disc_count    <= disc_count + 1'b1;
        restart_index <= sample_count;
      end
      if (fe_out.valid) begin
        sample_count <= sample_count + 1'b1;
      end
    end
  end

  // Raise the discontinuity interrupt
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_disc <= 1'b0;
    end else begin
      irq_disc <= deliver_break;
    end
  end

  // Select read data
  always_comb begin
    read_value = '0;
    if (band_hit) begin
      for (int band = 0; band < NUM_BANDS; band++) begin
        if (page_band == BAND_W'(band)) begin
          case (word_offset)
            BAND_CTRL: begin
              read_value[0]    = band_enable[band];
              read_value[11:8] = dc_shift[band];
            end
            BAND_THRESH: read_value = {8'd0, thresh_3[band], thresh_2[band], thresh_1[band]};
            BAND_DC_I: read_value = REG_DATA_W'(dc_i[band]);
            BAND_DC_Q: read_value = REG_DATA_W'(dc_q[band]);
            BAND_BLANK: begin
              read_value[3:0]  = blank_thresh[band];
              read_value[15:8] = blank_hold[band];
            end
            BAND_BLANKED: read_value = blank_count[band];
            BAND_AGC_CTRL: read_value[4:0] = window_log2[band];
            BAND_AGC_POWER: read_value = agc_power[band];
            BAND_AGC_HIST0, BAND_AGC_HIST1, BAND_AGC_HIST2, BAND_AGC_HIST3:
            read_value = agc_hist[band][word_offset[3:2]];
            BAND_AGC_WINDOWS: read_value = agc_windows[band];
            BAND_NOTCH0_CTRL, BAND_NOTCH1_CTRL: begin
              read_value[0]     = notch_enable[band][notch_select];
              read_value[10:8]  = pole_shift[band][notch_select];
              read_value[19:16] = step_shift[band][notch_select];
              read_value[24]    = notch_lock[band][notch_select];
            end
            BAND_NOTCH0_ZERO, BAND_NOTCH1_ZERO: read_value = notch_zero[band][notch_select];
            default: read_value = '0;
          endcase
        end
      end
    end else begin
      case (word_offset)
        SP_STATUS: read_value = {30'd0, status_disc, status_overflow};
        SP_OVERFLOWS: read_value = overflow_count;
        SP_DISCONTINUITIES: read_value = disc_count;
        SP_SAMPLES: read_value = sample_count;
        SP_CONFIG: read_value = REG_DATA_W'(NUM_BANDS);
        SP_RESTART_SAMPLE: read_value = restart_sample;
        SP_RESTART_INDEX: read_value = restart_index;
        default: read_value = '0;
      endcase
    end
  end

  // Answer the register bus
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack <= 1'b0;
    end else begin
      regs.ack <= regs.req;
    end
  end

  always_ff @(posedge clk) begin
    if (regs.req) begin
      regs.err   <= !decode_ok;
      regs.rdata <= (decode_ok && !regs.we) ? read_value : '0;
    end
  end

endmodule
